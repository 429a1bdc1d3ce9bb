// Ring taps for one group of lanes: q operands per lane at fixed offsets from the ring head
interface acf_tap_if #(
    parameter int unsigned WIDTH = acf_pkg::LLR_WIDTH
);
  import acf_pkg::*;

  logic                                           valid;
  logic [CONTEXT_WIDTH-1:0]                       context_id;
  logic [    POS_WIDTH-1:0]                       group_base;
  logic [   LANE_COUNT-1:0]                       lane_valid;
  logic [   LANE_COUNT-1:0][MAX_Q-1:0][WIDTH-1:0] taps;

  modport ring(output valid, output context_id, output group_base, output lane_valid, output taps);
  modport lanes(input valid, input context_id, input group_base, input lane_valid, input taps);
endinterface

// A group of LLRs written into a ring, from the loader or the bit update
interface acf_llr_if #(
    parameter int unsigned WIDTH = acf_pkg::LLR_WIDTH
);
  import acf_pkg::*;

  logic                                valid;
  logic [CONTEXT_WIDTH-1:0]            context_id;
  logic [    POS_WIDTH-1:0]            group_base;
  logic [   LANE_COUNT-1:0]            lane_valid;
  logic [   LANE_COUNT-1:0][WIDTH-1:0] llr;
  logic [   LANE_COUNT-1:0]            hard;

  modport source(
      output valid,
      output context_id,
      output group_base,
      output lane_valid,
      output llr,
      output hard
  );
  modport sink(
      input valid,
      input context_id,
      input group_base,
      input lane_valid,
      input llr,
      input hard
  );
endinterface

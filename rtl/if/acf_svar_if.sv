// Super-variable values and line values for one group of bits, q lines per bit
interface acf_svar_if;
  import acf_pkg::*;

  logic                                                      valid;
  logic [CONTEXT_WIDTH-1:0]                                  context_id;
  logic [    POS_WIDTH-1:0]                                  group_base;
  logic [   LANE_COUNT-1:0]                                  lane_valid;
  logic [   LANE_COUNT-1:0][MAX_Q-1:0][BUNDLE_SUM_WIDTH-1:0] super_value;
  logic [   LANE_COUNT-1:0][MAX_Q-1:0][       LLR_WIDTH-1:0] line_value;

  modport source(
      output valid,
      output context_id,
      output group_base,
      output lane_valid,
      output super_value,
      output line_value
  );

  modport sink(
      input valid,
      input context_id,
      input group_base,
      input lane_valid,
      input super_value,
      input line_value
  );
endinterface

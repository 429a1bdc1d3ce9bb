// Line messages for one group of lines
interface acf_msg_if;
  import acf_pkg::*;

  logic                                          valid;
  logic [CONTEXT_WIDTH-1:0]                      context_id;
  logic [    POS_WIDTH-1:0]                      group_base;
  logic [   LANE_COUNT-1:0]                      lane_valid;
  logic [   LANE_COUNT-1:0]                      sign;
  logic [   LANE_COUNT-1:0][  MSG_MAG_WIDTH-1:0] min1;
  logic [   LANE_COUNT-1:0][  MSG_MAG_WIDTH-1:0] min2;
  logic [   LANE_COUNT-1:0][BIT_INDEX_WIDTH-1:0] min_index;

  modport source(
      output valid,
      output context_id,
      output group_base,
      output lane_valid,
      output sign,
      output min1,
      output min2,
      output min_index
  );

  modport sink(
      input valid,
      input context_id,
      input group_base,
      input lane_valid,
      input sign,
      input min1,
      input min2,
      input min_index
  );
endinterface

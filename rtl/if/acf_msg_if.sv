// Line messages of one group of 16 lines, from the line unit
interface acf_msg_if;
  import acf_pkg::*;

  logic                       valid;
  group_t                     group;
  line_msg_t [LANE_COUNT-1:0] msg;

  modport source(output valid, output group, output msg);
  modport sink(input valid, input group, input msg);
endinterface

// Line messages of one group of 16 lines with their parity bits, from the line unit
interface acf_msg_if;
  import acf_pkg::*;

  logic                       valid;
  group_t                     group;
  line_msg_t [LANE_COUNT-1:0] msg;
  logic      [LANE_COUNT-1:0] parity;

  modport source(output valid, output group, output msg, output parity);
  modport sink(input valid, input group, input msg, input parity);
endinterface

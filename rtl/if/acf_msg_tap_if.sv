// Message taps of one group of 16 bits: the q lines of each bit at fixed offsets from the ring head
interface acf_msg_tap_if;
  import acf_pkg::*;

  logic                                  valid;
  group_t                                group;
  line_msg_t [LANE_COUNT-1:0][MAX_Q-1:0] taps;

  modport ring(output valid, output group, output taps);
  modport lanes(input valid, input group, input taps);
endinterface

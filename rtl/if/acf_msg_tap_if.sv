// Message taps of one group of 16 bits: the q lines of each bit at fixed offsets from the ring head,
// each with the stored parity bit of its slot
interface acf_msg_tap_if;
  import acf_pkg::*;

  logic                                  valid;
  group_t                                group;
  line_msg_t [LANE_COUNT-1:0][MAX_Q-1:0] taps;
  logic      [LANE_COUNT-1:0][MAX_Q-1:0] parity;

  modport ring(output valid, output group, output taps, output parity);
  modport lanes(input valid, input group, input taps, input parity);
endinterface

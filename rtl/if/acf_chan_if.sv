// Channel LLRs and read 0 bits of one group of 16 positions. The parity bits go with the loader's
// groups into the channel ring. The channel LLR memory is outside the protected state, so its read
// side carries none.
interface acf_chan_if;
  import acf_pkg::*;

  logic                                            valid;
  group_t                                          group;
  word_meta_t                                      meta;
  logic       [LANE_COUNT-1:0][CHAN_LLR_WIDTH-1:0] llr;
  logic       [LANE_COUNT-1:0]                     parity;
  logic       [LANE_COUNT-1:0]                     read0;

  modport source(output valid, output group, output meta, output llr, output parity, output read0);
  modport sink(input valid, input group, input meta, input llr, input parity, input read0);
endinterface

// Channel LLRs and read 0 bits of one group of 16 positions
interface acf_chan_if;
  import acf_pkg::*;

  logic                                            valid;
  group_t                                          group;
  word_meta_t                                      meta;
  logic       [LANE_COUNT-1:0][CHAN_LLR_WIDTH-1:0] llr;
  logic       [LANE_COUNT-1:0]                     read0;

  modport source(output valid, output group, output meta, output llr, output read0);
  modport sink(input valid, input group, input meta, input llr, input read0);
endinterface

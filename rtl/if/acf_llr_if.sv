// New working LLRs with their parity bits and hard decisions of one group of 16 bits, from the bit
// update
interface acf_llr_if;
  import acf_pkg::*;

  logic                                       valid;
  group_t                                     group;
  word_meta_t                                 meta;
  logic       [LANE_COUNT-1:0][LLR_WIDTH-1:0] llr;
  logic       [LANE_COUNT-1:0]                parity;
  logic       [LANE_COUNT-1:0]                hard;

  modport source(output valid, output group, output meta, output llr, output parity, output hard);
  modport sink(input valid, input group, input meta, input llr, input parity, input hard);
endinterface

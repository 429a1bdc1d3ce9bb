// Two-step majority-logic decoder of the hard path, a pipeline of fill, step 1 and step 2 with
// one codeword in each. Every stage passes its word on as soon as the next one is free, so
// back-to-back (1023,813) words go through at one per 33 cycles, and the last corrected word
// leaves about 70 cycles after the last input word. Step 2 sends the corrected aligned words to
// the remainder unit and the raw information words to hard staging.
module acf_mlgd
  import acf_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          acf_word_if.sink      words,
          acf_word_if.source    syn_words,
          acf_sram_wr_if.writer staging_wr
);

  import acf_mlgd_pkg::*;

  // Port aliases, also seen by the bound checker
  logic                               in_valid;
  logic                               in_ready;
  logic       [       WORD_WIDTH-1:0] in_data;
  logic                               in_first;
  logic                               in_last;
  word_meta_t                         in_meta;
  logic                               out_valid;
  logic                               out_ready;
  logic       [       WORD_WIDTH-1:0] out_data;
  logic                               out_first;
  logic                               out_last;
  word_meta_t                         out_meta;
  logic       [  BIT_COUNT_WIDTH-1:0] out_count;
  logic       [  BIT_COUNT_WIDTH-1:0] out_up;
  logic                               stage_valid;
  logic       [REGION_ADDR_WIDTH-1:0] stage_addr;
  logic       [       WORD_WIDTH-1:0] stage_data;

  // Between the stages
  logic                               fill_full;
  logic                               fill_take;
  word_meta_t                         fill_meta;
  logic       [            MAX_N-1:0] fill_bits;
  logic                               line_full;
  logic                               line_take;
  word_meta_t                         line_meta;
  logic       [            MAX_N-1:0] received;
  logic       [            MAX_N-1:0] line_error;
  logic       [QUEUE_COUNT_WIDTH-1:0] queued;
  logic                               word_valid;
  logic                               word_first;
  logic                               word_last;
  logic       [ WORD_INDEX_WIDTH-1:0] word_index;
  word_meta_t                         word_meta;
  logic       [       WORD_WIDTH-1:0] word_data;
  logic       [       FLIP_WIDTH-1:0] word_flips;
  logic       [       FLIP_WIDTH-1:0] word_ups;

  assign in_valid         = words.valid;
  assign words.ready      = in_ready;
  assign in_data          = words.data;
  assign in_first         = words.first;
  assign in_last          = words.last;
  assign in_meta          = words.meta;

  assign syn_words.valid  = out_valid;
  assign out_ready        = syn_words.ready;
  assign syn_words.data   = out_data;
  // The remainder unit reads the aligned words only
  assign syn_words.raw    = '0;
  assign syn_words.first  = out_first;
  assign syn_words.last   = out_last;
  assign syn_words.meta   = out_meta;
  assign syn_words.count  = out_count;
  assign syn_words.up     = out_up;

  assign staging_wr.valid = stage_valid;
  assign staging_wr.addr  = stage_addr;
  assign staging_wr.data  = stage_data;

  acf_mlgd_fill u_fill (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data (in_data),
      .in_first(in_first),
      .in_last (in_last),
      .in_meta (in_meta),
      .take    (fill_take),
      .full    (fill_full),
      .meta    (fill_meta),
      .bits    (fill_bits)
  );

  acf_mlgd_step1 u_step1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .fill_full (fill_full),
      .fill_meta (fill_meta),
      .fill_bits (fill_bits),
      .fill_take (fill_take),
      .take      (line_take),
      .full      (line_full),
      .meta      (line_meta),
      .received  (received),
      .line_error(line_error)
  );

  acf_mlgd_step2 u_step2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .line_full (line_full),
      .line_meta (line_meta),
      .received  (received),
      .line_error(line_error),
      .line_take (line_take),
      .queued    (queued),
      .word_valid(word_valid),
      .word_first(word_first),
      .word_last (word_last),
      .word_index(word_index),
      .word_meta (word_meta),
      .word_data (word_data),
      .word_flips(word_flips),
      .word_ups  (word_ups)
  );

  acf_mlgd_realign u_realign (
      .clk        (clk),
      .rst_n      (rst_n),
      .word_valid (word_valid),
      .word_first (word_first),
      .word_last  (word_last),
      .word_index (word_index),
      .word_meta  (word_meta),
      .word_data  (word_data),
      .word_flips (word_flips),
      .word_ups   (word_ups),
      .queued     (queued),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_data   (out_data),
      .out_first  (out_first),
      .out_last   (out_last),
      .out_meta   (out_meta),
      .out_count  (out_count),
      .out_up     (out_up),
      .stage_valid(stage_valid),
      .stage_addr (stage_addr),
      .stage_data (stage_data)
  );

endmodule

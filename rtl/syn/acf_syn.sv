// Remainder unit: one engine for the hard path and two 16-bit engines for the iterative path
module acf_syn
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    acf_word_if.sink      hard_words,
    acf_verdict_if.source hard_verdict,
    acf_word_if.sink      soft_words,
    acf_verdict_if.source soft_verdict,
    acf_word_if.sink      load_words,
    acf_verdict_if.source load_verdict
);

  // Raw beats and shortening are not needed to divide
  logic unused_fields;

  assign unused_fields = ^{
    hard_words.raw,
    hard_words.meta.shortening,
    soft_words.raw,
    soft_words.meta.shortening,
    load_words.raw,
    load_words.meta.shortening
  };

  acf_syn_engine #(
      .STEP_WIDTH(WORD_WIDTH)
  ) u_hard (
      .clk              (clk),
      .rst_n            (rst_n),
      .word_valid       (hard_words.valid),
      .word_ready       (hard_words.ready),
      .word_data        (hard_words.data),
      .word_first       (hard_words.first),
      .word_last        (hard_words.last),
      .word_job         (hard_words.meta.job),
      .word_attempt     (hard_words.meta.attempt),
      .word_code        (hard_words.meta.code),
      .word_count       (hard_words.count),
      .word_up          (hard_words.up),
      .verdict_valid    (hard_verdict.valid),
      .verdict_job      (hard_verdict.job),
      .verdict_attempt  (hard_verdict.attempt),
      .verdict_zero     (hard_verdict.zero),
      .verdict_corrected(hard_verdict.corrected),
      .verdict_up       (hard_verdict.up)
  );

  acf_syn_engine #(
      .STEP_WIDTH(LANE_COUNT)
  ) u_soft (
      .clk              (clk),
      .rst_n            (rst_n),
      .word_valid       (soft_words.valid),
      .word_ready       (soft_words.ready),
      .word_data        (soft_words.data),
      .word_first       (soft_words.first),
      .word_last        (soft_words.last),
      .word_job         (soft_words.meta.job),
      .word_attempt     (soft_words.meta.attempt),
      .word_code        (soft_words.meta.code),
      .word_count       (soft_words.count),
      .word_up          (soft_words.up),
      .verdict_valid    (soft_verdict.valid),
      .verdict_job      (soft_verdict.job),
      .verdict_attempt  (soft_verdict.attempt),
      .verdict_zero     (soft_verdict.zero),
      .verdict_corrected(soft_verdict.corrected),
      .verdict_up       (soft_verdict.up)
  );

  acf_syn_engine #(
      .STEP_WIDTH(LANE_COUNT)
  ) u_load (
      .clk              (clk),
      .rst_n            (rst_n),
      .word_valid       (load_words.valid),
      .word_ready       (load_words.ready),
      .word_data        (load_words.data),
      .word_first       (load_words.first),
      .word_last        (load_words.last),
      .word_job         (load_words.meta.job),
      .word_attempt     (load_words.meta.attempt),
      .word_code        (load_words.meta.code),
      .word_count       (load_words.count),
      .word_up          (load_words.up),
      .verdict_valid    (load_verdict.valid),
      .verdict_job      (load_verdict.job),
      .verdict_attempt  (load_verdict.attempt),
      .verdict_zero     (load_verdict.zero),
      .verdict_corrected(load_verdict.corrected),
      .verdict_up       (load_verdict.up)
  );

endmodule

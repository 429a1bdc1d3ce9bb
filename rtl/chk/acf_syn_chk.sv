// Assertions for the remainder engines of acf_syn
module acf_syn_chk
  import acf_pkg::*;
#(
    parameter int unsigned STEP_WIDTH = WORD_WIDTH
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        word_valid,
    input logic                        word_ready,
    input logic  [     STEP_WIDTH-1:0] word_data,
    input logic                        word_first,
    input logic                        word_last,
    input logic  [JOB_INDEX_WIDTH-1:0] word_job,
    input logic  [  ATTEMPT_WIDTH-1:0] word_attempt,
    input code_e                       word_code,
    input logic  [BIT_COUNT_WIDTH-1:0] word_count,
    input logic  [BIT_COUNT_WIDTH-1:0] word_up,
    input logic                        verdict_valid,
    input logic  [JOB_INDEX_WIDTH-1:0] verdict_job,
    input logic  [  ATTEMPT_WIDTH-1:0] verdict_attempt,
    input logic                        verdict_zero,
    input logic  [BIT_COUNT_WIDTH-1:0] verdict_corrected,
    input logic  [BIT_COUNT_WIDTH-1:0] verdict_up
);

  localparam int unsigned VERDICT_LATENCY = 3;

  logic                        word_take;
  logic                        pass_open;
  logic  [JOB_INDEX_WIDTH-1:0] pass_job;
  logic  [  ATTEMPT_WIDTH-1:0] pass_attempt;
  code_e                       pass_code;

  assign word_take = word_valid && word_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_open    <= 1'b0;
      pass_job     <= '0;
      pass_attempt <= '0;
      pass_code    <= CODE_63_45;
    end else if (word_take) begin
      pass_open    <= !word_last;
      pass_job     <= word_job;
      pass_attempt <= word_attempt;
      pass_code    <= word_code;
    end
  end

  // Input stream
  a_ready_high :
  assert property (@(posedge clk) disable iff (!rst_n) word_ready);

  a_word_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_valid && !word_ready |=> word_valid &&
      $stable(
      {word_data, word_first, word_last, word_job, word_attempt, word_code, word_count, word_up}
  ));

  a_word_known :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> !$isunknown(
      {word_data, word_first, word_last, word_job, word_attempt, word_code}
  ));

  a_first_opens_pass :
  assert property (@(posedge clk) disable iff (!rst_n) word_take |-> word_first == !pass_open);

  a_fields_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_take && pass_open |-> word_job == pass_job && word_attempt == pass_attempt &&
      word_code == pass_code);

  // Exactly one verdict per job, a fixed time after its last word
  a_verdict_follows_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_take && word_last |-> ##VERDICT_LATENCY verdict_valid &&
      verdict_job == $past(
      word_job, VERDICT_LATENCY
  ) && verdict_attempt == $past(
      word_attempt, VERDICT_LATENCY
  ) && verdict_corrected == $past(
      word_count, VERDICT_LATENCY
  ) && verdict_up == $past(
      word_up, VERDICT_LATENCY
  ));

  // Up errors are a part of the count, on the last word and in the verdict
  a_word_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_take && word_last |-> word_up <= word_count);

  a_verdict_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    verdict_valid |-> verdict_up <= verdict_corrected);

  // A pass of another job right behind the last word, whose verdict must still be the old job's
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) word_take && word_first && $past(
      word_take && word_last
  ) && {word_job, word_attempt} != $past(
      {word_job, word_attempt}
  ));

  a_verdict_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> $past(
      word_take && word_last, VERDICT_LATENCY
  ));

  a_verdict_known :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> !$isunknown(
      {verdict_job, verdict_attempt, verdict_zero, verdict_corrected, verdict_up}
  ));

endmodule

bind acf_syn_engine acf_syn_chk #(.STEP_WIDTH(STEP_WIDTH)) u_chk (.*);

// Remainder engine for one word stream, STEP_WIDTH coefficients per cycle.
// Words are registered on entry, then divided by the g(X) of their code, so the remainder register holds a
// job's final remainder one cycle after its last word leaves the entry stage. We sample the zero check in
// that cycle and pulse the verdict in the next, three cycles after the last word was accepted. The remainder
// restarts from zero on every first word, so jobs may follow each other without a gap and the engine never
// stalls its source.
module acf_syn_engine
  import acf_pkg::*;
#(
    parameter int unsigned STEP_WIDTH = WORD_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // Word stream
    input  logic                        word_valid,
    output logic                        word_ready,
    input  logic  [     STEP_WIDTH-1:0] word_data,
    input  logic                        word_first,
    input  logic                        word_last,
    input  logic  [JOB_INDEX_WIDTH-1:0] word_job,
    input  logic  [  ATTEMPT_WIDTH-1:0] word_attempt,
    input  code_e                       word_code,
    input  logic  [BIT_COUNT_WIDTH-1:0] word_count,
    input  logic  [BIT_COUNT_WIDTH-1:0] word_up,

    // Verdict
    output logic                       verdict_valid,
    output logic [JOB_INDEX_WIDTH-1:0] verdict_job,
    output logic [  ATTEMPT_WIDTH-1:0] verdict_attempt,
    output logic                       verdict_zero,
    output logic [BIT_COUNT_WIDTH-1:0] verdict_corrected,
    output logic [BIT_COUNT_WIDTH-1:0] verdict_up
);

  // Entry stage
  logic                        entry_valid;
  logic  [     STEP_WIDTH-1:0] entry_data;
  logic                        entry_first;
  logic                        entry_last;
  logic  [JOB_INDEX_WIDTH-1:0] entry_job;
  logic  [  ATTEMPT_WIDTH-1:0] entry_attempt;
  code_e                       entry_code;
  logic  [BIT_COUNT_WIDTH-1:0] entry_count;
  logic  [BIT_COUNT_WIDTH-1:0] entry_up;

  // Division state
  logic  [     MAX_PARITY-1:0] remainder;
  logic  [     MAX_PARITY-1:0] seed;
  logic  [     MAX_PARITY-1:0] next_remainder;

  // Check stage
  logic                        check_valid;
  logic  [JOB_INDEX_WIDTH-1:0] check_job;
  logic  [  ATTEMPT_WIDTH-1:0] check_attempt;
  logic  [BIT_COUNT_WIDTH-1:0] check_count;
  logic  [BIT_COUNT_WIDTH-1:0] check_up;

  assign word_ready = 1'b1;

  // Entry registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
    end else begin
      entry_valid <= word_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      entry_data    <= word_data;
      entry_first   <= word_first;
      entry_last    <= word_last;
      entry_job     <= word_job;
      entry_attempt <= word_attempt;
      entry_code    <= word_code;
      entry_count   <= word_count;
      entry_up      <= word_up;
    end
  end

  // Division step per code
  assign seed = entry_first ? '0 : remainder;

  acf_div_codes #(
      .STEP_WIDTH(STEP_WIDTH)
  ) u_divide (
      .code          (entry_code),
      .remainder     (seed),
      .word          (entry_data),
      .next_remainder(next_remainder)
  );

  always_ff @(posedge clk) begin
    if (entry_valid) remainder <= next_remainder;
  end

  // Zero check and verdict
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid   <= 1'b0;
      verdict_valid <= 1'b0;
    end else begin
      check_valid   <= entry_valid && entry_last;
      verdict_valid <= check_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_valid && entry_last) begin
      check_job     <= entry_job;
      check_attempt <= entry_attempt;
      check_count   <= entry_count;
      check_up      <= entry_up;
    end
    if (check_valid) begin
      verdict_job       <= check_job;
      verdict_attempt   <= check_attempt;
      verdict_zero      <= ~|remainder;
      verdict_corrected <= check_count;
      verdict_up        <= check_up;
    end
  end

endmodule

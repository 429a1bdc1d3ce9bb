// Verdict registers of the soft scheduler
//
// Beside the bit phase verdict we register which job it names at that job's next attempt, so the
// restart logic gets the taken verdict per job from two registers instead of through the job
// index decode.
module acf_jobq_soft_verdicts
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Verdicts of the loader and of the bit phases
    input logic                       load_verdict_valid,
    input logic [JOB_INDEX_WIDTH-1:0] load_verdict_job,
    input logic [  ATTEMPT_WIDTH-1:0] load_verdict_attempt,
    input logic                       load_verdict_zero,
    input logic [BIT_COUNT_WIDTH-1:0] load_verdict_corrected,
    input logic [BIT_COUNT_WIDTH-1:0] load_verdict_up,
    input logic                       soft_verdict_valid,
    input logic [JOB_INDEX_WIDTH-1:0] soft_verdict_job,
    input logic [  ATTEMPT_WIDTH-1:0] soft_verdict_attempt,
    input logic                       soft_verdict_zero,
    input logic [BIT_COUNT_WIDTH-1:0] soft_verdict_corrected,
    input logic [BIT_COUNT_WIDTH-1:0] soft_verdict_up,

    // Job state
    input soft_state_e [FLIGHT_COUNT-1:0]                    soft_state,
    input logic        [FLIGHT_COUNT-1:0]                    verdict_due,
    input logic        [FLIGHT_COUNT-1:0][ATTEMPT_WIDTH-1:0] job_attempt,
    input logic        [FLIGHT_COUNT-1:0][ATTEMPT_WIDTH-1:0] job_attempt_next,
    input logic        [FLIGHT_COUNT-1:0]                    aborted,

    // Registered verdicts
    output logic [JOB_INDEX_WIDTH-1:0] load_verdict_job_q,
    output logic                       load_verdict_zero_q,
    output logic [BIT_COUNT_WIDTH-1:0] load_verdict_corrected_q,
    output logic [BIT_COUNT_WIDTH-1:0] load_verdict_up_q,
    output logic [JOB_INDEX_WIDTH-1:0] soft_verdict_job_q,
    output logic                       soft_verdict_zero_q,
    output logic [BIT_COUNT_WIDTH-1:0] soft_verdict_corrected_q,
    output logic [BIT_COUNT_WIDTH-1:0] soft_verdict_up_q,
    output logic                       load_verdict_take,
    output logic                       load_verdict_end,
    output logic                       verdict_take,
    output logic [   FLIGHT_COUNT-1:0] verdict_take_job
);

  logic                     load_verdict_q;
  logic [ATTEMPT_WIDTH-1:0] load_verdict_attempt_q;
  logic                     soft_verdict_q;
  logic [ATTEMPT_WIDTH-1:0] soft_verdict_attempt_q;
  logic [ FLIGHT_COUNT-1:0] soft_verdict_select_next;
  logic [ FLIGHT_COUNT-1:0] soft_verdict_select;

  for (genvar job = 0; job < FLIGHT_COUNT; job++) begin : g_select
    assign soft_verdict_select_next[job] = soft_verdict_valid &&
        soft_verdict_job == JOB_INDEX_WIDTH'(job) && soft_verdict_attempt == job_attempt_next[job];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_verdict_q <= 1'b0;
      soft_verdict_q <= 1'b0;
      soft_verdict_select <= '0;
    end else begin
      load_verdict_q <= load_verdict_valid;
      soft_verdict_q <= soft_verdict_valid;
      soft_verdict_select <= soft_verdict_select_next;
    end
  end

  always_ff @(posedge clk) begin
    load_verdict_job_q <= load_verdict_job;
    load_verdict_attempt_q <= load_verdict_attempt;
    load_verdict_zero_q <= load_verdict_zero;
    load_verdict_corrected_q <= load_verdict_corrected;
    load_verdict_up_q <= load_verdict_up;
    soft_verdict_job_q <= soft_verdict_job;
    soft_verdict_attempt_q <= soft_verdict_attempt;
    soft_verdict_zero_q <= soft_verdict_zero;
    soft_verdict_corrected_q <= soft_verdict_corrected;
    soft_verdict_up_q <= soft_verdict_up;
  end

  assign load_verdict_take = load_verdict_q && soft_state[load_verdict_job_q] == SOFT_LOAD &&
      load_verdict_attempt_q == job_attempt[load_verdict_job_q];
  assign load_verdict_end = load_verdict_zero_q || aborted[load_verdict_job_q];
  assign verdict_take = soft_verdict_q && verdict_due[soft_verdict_job_q] &&
      soft_verdict_attempt_q == job_attempt[soft_verdict_job_q];
  assign verdict_take_job = soft_verdict_select & verdict_due;

endmodule

// Assertions for acf_jobq_soft: terms registered ahead of their use, and the update's exclusions
module acf_jobq_terms_chk
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Registered flags and their compares
    input parity_flag_t [FLAG_SOURCES-1:0]                    flags,
    input logic         [FLAG_SOURCES-1:0]                    attempt_match,
    input logic         [FLAG_SOURCES-1:0][CONTEXT_COUNT-1:0] tail_select,

    // Attempts and tails
    input logic [ FLIGHT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] job_attempt,
    input logic [CONTEXT_COUNT-1:0]                      tail_valid,
    input logic [CONTEXT_COUNT-1:0][    DRAIN_WIDTH-1:0] tail_prior,
    input logic [CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] tail_job,
    input logic [CONTEXT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] tail_attempt,

    // Bit phase verdict
    input logic                       verdict_take,
    input logic [JOB_INDEX_WIDTH-1:0] soft_verdict_job_q,
    input logic [   FLIGHT_COUNT-1:0] verdict_take_job,

    // Bit launch and releases
    input logic                                            bit_launch,
    input logic [JOB_INDEX_WIDTH-1:0]                      bit_launch_job,
    input logic [  CONTEXT_COUNT-1:0]                      context_release,
    input logic [  CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] context_job
);

  // Failures, counted for the testbench summary
  int unsigned failures = 0;

  function automatic void failed(string name);
    failures++;
    $error("acf_jobq_terms_chk: %s failed at %0t", name, $time);
  endfunction

  // Compares of the registered flags against the registered attempts and tails
  for (genvar source = 0; source < FLAG_SOURCES; source++) begin : g_source
    a_attempt_match :
    assert property (@(posedge clk) disable iff (!rst_n)
      attempt_match[source] == (flags[source].valid &&
          job_attempt[flags[source].job] == flags[source].attempt))
    else failed("a_attempt_match");

    for (genvar index = 0; index < CONTEXT_COUNT; index++) begin : g_context
      a_tail_select :
      assert property (@(posedge clk) disable iff (!rst_n)
        tail_select[source][index] == (flags[source].valid && !flags[source].bit_phase &&
            flags[source].context_id == CONTEXT_WIDTH'(index) && tail_valid[index] &&
            tail_prior[index] == '0 && tail_job[index] == flags[source].job &&
            tail_attempt[index] == flags[source].attempt))
      else failed("a_tail_select");
    end
  end

  // Per-job copy of the taken verdict
  for (genvar job = 0; job < FLIGHT_COUNT; job++) begin : g_job
    a_verdict_take_job :
    assert property (@(posedge clk) disable iff (!rst_n)
      verdict_take_job[job] == (verdict_take && soft_verdict_job_q == JOB_INDEX_WIDTH'(job)))
    else failed("a_verdict_take_job");
  end

  // The state update reads the iteration and verdict wait without the bit launch
  a_launch_not_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    bit_launch && verdict_take |-> bit_launch_job != soft_verdict_job_q)
  else failed("a_launch_not_verdict");

  for (genvar index = 0; index < CONTEXT_COUNT; index++) begin : g_release
    a_launch_not_release :
    assert property (@(posedge clk) disable iff (!rst_n)
      bit_launch && context_release[index] |-> bit_launch_job != context_job[index])
    else failed("a_launch_not_release");
  end

endmodule

bind acf_jobq_soft acf_jobq_terms_chk u_terms_chk (
    .flags        (u_flags.flags),
    .attempt_match(u_flags.attempt_match),
    .tail_select  (u_flags.tail_select),
    .tail_valid   (u_restart.tail_valid),
    .tail_prior   (u_restart.tail_prior),
    .tail_job     (u_restart.tail_job),
    .tail_attempt (u_restart.tail_attempt),
    .*
);

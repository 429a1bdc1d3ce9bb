// Per-job state update of the soft scheduler
module acf_jobq_soft_update
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Dispatch and the move out of the hard path
    input logic                       job_write,
    input logic [JOB_INDEX_WIDTH-1:0] job_write_index,
    input logic                       dispatch_enter,
    input logic                       verdict_enter,
    input logic [JOB_INDEX_WIDTH-1:0] verdict_enter_job,

    // Stage start
    input logic                       start_skip,
    input logic                       read_pending,
    input logic [JOB_INDEX_WIDTH-1:0] start_job,
    input logic                       stage_rsp_parity_ok,

    // Registered verdicts
    input logic                       load_verdict_take,
    input logic [JOB_INDEX_WIDTH-1:0] load_verdict_job_q,
    input logic                       load_verdict_zero_q,
    input logic [BIT_COUNT_WIDTH-1:0] load_verdict_corrected_q,
    input logic [BIT_COUNT_WIDTH-1:0] load_verdict_up_q,
    input logic                       verdict_take,
    input logic [JOB_INDEX_WIDTH-1:0] soft_verdict_job_q,
    input logic                       soft_verdict_zero_q,
    input logic [BIT_COUNT_WIDTH-1:0] soft_verdict_corrected_q,
    input logic [BIT_COUNT_WIDTH-1:0] soft_verdict_up_q,

    // Job conditions
    input logic [FLIGHT_COUNT-1:0] aborted,
    input logic [FLIGHT_COUNT-1:0] job_corrupt,
    input logic [FLIGHT_COUNT-1:0] job_more,
    input logic [FLIGHT_COUNT-1:0] job_finish,

    // Bit launcher and contexts
    input logic                                            bit_launch,
    input logic [JOB_INDEX_WIDTH-1:0]                      bit_launch_job,
    input logic [  CONTEXT_COUNT-1:0]                      context_release,
    input logic [  CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] context_job,

    // Restart station
    input logic                       restart_read_pending,
    input logic [JOB_INDEX_WIDTH-1:0] restart_job,
    input logic                       restart_drop,
    input logic [   FLIGHT_COUNT-1:0] restart_owned,
    input logic [   FLIGHT_COUNT-1:0] expire,

    // Channel ring and load request
    input logic                       ring_drop,
    input logic [JOB_INDEX_WIDTH-1:0] ring_job,
    input logic                       load_skip,
    input logic                       load_drop,
    input logic [JOB_INDEX_WIDTH-1:0] order_job,
    input logic                       load_take,
    input logic [JOB_INDEX_WIDTH-1:0] load_job,

    // Job state
    output soft_state_e   [FLIGHT_COUNT-1:0]                 soft_state,
    output logic          [FLIGHT_COUNT-1:0]                 verdict_due,
    output logic          [FLIGHT_COUNT-1:0][ITER_WIDTH-1:0] iteration,
    output soft_outcome_t [FLIGHT_COUNT-1:0]                 outcome
);

  soft_state_e   [FLIGHT_COUNT-1:0]                 state_next;
  logic          [FLIGHT_COUNT-1:0]                 verdict_due_next;
  logic          [FLIGHT_COUNT-1:0][ITER_WIDTH-1:0] iteration_next;
  soft_outcome_t [FLIGHT_COUNT-1:0]                 outcome_next;
  logic          [FLIGHT_COUNT-1:0]                 verdict_kept;
  logic          [FLIGHT_COUNT-1:0][ITER_WIDTH-1:0] iteration_kept;

  // Job updates. The steps below run in this order within a cycle: dispatch and entry, stage
  // start, bit launch, load verdict, bit phase verdict, context release, restarts, load request.
  always_comb begin
    logic [JOB_INDEX_WIDTH-1:0] job;

    job = '0;
    state_next = soft_state;
    verdict_due_next = verdict_due;
    iteration_next = iteration;
    outcome_next = outcome;

    // Dispatch and entry
    if (job_write) begin
      state_next[job_write_index] = dispatch_enter ? SOFT_START : SOFT_IDLE;
      verdict_due_next[job_write_index] = 1'b0;
      iteration_next[job_write_index] = '0;
      outcome_next[job_write_index] = '0;
    end
    if (verdict_enter) begin
      state_next[verdict_enter_job] = SOFT_START;
    end

    // Stage start
    if (start_skip) begin
      state_next[start_job] = SOFT_DONE;
    end
    if (read_pending) begin
      if (stage_rsp_parity_ok) begin
        state_next[start_job] = SOFT_READY;
      end else begin
        state_next[start_job] = SOFT_DONE;
        outcome_next[start_job].profile_error = 1'b1;
      end
    end
    if (restart_read_pending) begin
      iteration_next[restart_job] = '0;
      outcome_next[restart_job]   = '0;
      if (stage_rsp_parity_ok) begin
        state_next[restart_job] = SOFT_READY;
      end else begin
        state_next[restart_job] = SOFT_DONE;
        outcome_next[restart_job].profile_error = 1'b1;
      end
    end

    // A bit phase counts its iteration and expects its verdict from its launch, because its
    // verdict may come before its done. No job takes a verdict or leaves its context in the cycle
    // of its own bit launch, so those steps read the values without the launch, which keeps the
    // launcher's pick off their paths.
    iteration_kept = iteration_next;
    if (bit_launch) begin
      iteration_next[bit_launch_job]   = iteration[bit_launch_job] + 1'b1;
      verdict_due_next[bit_launch_job] = 1'b1;
    end

    for (int unsigned index = 0; index < FLIGHT_COUNT; index++) begin
      verdict_kept[index] = verdict_due[index] &&
          !(job_write && job_write_index == JOB_INDEX_WIDTH'(index)) &&
          !(verdict_take && soft_verdict_job_q == JOB_INDEX_WIDTH'(index));
    end

    // Load verdict
    if (load_verdict_take) begin
      job = load_verdict_job_q;
      if (load_verdict_zero_q) begin
        state_next[job] = SOFT_DONE;
        outcome_next[job].ok = 1'b1;
        outcome_next[job].corrected = load_verdict_corrected_q;
        outcome_next[job].up = load_verdict_up_q;
      end else if (aborted[job]) begin
        state_next[job] = SOFT_DONE;
      end else begin
        state_next[job] = SOFT_HELD;
      end
    end

    // Bit phase verdict. A zero ends the job even while a phase of it runs out, and that context
    // lets the job go at once. The verdict of a corrupt attempt only clears the wait for it.
    if (verdict_take) begin
      job = soft_verdict_job_q;
      verdict_due_next[job] = 1'b0;
      if (job_corrupt[job] && soft_state[job] == SOFT_FINAL) state_next[job] = SOFT_DONE;
    end
    if (verdict_take && !job_corrupt[soft_verdict_job_q]) begin
      job = soft_verdict_job_q;
      if (soft_verdict_zero_q) begin
        state_next[job] = SOFT_DONE;
        outcome_next[job].ok = 1'b1;
        outcome_next[job].iterations = iteration_kept[job];
        outcome_next[job].corrected = soft_verdict_corrected_q;
        outcome_next[job].up = soft_verdict_up_q;
      end else if (soft_state[job] == SOFT_FINAL) begin
        state_next[job] = SOFT_DONE;
        outcome_next[job].iterations = iteration_kept[job];
      end else if (!job_more[job]) begin
        outcome_next[job].iterations = iteration_kept[job];
      end
    end

    // Context release: an aborted or corrupt job, or a job at Kmax, with no phase in flight
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      job = context_job[index];
      if (context_release[index]) begin
        if (job_corrupt[job] && !aborted[job]) begin
          state_next[job] = SOFT_RESTART;
        end else if (soft_state[job] == SOFT_HELD && !job_finish[job]) begin
          state_next[job] = verdict_kept[job] ? SOFT_FINAL : SOFT_DONE;
        end
      end
    end
    if (ring_drop) begin
      state_next[ring_job] = SOFT_DONE;
    end

    // A corrupt job that already left its context waits to restart, whatever its verdict said.
    // The registered state is enough here, because no step above ends a corrupt job otherwise.
    for (int unsigned index = 0; index < FLIGHT_COUNT; index++) begin
      if (job_corrupt[index] && !aborted[index] && (soft_state[index] == SOFT_FINAL ||
          (soft_state[index] == SOFT_DONE && !outcome[index].profile_error &&
           !outcome[index].state_error))) begin
        state_next[index] = SOFT_RESTART;
        outcome_next[index].ok = 1'b0;
      end
    end

    // Restart decisions
    for (int unsigned index = 0; index < FLIGHT_COUNT; index++) begin
      if (expire[index]) begin
        state_next[index] = SOFT_DONE;
        outcome_next[index] = '0;
        outcome_next[index].state_error = 1'b1;
      end
      if (soft_state[index] == SOFT_RESTART && aborted[index] && !verdict_due[index] &&
          !restart_owned[index]) begin
        state_next[index] = SOFT_DONE;
      end
    end
    if (restart_drop) begin
      state_next[restart_job] = SOFT_DONE;
    end

    // Load request
    if (load_skip || load_drop) begin
      state_next[order_job] = SOFT_DONE;
    end
    if (load_take) begin
      state_next[load_job] = SOFT_LOAD;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_state  <= '{default: SOFT_IDLE};
      verdict_due <= '0;
    end else begin
      soft_state  <= state_next;
      verdict_due <= verdict_due_next;
    end
  end

  always_ff @(posedge clk) begin
    iteration <= iteration_next;
    outcome   <= outcome_next;
  end

endmodule

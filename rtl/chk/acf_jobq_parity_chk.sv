// Assertions for acf_jobq: state parity flags, attempts and restarts
module acf_jobq_parity_chk
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Dispatch
    input logic                       dispatch_valid,
    input logic                       dispatch_ready,
    input logic [JOB_INDEX_WIDTH-1:0] dispatch_job,

    // Scheduler state
    input soft_state_e [FLIGHT_COUNT-1:0] soft_state,
    input logic        [FLIGHT_COUNT-1:0] verdict_due,

    // Loader and bit phase verdicts
    input logic                       load_valid,
    input logic                       load_ready,
    input logic [JOB_INDEX_WIDTH-1:0] load_job,
    input logic                       load_verdict_valid,
    input logic [JOB_INDEX_WIDTH-1:0] load_verdict_job,
    input logic                       soft_verdict_valid,
    input logic [JOB_INDEX_WIDTH-1:0] soft_verdict_job,
    input logic [  ATTEMPT_WIDTH-1:0] soft_verdict_attempt,

    // Launchers and the two units
    input logic                       line_start,
    input logic [  CONTEXT_WIDTH-1:0] line_start_context,
    input logic [JOB_INDEX_WIDTH-1:0] line_start_job,
    input logic [  ATTEMPT_WIDTH-1:0] line_start_attempt,
    input logic                       line_done,
    input logic [  CONTEXT_WIDTH-1:0] line_done_context,
    input logic                       bit_start,
    input logic [  CONTEXT_WIDTH-1:0] bit_start_context,
    input logic [JOB_INDEX_WIDTH-1:0] bit_start_job,
    input logic                       bit_done,
    input logic [  CONTEXT_WIDTH-1:0] bit_done_context,

    // State parity and restarts
    input parity_flag_t                                        line_flag,
    input parity_flag_t                                        acc_flag,
    input parity_flag_t                                        bit_flag,
    input logic         [RESTART_WIDTH-1:0]                    restart_limit,
    input logic         [ FLIGHT_COUNT-1:0][ATTEMPT_WIDTH-1:0] job_attempt,
    input logic         [ FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] job_restarts,
    input logic         [ FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] job_limit,
    input logic         [ FLIGHT_COUNT-1:0]                    job_corrupt,
    input logic         [ FLIGHT_COUNT-1:0]                    job_held,
    input logic         [ FLIGHT_COUNT-1:0]                    job_counted,

    // Records and completions
    input logic  done_valid,
    // verilator lint_off UNUSEDSIGNAL
    input done_t done_rec,
    // verilator lint_on UNUSEDSIGNAL
    input logic  soft_done_valid,
    input logic  soft_done_ready,
    // verilator lint_off UNUSEDSIGNAL
    input done_t soft_done_rec,
    // verilator lint_on UNUSEDSIGNAL
    input logic  hard_complete_valid,
    input done_t hard_complete_rec,
    input logic  soft_complete_valid,
    input done_t soft_complete_rec
);

  // Failures, counted for the testbench summary
  int unsigned failures = 0;

  function automatic void failed(string name);
    failures++;
    $error("acf_jobq_parity_chk: %s failed at %0t", name, $time);
  endfunction

  // Job indices in flight
  logic  [FLIGHT_COUNT-1:0] busy;
  logic                     complete_valid;
  // verilator lint_off UNUSEDSIGNAL
  done_t                    complete_rec;
  // verilator lint_on UNUSEDSIGNAL

  assign complete_valid = hard_complete_valid || soft_complete_valid;
  assign complete_rec   = hard_complete_valid ? hard_complete_rec : soft_complete_rec;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      if (complete_valid && complete_rec.bound) begin
        busy[complete_rec.job] <= 1'b0;
      end
      if (dispatch_valid && dispatch_ready) begin
        busy[dispatch_job] <= 1'b1;
      end
    end
  end

  // Shadows of loads and phases
  logic                                          load_take;
  logic                                          load_again;
  logic [CONTEXT_COUNT-1:0]                      line_flight;
  logic [CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] flight_job;
  logic [CONTEXT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] flight_attempt;
  // verilator lint_off UNUSEDSIGNAL
  logic [ FLIGHT_COUNT-1:0]                      loaded;
  logic [CONTEXT_COUNT-1:0]                      bit_flight;
  logic [CONTEXT_COUNT-1:0]                      last_line;
  // verilator lint_on UNUSEDSIGNAL

  acf_jobq_chk_phases u_phases (
      .clk               (clk),
      .rst_n             (rst_n),
      .dispatch_valid    (dispatch_valid),
      .dispatch_ready    (dispatch_ready),
      .dispatch_job      (dispatch_job),
      .load_valid        (load_valid),
      .load_ready        (load_ready),
      .load_job          (load_job),
      .job_restarts      (job_restarts),
      .line_start        (line_start),
      .line_start_context(line_start_context),
      .line_start_job    (line_start_job),
      .line_start_attempt(line_start_attempt),
      .line_done         (line_done),
      .line_done_context (line_done_context),
      .bit_start         (bit_start),
      .bit_start_context (bit_start_context),
      .bit_start_job     (bit_start_job),
      .bit_done          (bit_done),
      .bit_done_context  (bit_done_context),
      .loaded            (loaded),
      .load_again        (load_again),
      .line_flight       (line_flight),
      .bit_flight        (bit_flight),
      .last_line         (last_line),
      .flight_job        (flight_job),
      .flight_attempt    (flight_attempt)
  );

  assign load_take = load_valid && load_ready;

  // State parity: flags that name a job's current attempt
  parity_flag_t [ FLAG_SOURCES-1:0]                      flags;
  logic         [ FLIGHT_COUNT-1:0]                      flag_match;
  logic         [ FLIGHT_COUNT-1:0]                      flagged;
  logic         [ FLIGHT_COUNT-1:0]                      bit_quiet;
  logic         [ FLIGHT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] quiet_attempt;
  logic         [CONTEXT_COUNT-1:0]                      line_ended;
  int unsigned                                           line_age           [CONTEXT_COUNT];
  logic         [CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] line_ended_job;
  logic         [CONTEXT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] line_ended_attempt;
  logic                                                  stale_flag;

  assign flags = {bit_flag, acc_flag, line_flag};

  always_comb begin
    flag_match = '0;
    stale_flag = 1'b0;
    for (int unsigned source = 0; source < FLAG_SOURCES; source++) begin
      if (flags[source].valid) begin
        if (flags[source].attempt == job_attempt[flags[source].job]) begin
          flag_match[flags[source].job] = 1'b1;
        end else begin
          stale_flag = 1'b1;
        end
      end
    end
  end

  // A flag marks the attempt for the checks below when it cannot be held: every bit phase flag,
  // and a line flag while the job iterates with no verdict due
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flagged <= '0;
      bit_quiet <= '0;
      line_ended <= '0;
    end else begin
      for (int unsigned source = 0; source < FLAG_SOURCES; source++) begin
        if (flags[source].valid && flags[source].attempt == job_attempt[flags[source].job] &&
            (flags[source].bit_phase || (soft_state[flags[source].job] == SOFT_HELD &&
                                         !verdict_due[flags[source].job]))) begin
          flagged[flags[source].job] <= 1'b1;
        end
      end
      if (load_take) flagged[load_job] <= 1'b0;

      if (soft_verdict_valid) begin
        bit_quiet[soft_verdict_job] <= 1'b1;
        quiet_attempt[soft_verdict_job] <= soft_verdict_attempt;
      end
      if (bit_start) bit_quiet[bit_start_job] <= 1'b0;

      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        line_age[index] <= line_age[index] + 1;
        if (line_done && line_done_context == CONTEXT_WIDTH'(index) && line_flight[index]) begin
          line_ended[index] <= 1'b1;
          line_age[index] <= 0;
          line_ended_job[index] <= flight_job[index];
          line_ended_attempt[index] <= flight_attempt[index];
        end
      end
    end
  end

  a_flagged_not_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_done_valid && soft_done_rec.status == STATUS_OK |-> !flagged[soft_done_rec.job])
  else failed("a_flagged_not_ok");
  a_restart_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_restarts[0] <= job_limit[0] && job_restarts[1] <= job_limit[1] &&
        job_restarts[2] <= job_limit[2] && job_restarts[3] <= job_limit[3])
  else failed("a_restart_limit");
  a_bit_flag_by_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    bit_flag.valid && bit_quiet[bit_flag.job] |-> bit_flag.attempt != quiet_attempt[bit_flag.job])
  else failed("a_bit_flag_by_verdict");
  for (genvar index = 0; index < CONTEXT_COUNT; index++) begin : g_line_drain
    a_line_flag_drain :
    assert property (@(posedge clk) disable iff (!rst_n)
      (line_flag.valid && line_flag.context_id == index || acc_flag.valid &&
           acc_flag.context_id == index) && line_ended[index] && !line_flight[index] &&
          (line_flag.valid ? line_flag.job : acc_flag.job) == line_ended_job[index] &&
          (line_flag.valid ? line_flag.attempt : acc_flag.attempt) == line_ended_attempt[index] |->
          line_age[index] < PARITY_DRAIN)
    else failed("a_line_flag_drain");
  end

  // Stale flags change nothing: an attempt turns corrupt or holds an error only after a flag
  // that named it, or at the verdict of a held error
  for (genvar job = 0; job < FLIGHT_COUNT; job++) begin : g_flag_effect
    a_corrupt_cause :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        job_corrupt[job]
    ) |-> $past(
        flag_match[job], 2
    ) || $past(
        job_held[job]
    ))
    else failed("a_corrupt_cause");
    a_held_cause :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        job_held[job]
    ) |-> $past(
        flag_match[job], 2
    ))
    else failed("a_held_cause");
  end

  // A job parked for its last verdict leaves SOFT_FINAL with that verdict, whatever its attempt
  for (genvar job = 0; job < FLIGHT_COUNT; job++) begin : g_final_wait
    a_final_waits :
    assert property (@(posedge clk) disable iff (!rst_n)
      soft_state[job] == SOFT_FINAL |-> verdict_due[job])
    else failed("a_final_waits");
  end

  // Restarts seen from outside the counters: an attempt that advances with no dispatch is a
  // restart pick. The limit is latched here from the dispatch cycle.
  logic [FLIGHT_COUNT-1:0][ATTEMPT_WIDTH-1:0] attempt_before;
  logic [FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] restarts_seen;
  logic [FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] limit_seen;
  logic [FLIGHT_COUNT-1:0]                    dispatched_now;
  logic [FLIGHT_COUNT-1:0]                    restarted;
  logic [FLIGHT_COUNT-1:0]                    attempt_flagged;
  logic [FLIGHT_COUNT-1:0][ATTEMPT_WIDTH-1:0] flagged_attempt;

  // The shadow is cleared with the counters. A reset of one cycle would otherwise leave the
  // attempt from before it in attempt_before, and the first cycle after it would look like a
  // restart pick of every index whose attempt was not zero.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispatched_now  <= '0;
      attempt_flagged <= '0;
      attempt_before  <= '0;
      restarts_seen   <= '0;
      limit_seen      <= '0;
    end else begin
      dispatched_now <= '0;
      if (dispatch_valid && dispatch_ready) dispatched_now[dispatch_job] <= 1'b1;
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        if (flag_match[job]) begin
          attempt_flagged[job] <= 1'b1;
          flagged_attempt[job] <= job_attempt[job];
        end
      end
      if (dispatch_valid && dispatch_ready) attempt_flagged[dispatch_job] <= 1'b0;

      attempt_before <= job_attempt;
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        if (restarted[job]) restarts_seen[job] <= restarts_seen[job] + 1'b1;
      end
      if (dispatch_valid && dispatch_ready) begin
        restarts_seen[dispatch_job] <= '0;
        limit_seen[dispatch_job] <= restart_limit;
      end
    end
  end

  // Restart state after reset
  logic reset_before;

  always_ff @(posedge clk) reset_before <= !rst_n;

  a_restart_state_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    reset_before |-> job_attempt == '0 && job_restarts == '0 && job_limit == '0 &&
        job_corrupt == '0 && job_held == '0 && job_counted == '0)
  else failed("a_restart_state_reset");

  always_comb begin
    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      restarted[job] = rst_n && job_attempt[job] != attempt_before[job] && !dispatched_now[job];
    end
  end

  for (genvar job = 0; job < FLIGHT_COUNT; job++) begin : g_restart_count
    a_dispatch_attempt :
    assert property (@(posedge clk) disable iff (!rst_n)
      dispatched_now[job] |-> job_attempt[job] == attempt_before[job] + 1'b1 &&
          job_restarts[job] == '0 && job_limit[job] == limit_seen[job])
    else failed("a_dispatch_attempt");
    a_restart_pick :
    assert property (@(posedge clk) disable iff (!rst_n)
      restarted[job] |-> job_attempt[job] == attempt_before[job] + 1'b1 &&
          restarts_seen[job] < limit_seen[job] && $past(
        soft_state[job] == SOFT_RESTART
    ))
    else failed("a_restart_pick");
    a_restart_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      busy[job] && !restarted[job] |-> job_restarts[job] == restarts_seen[job])
    else failed("a_restart_count");
  end

  // A restart holds the channel ring from its pick until its load is taken or the job ends, so
  // no job of the soft order is loaded meanwhile
  logic [FLIGHT_COUNT-1:0] restart_held;
  logic [FLIGHT_COUNT-1:0] restart_held_now;

  always_comb begin
    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      restart_held_now[job] = (restart_held[job] || restarted[job]) && soft_state[job] != SOFT_DONE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_held <= '0;
    end else begin
      restart_held <= restart_held_now;
      if (load_take) restart_held[load_job] <= 1'b0;
    end
  end

  a_restart_loads_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_take && restart_held_now != '0 |-> restart_held_now[load_job])
  else failed("a_restart_loads_first");

  a_soft_restarts :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_done_valid |-> soft_done_rec.restarts == restarts_seen[soft_done_rec.job])
  else failed("a_soft_restarts");
  a_hard_restarts :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> done_rec.restarts == '0)
  else failed("a_hard_restarts");
  a_state_error_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_done_valid && soft_done_rec.status == STATUS_STATE_ERROR |->
        attempt_flagged[soft_done_rec.job] &&
        flagged_attempt[soft_done_rec.job] == job_attempt[soft_done_rec.job] &&
        restarts_seen[soft_done_rec.job] >= limit_seen[soft_done_rec.job] &&
        soft_done_rec.stage == STAGE_NONE && soft_done_rec.iterations == '0 &&
        soft_done_rec.corrected == '0 && !soft_done_rec.retry)
  else failed("a_state_error_record");

  // Open windows per job index. A line phase is open while it runs and until PARITY_DRAIN
  // cycles after its done, a bit phase until its verdict and a load until its verdict. A line
  // window whose job has completed since it opened is the tail of a speculative line phase after a
  // zero verdict, and is not held against the index's next attempt.
  localparam int unsigned AttemptCount = 2 ** ATTEMPT_WIDTH;

  logic [ FLIGHT_COUNT-1:0][AttemptCount-1:0] line_open;
  logic [ FLIGHT_COUNT-1:0]                   bit_open;
  logic [ FLIGHT_COUNT-1:0]                   load_open;
  logic [ FLIGHT_COUNT-1:0][AttemptCount-1:0] line_open_before;
  logic [ FLIGHT_COUNT-1:0]                   verdict_open_before;
  logic [CONTEXT_COUNT-1:0]                   window_tail;
  logic [CONTEXT_COUNT-1:0]                   flight_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bit_open <= '0;
      load_open <= '0;
      line_open_before <= '0;
      verdict_open_before <= '0;
      window_tail <= '0;
      flight_tail <= '0;
    end else begin
      if (soft_verdict_valid) bit_open[soft_verdict_job] <= 1'b0;
      if (bit_start) bit_open[bit_start_job] <= 1'b1;
      if (load_verdict_valid) load_open[load_verdict_job] <= 1'b0;
      if (load_take) load_open[load_job] <= 1'b1;
      line_open_before <= line_open;
      verdict_open_before <= bit_open | load_open;
      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        if (soft_done_valid && soft_done_ready && soft_done_rec.job == flight_job[index]) begin
          flight_tail[index] <= 1'b1;
        end
        if (soft_done_valid && soft_done_ready && soft_done_rec.job == line_ended_job[index]) begin
          window_tail[index] <= 1'b1;
        end
        if (line_done && line_done_context == CONTEXT_WIDTH'(index) && line_flight[index]) begin
          window_tail[index] <= flight_tail[index];
        end
        if (line_start && line_start_context == CONTEXT_WIDTH'(index)) begin
          flight_tail[index] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    line_open = '0;
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      if (line_flight[index] && !flight_tail[index]) begin
        line_open[flight_job[index]][flight_attempt[index]] = 1'b1;
      end
      if (line_ended[index] && !line_flight[index] && !window_tail[index] &&
          line_age[index] < PARITY_DRAIN) begin
        line_open[line_ended_job[index]][line_ended_attempt[index]] = 1'b1;
      end
    end
  end

  // A new attempt number must not name a line window that is still open, which a 2-bit attempt
  // could after four advances of one job index, and no verdict of the index may be outstanding
  for (genvar job = 0; job < FLIGHT_COUNT; job++) begin : g_attempt_fresh
    a_attempt_fresh :
    assert property (@(posedge clk) disable iff (!rst_n)
      job_attempt[job] != attempt_before[job] |->
          !line_open_before[job][job_attempt[job]] && !verdict_open_before[job])
    else failed("a_attempt_fresh");
  end

  // Cover points, reported at the end of the run. A test demands points with
  // +CHECKER_COVER=name,name and then fails at its end if one of them was never reached.
  localparam int unsigned CoverCount = 7;

  int unsigned                  cover_hits     [CoverCount];
  logic        [CoverCount-1:0] cover_event;
  logic                         soft_handshake;

  initial cover_hits = '{default: 0};

  function automatic bit demanded(string list, string name);
    int start = 0;
    for (int index = 0; index <= list.len(); index++) begin
      if (index == list.len() || list[index] == ",") begin
        if (list.substr(start, index - 1) == name) return 1'b1;
        start = index + 1;
      end
    end
    return 1'b0;
  endfunction

  function automatic string cover_name(int unsigned index);
    case (index)
      0: return "restart_taken";
      1: return "state_error_done";
      2: return "spec_error_dropped";
      3: return "stale_flag_dropped";
      4: return "abort_meets_error";
      5: return "restart_profile_error";
      default: return "restart_limit_lowered";
    endcase
  endfunction

  assign soft_handshake = soft_done_valid && soft_done_ready;

  always_comb begin
    cover_event = '0;
    cover_event[0] = load_again;
    cover_event[1] = soft_handshake && soft_done_rec.status == STATUS_STATE_ERROR;
    cover_event[2] = soft_handshake && soft_done_rec.status == STATUS_OK &&
        job_counted[soft_done_rec.job];
    cover_event[3] = stale_flag;
    cover_event[4] = soft_handshake && soft_done_rec.status == STATUS_ABORTED &&
        job_counted[soft_done_rec.job];
    cover_event[5] = soft_handshake && soft_done_rec.status == STATUS_PROFILE_ERROR &&
        soft_done_rec.restarts != '0;
    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      if (soft_state[job] == SOFT_RESTART && job_limit[job] > restart_limit) cover_event[6] = 1'b1;
    end
  end

  always @(posedge clk) begin
    for (int unsigned index = 0; index < CoverCount; index++) begin
      if (cover_event[index] && rst_n) cover_hits[index] <= cover_hits[index] + 1;
    end
  end

  final begin
    string demand;
    for (int unsigned index = 0; index < CoverCount; index++) begin
      $display("CHECKER_COVER %s=%0d", cover_name(index), cover_hits[index]);
      if ($value$plusargs(
              "CHECKER_COVER=%s", demand
          ) && demanded(
              demand, cover_name(index)
          ) && cover_hits[index] == 0) begin
        failures++;
        $error("acf_jobq_parity_chk: cover point %s was demanded and never reached", cover_name(
               index));
      end
    end
  end

endmodule

bind acf_jobq acf_jobq_parity_chk u_parity_chk (.*);

// Assertions for acf_jobq: the soft scheduler, its contexts and the soft records
module acf_jobq_soft_chk
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Dispatch and pass closes
    input logic                         dispatch_valid,
    input logic                         dispatch_ready,
    input logic   [JOB_INDEX_WIDTH-1:0] dispatch_job,
    input logic   [      TAG_WIDTH-1:0] dispatch_tag,
    input logic   [     PASS_WIDTH-1:0] dispatch_pass_count,
    input route_e                       dispatch_route,
    input logic                         close_valid,
    input logic   [JOB_INDEX_WIDTH-1:0] close_job,
    input logic                         close_framing_error,

    // Hard verdicts and soft entry
    input logic                       hard_verdict_valid,
    input logic [JOB_INDEX_WIDTH-1:0] hard_verdict_job,
    input logic                       hard_verdict_zero,
    input logic                       verdict_enter,
    input logic [JOB_INDEX_WIDTH-1:0] verdict_enter_job,
    input logic                       dispatch_enter,

    // Scheduler state
    input logic        [FLIGHT_COUNT-1:0]                    job_closed,
    input soft_state_e [FLIGHT_COUNT-1:0]                    soft_state,
    input logic        [FLIGHT_COUNT-1:0]                    verdict_due,
    input logic        [FLIGHT_COUNT-1:0][   ITER_WIDTH-1:0] iteration,
    input job_result_t [FLIGHT_COUNT-1:0]                    job_result,
    input logic        [FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] job_restarts,
    input logic        [FLIGHT_COUNT-1:0]                    job_corrupt,

    // Loader and soft verdicts
    input logic                       load_valid,
    input logic                       load_ready,
    input logic [JOB_INDEX_WIDTH-1:0] load_job,
    input logic                       load_verdict_valid,
    input logic [JOB_INDEX_WIDTH-1:0] load_verdict_job,
    input logic                       load_verdict_zero,
    input logic [BIT_COUNT_WIDTH-1:0] load_verdict_corrected,
    input logic [BIT_COUNT_WIDTH-1:0] load_verdict_up,
    input logic                       soft_verdict_valid,
    input logic [JOB_INDEX_WIDTH-1:0] soft_verdict_job,
    input logic                       soft_verdict_zero,
    input logic [BIT_COUNT_WIDTH-1:0] soft_verdict_corrected,
    input logic [BIT_COUNT_WIDTH-1:0] soft_verdict_up,

    // Launchers and the two units
    input logic                       line_start,
    input logic [  CONTEXT_WIDTH-1:0] line_start_context,
    input logic [JOB_INDEX_WIDTH-1:0] line_start_job,
    input logic [  ATTEMPT_WIDTH-1:0] line_start_attempt,
    input logic                       line_start_from_channel,
    input logic                       line_issuing,
    input logic                       line_issue_next_last,
    input logic                       line_issue_last,
    input logic                       line_done,
    input logic [  CONTEXT_WIDTH-1:0] line_done_context,
    input logic                       bit_start,
    input logic [  CONTEXT_WIDTH-1:0] bit_start_context,
    input logic [JOB_INDEX_WIDTH-1:0] bit_start_job,
    input logic                       bit_start_from_channel,
    input logic                       bit_issuing,
    input logic                       bit_issue_next_last,
    input logic                       bit_issue_last,
    input logic                       bit_done,
    input logic [  CONTEXT_WIDTH-1:0] bit_done_context,

    // Contexts and the channel ring
    input logic        [ CONTEXTS_WIDTH-1:0]                      contexts,
    input logic        [  CONTEXT_COUNT-1:0]                      context_bound,
    input logic        [  CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] context_job,
    input logic        [  CONTEXT_COUNT-1:0]                      context_busy,
    input logic        [  CONTEXT_COUNT-1:0]                      context_release,
    input logic        [  CONTEXT_COUNT-1:0]                      line_ready,
    input logic        [  CONTEXT_COUNT-1:0]                      line_speculative,
    input logic        [  CONTEXT_COUNT-1:0]                      bit_ready,
    input logic                                                   line_launch,
    input logic                                                   bit_launch,
    input ring_state_e                                            ring_state,
    input logic        [JOB_INDEX_WIDTH-1:0]                      ring_job,

    // Admissions, profile reads and the algorithm of each phase start
    input logic                                           admit_valid,
    input logic       [    TAG_WIDTH-1:0]                 cmd_tag,
    input logic       [   SLOT_WIDTH-1:0]                 cmd_slot,
    input logic       [   SLOT_COUNT-1:0]                 admission_bank,
    input logic                                           profile_req_valid,
    input logic       [   SLOT_WIDTH-1:0]                 profile_req_slot,
    input logic                                           profile_req_bank,
    input logic                                           profile_rsp_valid,
    input logic       [PROFILE_WORDS-1:0][WORD_WIDTH-1:0] profile_rsp_words,
    input algorithm_e                                     line_start_algorithm,
    input algorithm_e                                     bit_start_algorithm,

    // Records and completions
    input logic                   abort_valid,
    input logic  [ TAG_WIDTH-1:0] abort_tag,
    input logic  [SLOT_COUNT-1:0] slot_mark,
    input logic                   done_valid,
    input logic                   done_ready,
    input done_t                  done_rec,
    input logic                   soft_done_valid,
    input logic                   soft_done_ready,
    input done_t                  soft_done_rec,
    input logic                   hard_complete_valid,
    input done_t                  hard_complete_rec,
    input logic                   soft_complete_valid,
    input done_t                  soft_complete_rec
);

  // Failures, counted for the testbench summary
  int unsigned failures = 0;

  function automatic void failed(string name);
    failures++;
    $error("acf_jobq_soft_chk: %s failed at %0t", name, $time);
  endfunction

  // Soft path shadow: entry order, load, phases and verdicts per job index
  localparam int unsigned COUNT_WIDTH = ITER_WIDTH + 1;

  logic        [ FLIGHT_COUNT-1:0]                      soft_entered;
  int unsigned                                          soft_rank        [FLIGHT_COUNT];
  int unsigned                                          soft_entries;
  int unsigned                                          soft_handed_rank;
  logic        [ FLIGHT_COUNT-1:0]                      bound_seen;
  logic        [ FLIGHT_COUNT-1:0][  CONTEXT_WIDTH-1:0] bound_context;
  logic        [ FLIGHT_COUNT-1:0]                      load_seen;
  logic        [ FLIGHT_COUNT-1:0]                      load_zero;
  logic        [ FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] load_corrected;
  logic        [ FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] load_up;
  logic        [ FLIGHT_COUNT-1:0][    COUNT_WIDTH-1:0] bit_phases;
  logic        [ FLIGHT_COUNT-1:0][    COUNT_WIDTH-1:0] soft_verdicts;
  logic        [ FLIGHT_COUNT-1:0]                      soft_zero;
  logic        [ FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] soft_corrected;
  logic        [ FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] soft_up;
  logic                                                 load_take;
  logic                                                 soft_hold;
  logic                                                 soft_hit;
  done_t                                                soft_previous;
  logic        [ FLIGHT_COUNT-1:0]                      aborted;

  // Shadows of the job indices, loads and phases
  logic        [ FLIGHT_COUNT-1:0]                      busy;
  logic        [ FLIGHT_COUNT-1:0]                      handed;
  logic        [ FLIGHT_COUNT-1:0][      TAG_WIDTH-1:0] job_tag;
  route_e                                               job_route        [FLIGHT_COUNT];
  logic        [ FLIGHT_COUNT-1:0][     PASS_WIDTH-1:0] job_passes;
  logic        [ FLIGHT_COUNT-1:0][     PASS_WIDTH-1:0] next_pass;
  logic        [ FLIGHT_COUNT-1:0]                      framing_seen;
  logic        [ FLIGHT_COUNT-1:0]                      loaded;
  logic                                                 load_again;
  logic        [CONTEXT_COUNT-1:0]                      line_flight;
  logic        [CONTEXT_COUNT-1:0]                      bit_flight;
  logic        [CONTEXT_COUNT-1:0]                      last_line;
  logic        [CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] flight_job;
  // verilator lint_off UNUSEDSIGNAL
  logic        [CONTEXT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] flight_attempt;
  // verilator lint_on UNUSEDSIGNAL

  acf_jobq_chk_jobs u_jobs (
      .clk                (clk),
      .rst_n              (rst_n),
      .dispatch_valid     (dispatch_valid),
      .dispatch_ready     (dispatch_ready),
      .dispatch_job       (dispatch_job),
      .dispatch_tag       (dispatch_tag),
      .dispatch_pass_count(dispatch_pass_count),
      .dispatch_route     (dispatch_route),
      .close_valid        (close_valid),
      .close_job          (close_job),
      .close_framing_error(close_framing_error),
      .done_valid         (done_valid),
      .done_ready         (done_ready),
      .done_rec           (done_rec),
      .soft_done_valid    (soft_done_valid),
      .soft_done_ready    (soft_done_ready),
      .soft_done_rec      (soft_done_rec),
      .hard_complete_valid(hard_complete_valid),
      .hard_complete_rec  (hard_complete_rec),
      .soft_complete_valid(soft_complete_valid),
      .soft_complete_rec  (soft_complete_rec),
      .busy               (busy),
      .handed             (handed),
      .job_tag            (job_tag),
      .job_route          (job_route),
      .job_passes         (job_passes),
      .next_pass          (next_pass),
      .framing_seen       (framing_seen)
  );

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

  for (genvar job = 0; job < FLIGHT_COUNT; job++) begin : g_aborted
    assign aborted[job] = job_result[job].aborted;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_entered <= '0;
      soft_entries <= 0;
      soft_handed_rank <= 0;
      soft_hold <= 1'b0;
    end else begin
      // A verdict entry goes ahead of a dispatch entry in the same cycle
      if (verdict_enter) begin
        soft_entered[verdict_enter_job] <= 1'b1;
        soft_rank[verdict_enter_job] <= soft_entries + 1;
      end
      if (dispatch_valid && dispatch_ready) begin
        soft_entered[dispatch_job] <= dispatch_enter;
        soft_rank[dispatch_job] <= soft_entries + 1 + 32'(verdict_enter);
      end
      soft_entries <= soft_entries + 32'(verdict_enter) + 32'(dispatch_enter);
      if (soft_done_valid && soft_done_ready) begin
        soft_handed_rank <= soft_rank[soft_done_rec.job];
      end
      soft_hold <= soft_done_valid && !soft_done_ready;
    end
    soft_hit <= abort_valid && soft_done_rec.owner && soft_done_rec.tag == abort_tag;
    soft_previous <= stale_marked(soft_done_rec, slot_mark);
  end

  always_ff @(posedge clk) begin
    if (load_take) begin
      bound_seen[load_job] <= 1'b0;
    end
    if (line_start && line_start_from_channel) begin
      bound_seen[line_start_job] <= 1'b1;
      bound_context[line_start_job] <= line_start_context;
    end
    if (load_again) begin
      load_seen[load_job] <= 1'b0;
      load_zero[load_job] <= 1'b0;
      bit_phases[load_job] <= '0;
      soft_verdicts[load_job] <= '0;
      soft_zero[load_job] <= 1'b0;
    end
    if (load_verdict_valid) begin
      load_seen[load_verdict_job] <= 1'b1;
      load_zero[load_verdict_job] <= load_verdict_zero;
      load_corrected[load_verdict_job] <= load_verdict_corrected;
      load_up[load_verdict_job] <= load_verdict_up;
    end
    if (bit_start) begin
      bit_phases[bit_start_job] <= bit_phases[bit_start_job] + 1'b1;
    end
    if (soft_verdict_valid) begin
      soft_verdicts[soft_verdict_job] <= soft_verdicts[soft_verdict_job] + 1'b1;
      if (soft_verdict_zero) begin
        soft_zero[soft_verdict_job] <= 1'b1;
        soft_corrected[soft_verdict_job] <= soft_verdict_corrected;
        soft_up[soft_verdict_job] <= soft_verdict_up;
      end
    end
    if (dispatch_valid && dispatch_ready) begin
      bound_seen[dispatch_job] <= 1'b0;
      load_seen[dispatch_job] <= 1'b0;
      load_zero[dispatch_job] <= 1'b0;
      bit_phases[dispatch_job] <= '0;
      soft_verdicts[dispatch_job] <= '0;
      soft_zero[dispatch_job] <= 1'b0;
    end
  end

  // Soft entry
  a_soft_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    verdict_enter |-> hard_verdict_valid && hard_verdict_job == verdict_enter_job &&
        !hard_verdict_zero && busy[verdict_enter_job] &&
        job_route[verdict_enter_job] == ROUTE_HARD && !soft_entered[verdict_enter_job])
  else failed("a_soft_entry");

  // Load requests: once per attempt, after the job's last pass, into a free channel ring
  a_load_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_valid && !load_ready |=> load_valid && $stable(
      load_job
  ))
  else failed("a_load_stable");
  a_load_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_take |-> busy[load_job] && soft_entered[load_job] && (!loaded[load_job] || load_again) &&
        job_closed[load_job] && soft_state[load_job] == SOFT_READY && ring_state == RING_FREE)
  else failed("a_load_request");

  // One owner of the channel ring: at most one job loading, and the job that waits there is in
  // no context
  logic [2:0] loading_jobs;

  always_comb begin
    loading_jobs = '0;
    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      loading_jobs = loading_jobs + 3'(soft_state[job] == SOFT_LOAD);
    end
  end

  a_ring_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    loading_jobs <= 3'd1 && (loading_jobs == '0 || ring_state == RING_LOADING))
  else failed("a_ring_owner");
  for (genvar index = 0; index < CONTEXT_COUNT; index++) begin : g_ring_apart
    a_ring_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
      ring_state == RING_WAITING |-> !(context_bound[index] && context_job[index] == ring_job))
    else failed("a_ring_apart");
  end
  a_bind_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_start && line_start_from_channel |-> ring_state == RING_READING &&
        ring_job == line_start_job && loaded[line_start_job] && load_seen[line_start_job] &&
        !load_zero[line_start_job] && !bound_seen[line_start_job])
  else failed("a_bind_ring");
  a_bit_channel :
  assert property (@(posedge clk) disable iff (!rst_n) bit_start |-> !bit_start_from_channel)
  else failed("a_bit_channel");

  // Contexts: one job each, one phase at a time, never both units, and a full barrier
  for (genvar index = 0; index < CONTEXT_COUNT; index++) begin : g_context
    for (genvar other = index + 1; other < CONTEXT_COUNT; other++) begin : g_other
      a_context_job :
      assert property (@(posedge clk) disable iff (!rst_n)
        context_bound[index] && context_bound[other] |->
            context_job[index] != context_job[other])
      else failed("a_context_job");
    end
    a_context_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(line_flight[index] && bit_flight[index]) && context_busy[index] ==
          (line_flight[index] || bit_flight[index] || line_start && line_start_context == index ||
           bit_start && bit_start_context == index))
    else failed("a_context_phase");
    a_context_barrier :
    assert property (@(posedge clk) disable iff (!rst_n)
      (line_start && line_start_context == index || bit_start && bit_start_context == index) |->
          !line_flight[index] && !bit_flight[index] &&
          !(line_start && bit_start && line_start_context == bit_start_context))
    else failed("a_context_barrier");
    a_context_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      (line_start && line_start_context == index && !line_start_from_channel) |->
          !last_line[index] && flight_job[index] == line_start_job)
    else failed("a_context_order");
    a_bit_after_line :
    assert property (@(posedge clk) disable iff (!rst_n)
      (bit_start && bit_start_context == index) |->
          last_line[index] && flight_job[index] == bit_start_job)
    else failed("a_bit_after_line");
    a_context_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      context_bound[index] |-> soft_state[context_job[index]] == SOFT_HELD &&
          (bound_seen[context_job[index]] && bound_context[context_job[index]] == index ||
           line_start && line_start_from_channel && line_start_context == index &&
           line_start_job == context_job[index]))
    else failed("a_context_held");

    // Release of an aborted or corrupt job: the cycle after it has no phase in flight
    a_release_stopped :
    assert property (@(posedge clk) disable iff (!rst_n)
      context_bound[index] && !context_busy[index] &&
          (aborted[context_job[index]] || job_corrupt[context_job[index]]) |=>
          !context_bound[index])
    else failed("a_release_stopped");
  end

  // Phase starts only when the unit can take them: while it issues nothing, or with its last
  // group
  a_line_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_start |-> !line_issuing || line_issue_last)
  else failed("a_line_take");
  a_bit_take :
  assert property (@(posedge clk) disable iff (!rst_n) bit_start |-> !bit_issuing || bit_issue_last)
  else failed("a_bit_take");

  // No unit idles while a ready context exists: the launcher decides in every cycle in which a
  // start could follow, the group before the last included
  a_line_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_ready != '0 && !line_start &&
        (!line_issuing || line_issue_next_last || line_issue_last) |-> line_launch ##1 line_start)
  else failed("a_line_busy");
  a_bit_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    bit_ready != '0 && !bit_start && (!bit_issuing || bit_issue_next_last || bit_issue_last) |->
        bit_launch ##1 bit_start)
  else failed("a_bit_busy");

  // A context ready at the group before the last starts its phase with the last group, so the
  // phases follow each other with no idle cycle
  a_line_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_ready != '0 && line_issue_next_last |=> line_start && line_issue_last)
  else failed("a_line_no_gap");
  a_bit_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    bit_ready != '0 && bit_issue_next_last |=> bit_start && bit_issue_last)
  else failed("a_bit_no_gap");

  // Bindings: the lowest free context, only while fewer than CONTEXTS are taken
  logic [ CONTEXT_COUNT-1:0] taken_before;
  logic [               2:0] taken_count;
  logic [CONTEXTS_WIDTH-1:0] contexts_before;

  always_ff @(posedge clk) begin
    taken_before <= context_bound | context_busy;
    contexts_before <= contexts;
  end

  always_comb begin
    taken_count = '0;
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      taken_count = taken_count + 3'(taken_before[index]);
    end
  end

  a_bind_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_start && line_start_from_channel |-> !taken_before[line_start_context] &&
        taken_count < {1'b0, contexts_before} &&
        (line_start_context == '0 || taken_before[0]) &&
        (line_start_context != CONTEXT_WIDTH'(2) || taken_before[1]))
  else failed("a_bind_lowest");

  // A bit phase follows the job's line phase on the job's own context
  a_bit_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    bit_start |-> busy[bit_start_job] && soft_entered[bit_start_job] && loaded[bit_start_job] &&
        bound_seen[bit_start_job] && bound_context[bit_start_job] == bit_start_context &&
        load_seen[bit_start_job] && !load_zero[bit_start_job] &&
        soft_state[bit_start_job] == SOFT_HELD && !soft_zero[bit_start_job] &&
        soft_verdicts[bit_start_job] == bit_phases[bit_start_job] &&
        COUNT_WIDTH'(iteration[bit_start_job]) == bit_phases[bit_start_job] + 1'b1)
  else failed("a_bit_phase");
  a_line_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_start && !line_start_from_channel |-> busy[line_start_job] &&
        bound_seen[line_start_job] && bound_context[line_start_job] == line_start_context &&
        (soft_state[line_start_job] == SOFT_HELD || soft_zero[line_start_job]) &&
        COUNT_WIDTH'(iteration[line_start_job]) == bit_phases[line_start_job])
  else failed("a_line_phase");

  // Verdicts reach the job that expects them
  a_load_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_verdict_valid |-> busy[load_verdict_job] && loaded[load_verdict_job] &&
        !load_seen[load_verdict_job] && soft_state[load_verdict_job] == SOFT_LOAD)
  else failed("a_load_verdict");
  a_soft_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_verdict_valid |-> busy[soft_verdict_job] && soft_entered[soft_verdict_job] &&
        verdict_due[soft_verdict_job] &&
        soft_verdicts[soft_verdict_job] < bit_phases[soft_verdict_job])
  else failed("a_soft_verdict");

  // Soft records: each job that entered, once, in entry order, after all of its verdicts
  a_soft_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_done_valid |-> soft_done_rec.bound && soft_done_rec.owner &&
        busy[soft_done_rec.job] && soft_entered[soft_done_rec.job] &&
        !handed[soft_done_rec.job] && job_tag[soft_done_rec.job] == soft_done_rec.tag &&
        next_pass[soft_done_rec.job] == job_passes[soft_done_rec.job] &&
        (!loaded[soft_done_rec.job] || load_seen[soft_done_rec.job]) &&
        soft_verdicts[soft_done_rec.job] == bit_phases[soft_done_rec.job] &&
        soft_state[soft_done_rec.job] == SOFT_DONE)
  else failed("a_soft_record");
  a_soft_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_done_valid && soft_done_rec.status == STATUS_OK |-> !framing_seen[soft_done_rec.job] &&
        ((load_zero[soft_done_rec.job] && soft_done_rec.iterations == '0 &&
          soft_done_rec.corrected == load_corrected[soft_done_rec.job] &&
          soft_done_rec.up == load_up[soft_done_rec.job]) ||
         (soft_zero[soft_done_rec.job] &&
          COUNT_WIDTH'(soft_done_rec.iterations) == bit_phases[soft_done_rec.job] &&
          soft_done_rec.corrected == soft_corrected[soft_done_rec.job] &&
          soft_done_rec.up == soft_up[soft_done_rec.job])))
  else failed("a_soft_ok");
  a_soft_failed :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_done_valid && soft_done_rec.status == STATUS_UNCORRECTABLE |->
        load_seen[soft_done_rec.job] && !load_zero[soft_done_rec.job] &&
        !soft_zero[soft_done_rec.job] &&
        COUNT_WIDTH'(soft_done_rec.iterations) == bit_phases[soft_done_rec.job])
  else failed("a_soft_failed");
  a_hard_path :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && done_rec.bound |-> !soft_entered[done_rec.job])
  else failed("a_hard_path");
  a_soft_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_done_valid && soft_done_ready |-> soft_rank[soft_done_rec.job] > soft_handed_rank)
  else failed("a_soft_order");
  // A waiting record changes only by an offset write of its slot and an abort
  a_soft_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_hold |-> soft_done_valid &&
        (soft_done_rec == soft_previous || (soft_hit && soft_done_rec == aborted_record(
      soft_previous
  ))))
  else failed("a_soft_stable");

  // Algorithm of every phase start. We keep the ALGORITHM bit of each bank as last read over the
  // profile port, and the slot and bank that each tag was admitted with. A bank never changes
  // while it has a live job, so for a job in flight this is the value of its own profile reads,
  // at dispatch, at the stage start and at every restart.
  logic       [ TAG_COUNT-1:0][SLOT_WIDTH-1:0] slot_of_tag;
  logic       [ TAG_COUNT-1:0]                 bank_of_tag;
  logic       [SLOT_WIDTH-1:0]                 read_slot;
  logic                                        read_bank;
  algorithm_e [SLOT_COUNT-1:0][BANK_COUNT-1:0] bank_algorithm;
  algorithm_e                                  line_bound_algorithm;
  algorithm_e                                  bit_bound_algorithm;

  always_ff @(posedge clk) begin
    if (admit_valid) begin
      slot_of_tag[cmd_tag] <= cmd_slot;
      bank_of_tag[cmd_tag] <= admission_bank[cmd_slot];
    end
    if (profile_req_valid) begin
      read_slot <= profile_req_slot;
      read_bank <= profile_req_bank;
    end
    if (profile_rsp_valid) begin
      bank_algorithm[read_slot][read_bank] <=
          algorithm_e'(profile_rsp_words[PROFILE_CFG_WORD][CFG_ALGORITHM_BIT]);
    end
  end

  assign line_bound_algorithm = bank_algorithm[slot_of_tag[job_tag[line_start_job]]]
      [bank_of_tag[job_tag[line_start_job]]];
  assign bit_bound_algorithm = bank_algorithm[slot_of_tag[job_tag[bit_start_job]]]
      [bank_of_tag[job_tag[bit_start_job]]];

  a_phase_algorithm :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!line_start || line_start_algorithm == line_bound_algorithm) &&
        (!bit_start || bit_start_algorithm == bit_bound_algorithm))
  else failed("a_phase_algorithm");

  // Cover points, reported at the end of the run. A test demands points with
  // +CHECKER_COVER=name,name and then fails at its end if one of them was never reached.
  localparam int unsigned CoverCount = 15;

  int unsigned                     cover_hits            [CoverCount];
  logic        [   CoverCount-1:0] cover_event;
  logic                            rst_n_before;
  logic                            iterate_load;
  logic                            bind_blocked;
  logic                            contexts_lowered;
  logic                            contexts_raised;
  logic        [CONTEXT_COUNT-1:0] parked_before;
  logic        [CONTEXT_COUNT-1:0] speculative_before;
  algorithm_e                      line_algorithm_before;
  algorithm_e                      bit_algorithm_before;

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
      0: return "reset_iterate_load";
      1: return "line_pick_plain";
      2: return "line_pick_speculative";
      3: return "bind_freed_context";
      4: return "three_iterating";
      5: return "line_start_draining";
      6: return "bit_start_draining";
      7: return "release_parked";
      8: return "bind_contexts_lowered";
      9: return "bind_contexts_raised";
      10: return "line_start_no_gap";
      11: return "bit_start_no_gap";
      12: return "line_start_table";
      13: return "table_restart";
      default: return "algorithm_switch_no_gap";
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bind_blocked <= 1'b0;
      contexts_lowered <= 1'b0;
      contexts_raised <= 1'b0;
      parked_before <= '0;
    end else begin
      if (ring_state == RING_WAITING && (line_ready & ~context_bound) == '0) bind_blocked <= 1'b1;
      if (line_start && line_start_from_channel) begin
        bind_blocked <= 1'b0;
        contexts_lowered <= 1'b0;
        contexts_raised <= 1'b0;
      end
      if (contexts < contexts_before && context_bound != '0) contexts_lowered <= 1'b1;
      if (contexts > contexts_before && context_bound != '0) contexts_raised <= 1'b1;
      parked_before <= context_bound & ~context_busy;
      speculative_before <= line_speculative;
    end
    if (line_start) line_algorithm_before <= line_start_algorithm;
    if (bit_start) bit_algorithm_before <= bit_start_algorithm;
  end

  always_comb begin
    iterate_load = ring_state == RING_LOADING;
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      if (!context_bound[index] || bit_phases[context_job[index]] == '0) iterate_load = 1'b0;
    end

    cover_event = '0;
    cover_event[0] = !rst_n && rst_n_before && iterate_load;
    cover_event[1] = line_start && !line_start_from_channel &&
        !speculative_before[line_start_context];
    cover_event[2] = line_start && speculative_before[line_start_context];
    cover_event[3] = line_start && line_start_from_channel && bind_blocked;
    cover_event[4] = context_bound == '1;
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      if (context_bound[index] && bit_phases[context_job[index]] == '0) cover_event[4] = 1'b0;
      if (line_start && line_flight[index] && line_start_context != CONTEXT_WIDTH'(index)) begin
        cover_event[5] = 1'b1;
      end
      if (bit_start && bit_flight[index] && bit_start_context != CONTEXT_WIDTH'(index)) begin
        cover_event[6] = 1'b1;
      end
      if (context_release[index] && parked_before[index] &&
          (aborted[context_job[index]] || job_corrupt[context_job[index]])) begin
        cover_event[7] = 1'b1;
      end
    end
    cover_event[8] = line_start && line_start_from_channel && contexts_lowered;
    cover_event[9] = line_start && line_start_from_channel && contexts_raised;
    cover_event[10] = line_start && line_issue_last;
    cover_event[11] = bit_start && bit_issue_last;
    cover_event[12] = line_start && line_start_algorithm == ALGORITHM_TABLE;
    cover_event[13] = line_start && line_start_algorithm == ALGORITHM_TABLE &&
        job_restarts[line_start_job] != '0;
    cover_event[14] = (line_start && line_issue_last &&
                       line_start_algorithm != line_algorithm_before) ||
        (bit_start && bit_issue_last && bit_start_algorithm != bit_algorithm_before);
  end

  always @(posedge clk) begin
    rst_n_before <= rst_n;
    for (int unsigned index = 0; index < CoverCount; index++) begin
      if (cover_event[index] && (rst_n || index == 0)) cover_hits[index] <= cover_hits[index] + 1;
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
        $error("acf_jobq_soft_chk: cover point %s was demanded and never reached", cover_name(index
               ));
      end
    end
  end

endmodule

bind acf_jobq acf_jobq_soft_chk u_soft_chk (.*);

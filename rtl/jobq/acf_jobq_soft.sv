// Soft-path scheduler
//
// Jobs of the soft path pass three in-order stations: the stage start (profile re-read and
// parity check once the last pass has closed), the load request (a context with a free channel
// ring and a ready loader) and the completion register. Between load and completion a job lives
// in one of the two contexts, as the job that iterates or as the next job whose channel ring is
// already loaded, and the slot picker runs its line and bit phases. Verdicts of the loader and
// of the bit phases arrive by job index and finish jobs, in any order between the two contexts.
// A job whose attempt turns corrupt leaves its context like an aborted one, and the restart
// station sends it through the stage start and the load request again, ahead of the soft order.
module acf_jobq_soft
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

    // Job table
    input logic        [FLIGHT_COUNT-1:0] job_closed,
    input job_info_t   [FLIGHT_COUNT-1:0] job_info,
    input job_result_t [FLIGHT_COUNT-1:0] job_result,

    input logic                 abort_valid,
    input logic [TAG_WIDTH-1:0] abort_tag,

    input logic [RESTART_WIDTH-1:0] restart_limit,

    // Stage start profile read
    output logic                                     stage_req_valid,
    output logic [   SLOT_WIDTH-1:0]                 stage_req_slot,
    output logic                                     stage_req_bank,
    input  logic                                     stage_rsp_valid,
    input  logic [PROFILE_WORDS-1:0][WORD_WIDTH-1:0] stage_rsp_words,
    input  logic                                     stage_rsp_parity_ok,

    // Loader
    output logic                                            load_valid,
    input  logic                                            load_ready,
    output logic  [JOB_INDEX_WIDTH-1:0]                     load_job,
    output logic  [  ATTEMPT_WIDTH-1:0]                     load_attempt,
    output logic  [  CONTEXT_WIDTH-1:0]                     load_context,
    output code_e                                           load_code,
    output logic  [      POS_WIDTH-1:0]                     load_shortening,
    output logic                                            load_three_reads,
    output logic  [   MAP1_ENTRIES-1:0][CHAN_LLR_WIDTH-1:0] load_map1,
    output logic  [   MAP3_ENTRIES-1:0][CHAN_LLR_WIDTH-1:0] load_map3,

    // Verdicts of the loader and of the bit phases
    input logic                       load_verdict_valid,
    input logic [JOB_INDEX_WIDTH-1:0] load_verdict_job,
    input logic [  ATTEMPT_WIDTH-1:0] load_verdict_attempt,
    input logic                       load_verdict_zero,
    input logic [BIT_COUNT_WIDTH-1:0] load_verdict_corrected,
    input logic                       soft_verdict_valid,
    input logic [JOB_INDEX_WIDTH-1:0] soft_verdict_job,
    input logic [  ATTEMPT_WIDTH-1:0] soft_verdict_attempt,
    input logic                       soft_verdict_zero,
    input logic [BIT_COUNT_WIDTH-1:0] soft_verdict_corrected,

    // Phase slots
    output logic                        phase_start,
    output logic                        phase_line_active,
    output logic  [  CONTEXT_WIDTH-1:0] phase_line_context,
    output logic  [JOB_INDEX_WIDTH-1:0] phase_line_job,
    output logic  [  ATTEMPT_WIDTH-1:0] phase_line_attempt,
    output logic                        phase_line_first,
    output code_e                       phase_line_code,
    output logic  [    SCALE_WIDTH-1:0] phase_line_tau8,
    output logic                        phase_bit_active,
    output logic  [  CONTEXT_WIDTH-1:0] phase_bit_context,
    output logic  [JOB_INDEX_WIDTH-1:0] phase_bit_job,
    output logic  [  ATTEMPT_WIDTH-1:0] phase_bit_attempt,
    output code_e                       phase_bit_code,
    output logic  [      POS_WIDTH-1:0] phase_bit_shortening,
    output logic  [    SCALE_WIDTH-1:0] phase_bit_tau8,
    output logic  [    SCALE_WIDTH-1:0] phase_bit_lambda8,
    input  logic                        phase_done,

    // State parity flags and counted errors
    input  parity_flag_t                     line_flag,
    input  parity_flag_t                     acc_flag,
    input  parity_flag_t                     bit_flag,
    output logic                             state_error_valid,
    output logic         [    TAG_WIDTH-1:0] state_error_tag,
    output logic         [   SLOT_WIDTH-1:0] state_error_slot,
    output logic         [CONTEXT_WIDTH-1:0] state_error_context,
    output store_e                           state_error_store,
    output logic                             state_error_bit_phase,

    // Output unit
    output logic  done_valid,
    input  logic  done_ready,
    output done_t done_rec,

    // Visible state, for the bound checker
    output soft_state_e [      FLIGHT_COUNT-1:0]                 soft_state,
    output logic        [      FLIGHT_COUNT-1:0]                 verdict_due,
    output logic        [      FLIGHT_COUNT-1:0][ITER_WIDTH-1:0] iteration,
    output logic        [     CONTEXT_COUNT-1:0]                 ring_free,
    output logic        [SOFT_POINTER_WIDTH-1:0]                 soft_count,
    output logic        [      FLIGHT_COUNT-1:0][ATTEMPT_WIDTH-1:0] job_attempt,
    output logic        [      FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] job_restarts,
    output logic        [      FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] job_limit,
    output logic        [      FLIGHT_COUNT-1:0]                    job_corrupt,
    output logic        [      FLIGHT_COUNT-1:0]                    job_held,
    output logic        [      FLIGHT_COUNT-1:0]                    job_counted
);

  // Per job
  soft_cfg_t     [   FLIGHT_COUNT-1:0]                      cfg;
  soft_outcome_t [   FLIGHT_COUNT-1:0]                      outcome;
  logic          [   FLIGHT_COUNT-1:0]                      aborted;
  logic          [   FLIGHT_COUNT-1:0]                      stopped;
  soft_state_e   [   FLIGHT_COUNT-1:0]                      state_next;
  logic          [   FLIGHT_COUNT-1:0]                      verdict_due_next;
  logic          [   FLIGHT_COUNT-1:0][     ITER_WIDTH-1:0] iteration_next;
  soft_outcome_t [   FLIGHT_COUNT-1:0]                      outcome_next;

  // Per context: the job that iterates and the job loaded behind it
  logic          [  CONTEXT_COUNT-1:0]                      current_valid;
  logic          [  CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] current_job;
  logic          [  CONTEXT_COUNT-1:0]                      current_loading;
  logic          [  CONTEXT_COUNT-1:0]                      current_first;
  logic          [  CONTEXT_COUNT-1:0]                      current_line;
  logic          [  CONTEXT_COUNT-1:0]                      current_running;
  logic          [  CONTEXT_COUNT-1:0]                      queued_valid;
  logic          [  CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] queued_job;
  logic          [  CONTEXT_COUNT-1:0]                      queued_loading;
  logic          [  CONTEXT_COUNT-1:0]                      current_valid_next;
  logic          [  CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] current_job_next;
  logic          [  CONTEXT_COUNT-1:0]                      current_loading_next;
  logic          [  CONTEXT_COUNT-1:0]                      current_first_next;
  logic          [  CONTEXT_COUNT-1:0]                      current_line_next;
  logic          [  CONTEXT_COUNT-1:0]                      current_running_next;
  logic          [  CONTEXT_COUNT-1:0]                      queued_valid_next;
  logic          [  CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] queued_job_next;
  logic          [  CONTEXT_COUNT-1:0]                      queued_loading_next;

  // Soft order stations
  logic                                                     start_valid;
  logic          [JOB_INDEX_WIDTH-1:0]                      start_job;
  logic                                                     start_advance;
  logic                                                     load_entry;
  logic          [JOB_INDEX_WIDTH-1:0]                      order_job;
  logic                                                     load_advance;
  logic                                                     head_valid;
  logic          [JOB_INDEX_WIDTH-1:0]                      head_job;
  logic                                                     head_advance;

  // Stage start
  logic                                                     read_pending;
  logic                                                     start_ready;
  logic                                                     start_request;
  logic                                                     start_skip;
  profile_t                                                 rsp_profile;

  // Load request
  logic                                                     load_skip;
  logic                                                     load_drop;
  logic                                                     load_offer;
  logic                                                     restart_offer;
  logic                                                     load_from_restart;
  logic                                                     load_take;
  logic          [  CONTEXT_WIDTH-1:0]                      offer_context;

  // Slots
  logic          [  CONTEXT_COUNT-1:0]                      line_ready;
  logic          [  CONTEXT_COUNT-1:0]                      bit_ready;
  logic          [  CONTEXT_COUNT-1:0]                      bit_wait;
  code_e         [  CONTEXT_COUNT-1:0]                      context_code;
  logic          [  CONTEXT_COUNT-1:0][      POS_WIDTH-1:0] context_shortening;
  logic          [  CONTEXT_COUNT-1:0][    SCALE_WIDTH-1:0] context_tau8;
  logic          [  CONTEXT_COUNT-1:0][    SCALE_WIDTH-1:0] context_lambda8;
  logic                                                     launch;
  logic                                                     launch_line;
  logic          [  CONTEXT_WIDTH-1:0]                      launch_line_context;
  logic                                                     launch_bit;
  logic          [  CONTEXT_WIDTH-1:0]                      launch_bit_context;
  logic                                                     slot_active;
  logic                                                     slot_end;
  logic          [  CONTEXT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] context_attempt;

  // Flags and restarts
  logic          [   FLIGHT_COUNT-1:0]                      line_hit;
  error_info_t   [   FLIGHT_COUNT-1:0]                      line_info;
  logic          [   FLIGHT_COUNT-1:0]                      bit_hit;
  error_info_t   [   FLIGHT_COUNT-1:0]                      bit_info;
  logic          [  CONTEXT_COUNT-1:0]                      tail_hit;
  store_e        [  CONTEXT_COUNT-1:0]                      tail_store;
  logic          [  CONTEXT_COUNT-1:0]                      tail_armed;
  logic          [  CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] tail_job;
  logic          [  CONTEXT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] tail_attempt;
  logic                                                     verdict_take;
  logic                                                     line_end;
  logic                                                     restart_read;
  logic                                                     restart_read_pending;
  logic                                                     restart_load_ready;
  logic          [JOB_INDEX_WIDTH-1:0]                      restart_job;
  logic                                                     restart_drop;
  logic          [   FLIGHT_COUNT-1:0]                      restart_owned;
  logic          [   FLIGHT_COUNT-1:0]                      expire;
  logic          [   FLIGHT_COUNT-1:0]                      job_corrupt_now;
  logic          [   FLIGHT_COUNT-1:0]                      event_pending;

  for (genvar job = 0; job < FLIGHT_COUNT; job++) begin : g_aborted
    assign aborted[job] = job_result[job].aborted;
    assign stopped[job] = aborted[job] || job_corrupt[job] || job_corrupt_now[job];
  end

  acf_jobq_soft_order u_order (
      .clk               (clk),
      .rst_n             (rst_n),
      .verdict_enter     (verdict_enter),
      .verdict_enter_job (verdict_enter_job),
      .dispatch_enter    (dispatch_enter),
      .dispatch_enter_job(job_write_index),
      .start_valid       (start_valid),
      .start_job         (start_job),
      .start_advance     (start_advance),
      .load_valid        (load_entry),
      .load_job          (order_job),
      .load_advance      (load_advance),
      .head_valid        (head_valid),
      .head_job          (head_job),
      .head_advance      (head_advance),
      .soft_count        (soft_count)
  );

  // Stage start: one profile read at a time, answered in the next cycle. A restart reads first.
  assign start_ready = start_valid && job_closed[start_job] && !read_pending &&
      soft_state[start_job] == SOFT_START && !restart_read;
  assign start_skip = start_ready && (aborted[start_job] || job_result[start_job].framing_error);
  assign start_request = start_ready && !start_skip;
  assign stage_req_valid = start_request || restart_read;
  assign stage_req_slot = restart_read ? job_info[restart_job].slot : job_info[start_job].slot;
  assign stage_req_bank = restart_read ? job_info[restart_job].bank : job_info[start_job].bank;
  assign start_advance = start_skip || read_pending;
  assign rsp_profile = profile_unpack(stage_rsp_words);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
    end else begin
      read_pending <= start_request;
    end
  end

  always_ff @(posedge clk) begin
    if ((read_pending || restart_read_pending) && stage_rsp_valid) begin
      logic [JOB_INDEX_WIDTH-1:0] job;
      job = read_pending ? start_job : restart_job;
      cfg[job].kmax <= rsp_profile.cfg.kmax;
      cfg[job].tau8 <= rsp_profile.cfg.tau8;
      cfg[job].lambda8 <= rsp_profile.cfg.lambda8;
      cfg[job].map1 <= rsp_profile.map1;
      cfg[job].map3 <= rsp_profile.map3;
    end
  end

  // Load request: an idle context first, so that a lone job starts at once
  always_comb begin
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      ring_free[index] = !(current_valid[index] && current_first[index]) && !queued_valid[index];
    end
    if (ring_free[0] && !current_valid[0]) begin
      offer_context = '0;
    end else if (ring_free[1] && !current_valid[1]) begin
      offer_context = 1'b1;
    end else begin
      offer_context = !ring_free[0];
    end
  end

  // A restart waiting for its load goes ahead of every job of the soft order
  assign load_skip = load_entry && soft_state[order_job] == SOFT_DONE;
  assign load_drop = load_entry && soft_state[order_job] == SOFT_READY && aborted[order_job] &&
      !load_valid;
  assign restart_offer = restart_load_ready && !aborted[restart_job] && !load_valid &&
      ring_free != '0;
  assign load_offer = restart_offer || (load_entry && soft_state[order_job] == SOFT_READY &&
      !aborted[order_job] && !load_valid && ring_free != '0 && !restart_load_ready);
  assign load_take = load_valid && load_ready;
  assign load_advance = load_skip || load_drop || (load_take && !load_from_restart);
  assign load_job = load_from_restart ? restart_job : order_job;
  assign load_attempt = job_attempt[load_job];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
      load_from_restart <= 1'b0;
    end else if (load_offer) begin
      load_valid <= 1'b1;
      load_from_restart <= restart_offer;
    end else if (load_ready) begin
      load_valid <= 1'b0;
      load_from_restart <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_offer) begin
      load_context <= offer_context;
    end
  end

  assign load_code = job_info[load_job].plan.code;
  assign load_shortening = job_info[load_job].plan.shortening;
  assign load_three_reads = job_info[load_job].plan.soft3;
  assign load_map1 = cfg[load_job].map1;
  assign load_map3 = cfg[load_job].map3;

  // Slot candidates. An aborted job is never started again.
  always_comb begin
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      logic runnable;
      runnable = current_valid[index] && !current_loading[index] && !stopped[current_job[index]];
      line_ready[index] = runnable && current_line[index];
      bit_ready[index] = runnable && !current_line[index] && !verdict_due[current_job[index]];
      bit_wait[index] = runnable && !current_line[index] && verdict_due[current_job[index]];
      context_code[index] = job_info[current_job[index]].plan.code;
      context_shortening[index] = job_info[current_job[index]].plan.shortening;
      context_tau8[index] = cfg[current_job[index]].tau8;
      context_lambda8[index] = cfg[current_job[index]].lambda8;
      context_attempt[index] = job_attempt[current_job[index]];
    end
  end

  acf_jobq_slots u_slots (
      .clk                 (clk),
      .rst_n               (rst_n),
      .line_ready          (line_ready),
      .bit_ready           (bit_ready),
      .bit_wait            (bit_wait),
      .context_first       (current_first),
      .context_job         (current_job),
      .context_attempt     (context_attempt),
      .context_code        (context_code),
      .context_shortening  (context_shortening),
      .context_tau8        (context_tau8),
      .context_lambda8     (context_lambda8),
      .launch              (launch),
      .launch_line         (launch_line),
      .launch_line_context (launch_line_context),
      .launch_bit          (launch_bit),
      .launch_bit_context  (launch_bit_context),
      .slot_active         (slot_active),
      .slot_end            (slot_end),
      .phase_start         (phase_start),
      .phase_line_active   (phase_line_active),
      .phase_line_context  (phase_line_context),
      .phase_line_job      (phase_line_job),
      .phase_line_attempt  (phase_line_attempt),
      .phase_line_first    (phase_line_first),
      .phase_line_code     (phase_line_code),
      .phase_line_tau8     (phase_line_tau8),
      .phase_bit_active    (phase_bit_active),
      .phase_bit_context   (phase_bit_context),
      .phase_bit_job       (phase_bit_job),
      .phase_bit_attempt   (phase_bit_attempt),
      .phase_bit_code      (phase_bit_code),
      .phase_bit_shortening(phase_bit_shortening),
      .phase_bit_tau8      (phase_bit_tau8),
      .phase_bit_lambda8   (phase_bit_lambda8),
      .phase_done          (phase_done)
  );

  // Flag collection and restarts
  assign verdict_take = soft_verdict_valid && verdict_due[soft_verdict_job] &&
      soft_verdict_attempt == job_attempt[soft_verdict_job];
  assign line_end = slot_end && phase_line_active && current_valid[phase_line_context] &&
      current_running[phase_line_context] && current_job[phase_line_context] == phase_line_job;

  acf_jobq_flags u_flags (
      .clk         (clk),
      .rst_n       (rst_n),
      .line_flag   (line_flag),
      .acc_flag    (acc_flag),
      .bit_flag    (bit_flag),
      .job_attempt (job_attempt),
      .tail_armed  (tail_armed),
      .tail_job    (tail_job),
      .tail_attempt(tail_attempt),
      .line_hit    (line_hit),
      .line_info   (line_info),
      .bit_hit     (bit_hit),
      .bit_info    (bit_info),
      .tail_hit    (tail_hit),
      .tail_store  (tail_store)
  );

  acf_jobq_restart u_restart (
      .clk                  (clk),
      .rst_n                (rst_n),
      .job_write            (job_write),
      .job_write_index      (job_write_index),
      .restart_limit        (restart_limit),
      .soft_state           (soft_state),
      .verdict_due          (verdict_due),
      .aborted              (aborted),
      .job_info             (job_info),
      .line_hit             (line_hit),
      .line_info            (line_info),
      .bit_hit              (bit_hit),
      .bit_info             (bit_info),
      .tail_hit             (tail_hit),
      .tail_store           (tail_store),
      .tail_armed           (tail_armed),
      .tail_job             (tail_job),
      .tail_attempt         (tail_attempt),
      .verdict_take         (verdict_take),
      .verdict_job          (soft_verdict_job),
      .verdict_zero         (soft_verdict_zero),
      .line_launch          (launch && launch_line),
      .line_launch_job      (current_job[launch_line_context]),
      .line_launch_context  (launch_line_context),
      .line_end             (line_end),
      .line_end_job         (phase_line_job),
      .line_slot_active     (slot_active && phase_line_active),
      .line_slot_context    (phase_line_context),
      .line_slot_end        (slot_end && phase_line_active),
      .stage_rsp_parity_ok  (stage_rsp_parity_ok),
      .load_busy            (load_valid),
      .restart_load_take    (load_take && load_from_restart),
      .restart_read         (restart_read),
      .restart_read_pending (restart_read_pending),
      .restart_load_ready   (restart_load_ready),
      .restart_job          (restart_job),
      .restart_drop         (restart_drop),
      .restart_owned        (restart_owned),
      .expire               (expire),
      .job_attempt          (job_attempt),
      .job_restarts         (job_restarts),
      .job_limit            (job_limit),
      .job_corrupt          (job_corrupt),
      .job_corrupt_now      (job_corrupt_now),
      .job_held             (job_held),
      .job_counted          (job_counted),
      .event_pending        (event_pending),
      .state_error_valid    (state_error_valid),
      .state_error_tag      (state_error_tag),
      .state_error_slot     (state_error_slot),
      .state_error_context  (state_error_context),
      .state_error_store    (state_error_store),
      .state_error_bit_phase(state_error_bit_phase)
  );

  // Job and context updates. The steps below run in this order within a cycle: dispatch and
  // entry, stage start, slot pick, slot end, verdicts, release, restarts, load request, promotion.
  always_comb begin
    logic [JOB_INDEX_WIDTH-1:0] job;
    logic [  CONTEXT_WIDTH-1:0] target;

    job = '0;
    target = '0;
    state_next = soft_state;
    verdict_due_next = verdict_due;
    iteration_next = iteration;
    outcome_next = outcome;
    current_valid_next = current_valid;
    current_job_next = current_job;
    current_loading_next = current_loading;
    current_first_next = current_first;
    current_line_next = current_line;
    current_running_next = current_running;
    queued_valid_next = queued_valid;
    queued_job_next = queued_job;
    queued_loading_next = queued_loading;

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
      outcome_next[restart_job] = '0;
      if (stage_rsp_parity_ok) begin
        state_next[restart_job] = SOFT_READY;
      end else begin
        state_next[restart_job] = SOFT_DONE;
        outcome_next[restart_job].profile_error = 1'b1;
      end
    end

    // Slot pick. A bit phase counts its iteration and expects its verdict from the start,
    // because a short bit phase beside a long line phase has its verdict before the slot ends.
    if (launch && launch_line) current_running_next[launch_line_context] = 1'b1;
    if (launch && launch_bit) begin
      current_running_next[launch_bit_context] = 1'b1;
      job = current_job[launch_bit_context];
      iteration_next[job] = iteration[job] + 1'b1;
      verdict_due_next[job] = 1'b1;
    end

    // Slot end: the line phase leaves the message ring for the bit phase, and the bit phase
    // closes an iteration. A job at Kmax leaves its context to wait for its verdict. A job that
    // its verdict already finished has left its context.
    if (slot_end) begin
      if (phase_line_active) begin
        target = phase_line_context;
        if (current_valid[target] && current_running[target]) begin
          current_first_next[target] = 1'b0;
          current_line_next[target]  = 1'b0;
        end
      end
      if (phase_bit_active) begin
        target = phase_bit_context;
        job = phase_bit_job;
        if (current_valid[target] && current_job[target] == job) begin
          if (iteration[job] >= cfg[job].kmax) begin
            state_next[job] = verdict_due_next[job] ? SOFT_FINAL : SOFT_DONE;
            current_valid_next[target] = 1'b0;
          end else begin
            current_line_next[target] = 1'b1;
          end
        end
      end
      current_running_next = '0;
    end

    // Load verdict
    if (load_verdict_valid && soft_state[load_verdict_job] == SOFT_LOAD &&
        load_verdict_attempt == job_attempt[load_verdict_job]) begin
      job = load_verdict_job;
      if (load_verdict_zero) begin
        state_next[job] = SOFT_DONE;
        outcome_next[job].ok = 1'b1;
        outcome_next[job].corrected = load_verdict_corrected;
      end else if (aborted[job]) begin
        state_next[job] = SOFT_DONE;
      end else begin
        state_next[job] = SOFT_HELD;
      end
      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        if (current_valid[index] && current_loading[index] && current_job[index] == job) begin
          current_loading_next[index] = 1'b0;
          if (state_next[job] == SOFT_DONE) current_valid_next[index] = 1'b0;
        end
        if (queued_valid[index] && queued_loading[index] && queued_job[index] == job) begin
          queued_loading_next[index] = 1'b0;
          if (state_next[job] == SOFT_DONE) queued_valid_next[index] = 1'b0;
        end
      end
    end

    // Bit phase verdict. A zero ends the job even while its speculative line phase runs. The
    // verdict of a corrupt attempt only clears the wait for it. A corrupt job that waits in
    // SOFT_FINAL must still leave it here, because the restart step below skips aborted jobs.
    if (verdict_take) begin
      job = soft_verdict_job;
      verdict_due_next[job] = 1'b0;
      if (job_corrupt[job] && state_next[job] == SOFT_FINAL) state_next[job] = SOFT_DONE;
    end
    if (verdict_take && !job_corrupt[soft_verdict_job]) begin
      job = soft_verdict_job;
      if (soft_verdict_zero) begin
        state_next[job] = SOFT_DONE;
        outcome_next[job].ok = 1'b1;
        outcome_next[job].iterations = iteration_next[job];
        outcome_next[job].corrected = soft_verdict_corrected;
        for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
          if (current_valid[index] && !current_loading[index] && current_job[index] == job) begin
            current_valid_next[index] = 1'b0;
          end
        end
      end else if (state_next[job] == SOFT_FINAL) begin
        state_next[job] = SOFT_DONE;
        outcome_next[job].iterations = iteration_next[job];
      end else if (iteration[job] >= cfg[job].kmax) begin
        // Verdict of the last bit phase before its slot has ended: the context frees at slot end
        outcome_next[job].iterations = iteration_next[job];
      end
    end

    // Release of an aborted or corrupt job at a phase boundary
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      job = current_job[index];
      if (current_valid_next[index] && !current_loading_next[index] && stopped[job] &&
          !(slot_active && current_running[index])) begin
        current_valid_next[index] = 1'b0;
        if (aborted[job]) begin
          state_next[job] = verdict_due_next[job] ? SOFT_FINAL : SOFT_DONE;
        end else begin
          state_next[job] = SOFT_RESTART;
        end
      end
      job = queued_job[index];
      if (queued_valid_next[index] && !queued_loading_next[index] && aborted[job]) begin
        queued_valid_next[index] = 1'b0;
        state_next[job] = SOFT_DONE;
      end
    end

    // A corrupt job that already left its context waits to restart, whatever its verdict said
    for (int unsigned index = 0; index < FLIGHT_COUNT; index++) begin
      if (job_corrupt[index] && !aborted[index] && (state_next[index] == SOFT_FINAL ||
          (state_next[index] == SOFT_DONE && !outcome_next[index].profile_error &&
           !outcome_next[index].state_error))) begin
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
      target = load_context;
      if (!current_valid_next[target]) begin
        current_valid_next[target] = 1'b1;
        current_job_next[target] = load_job;
        current_loading_next[target] = 1'b1;
        current_first_next[target] = 1'b1;
        current_line_next[target] = 1'b1;
        current_running_next[target] = 1'b0;
      end else begin
        queued_valid_next[target] = 1'b1;
        queued_job_next[target] = load_job;
        queued_loading_next[target] = 1'b1;
      end
    end

    // Promotion of the loaded job once its context is free
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      if (!current_valid_next[index]) begin
        current_running_next[index] = 1'b0;
        if (queued_valid_next[index]) begin
          current_valid_next[index] = 1'b1;
          current_job_next[index] = queued_job_next[index];
          current_loading_next[index] = queued_loading_next[index];
          current_first_next[index] = 1'b1;
          current_line_next[index] = 1'b1;
          queued_valid_next[index] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_state <= '{default: SOFT_IDLE};
      verdict_due <= '0;
      current_valid <= '0;
      current_running <= '0;
      queued_valid <= '0;
    end else begin
      soft_state <= state_next;
      verdict_due <= verdict_due_next;
      current_valid <= current_valid_next;
      current_running <= current_running_next;
      queued_valid <= queued_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    iteration <= iteration_next;
    outcome <= outcome_next;
    current_job <= current_job_next;
    current_loading <= current_loading_next;
    current_first <= current_first_next;
    current_line <= current_line_next;
    queued_job <= queued_job_next;
    queued_loading <= queued_loading_next;
  end

  // Completion register, as in the hard path
  logic  head_abort;
  logic  head_ready;
  done_t head_rec;
  logic  done_abort;

  assign head_abort = abort_valid && job_info[head_job].tag == abort_tag;
  logic  head_block;

  // A record waits for its job's error count, and for a flag that came with or after the verdict
  // to take effect. We do not wait out the line flags of the job's last line phase, because
  // that would move completions of short codes, so those flags must arrive before the verdict.
  assign head_block = event_pending[head_job] || job_corrupt_now[head_job] ||
      (job_corrupt[head_job] && !aborted[head_job] && !outcome[head_job].state_error &&
       !outcome[head_job].profile_error);
  assign head_ready = head_valid && soft_state[head_job] == SOFT_DONE && !head_block;
  assign head_rec = soft_record(
      job_info[head_job],
      job_result[head_job],
      outcome[head_job],
      head_job,
      head_abort,
      job_restarts[head_job]
  );
  assign head_advance = head_ready && (!done_valid || done_ready);
  assign done_abort = abort_valid && done_rec.tag == abort_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else if (head_advance) begin
      done_valid <= 1'b1;
    end else if (done_ready) begin
      done_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (head_advance) begin
      done_rec <= head_rec;
    end else if (done_valid && !done_ready && done_abort) begin
      done_rec <= aborted_record(done_rec);
    end
  end

endmodule

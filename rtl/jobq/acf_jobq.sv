// Job tracking
//
// Commands are checked and queued at admission, leave the pending queue in order into one of
// four job indices, and are tracked against their pass close events and verdicts. Jobs of the
// hard path hand their completion records to the output unit in admission order, and jobs of
// the soft path go through the soft scheduler and complete in the order they entered it. Each
// completion handshake frees the job index, the tag and the bank count. The soft scheduler
// launches the line and bit phases of three contexts, and also takes the state parity flags and
// restarts a job whose attempt they make corrupt.
module acf_jobq
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   cmd_valid,
    output logic                   cmd_ready,
    input  logic [  TAG_WIDTH-1:0] cmd_tag,
    input  logic [ SLOT_WIDTH-1:0] cmd_slot,
    input  logic [READS_WIDTH-1:0] cmd_reads,
    input  logic [   OP_WIDTH-1:0] cmd_op,

    acf_admit_if.jobq       admit,
    acf_profile_if.jobq     profile,
    acf_abort_if.sink       abort,
    acf_dispatch_if.jobq    dispatch,
    acf_pass_if.jobq        pass,
    acf_verdict_if.sink     hard_verdict,
    acf_verdict_if.sink     enc_verdict,
    acf_verdict_if.sink     load_verdict,
    acf_verdict_if.sink     soft_verdict,
    acf_load_if.scheduler   load,
    acf_phase_if.scheduler  line_phase,
    acf_phase_if.scheduler  bit_phase,
    acf_done_if.jobq        hard_done,
    acf_done_if.jobq        soft_done,
    acf_parity_if.sink      line_parity,
    acf_parity_if.sink      acc_parity,
    acf_parity_if.sink      bit_parity,
    acf_state_error_if.jobq state_error,
    acf_stale_if.jobq       stale
);

  // Register file
  logic [SLOT_COUNT-1:0] admission_bank;
  logic [SLOT_COUNT-1:0] slot_hold;
  logic admit_valid;
  logic [SLOT_WIDTH-1:0] admit_slot;
  logic release_valid;
  logic [SLOT_WIDTH-1:0] release_slot;
  logic release_bank;
  logic [PENDING_INDEX_WIDTH:0] pending_count;
  logic [JOB_INDEX_WIDTH:0] flight_count;
  logic [RESTART_WIDTH-1:0] restart_limit;
  logic [CONTEXTS_WIDTH-1:0] contexts;

  // Accepted offset writes, from the output unit
  logic [SLOT_COUNT-1:0] slot_mark;

  // Abort
  logic abort_valid;
  logic [TAG_WIDTH-1:0] abort_tag;

  // Profile read
  logic profile_req_valid;
  logic [SLOT_WIDTH-1:0] profile_req_slot;
  logic profile_req_bank;
  logic profile_rsp_valid;
  logic [PROFILE_WORDS-1:0][WORD_WIDTH-1:0] profile_rsp_words;
  logic profile_rsp_parity_ok;
  logic dispatch_req_valid;
  logic [SLOT_WIDTH-1:0] dispatch_req_slot;
  logic dispatch_req_bank;
  logic dispatch_req_grant;
  logic dispatch_rsp_expected;
  logic dispatch_rsp_valid;
  logic stage_req_valid;
  logic [SLOT_WIDTH-1:0] stage_req_slot;
  logic stage_req_bank;

  // Ingress
  logic dispatch_valid;
  logic dispatch_ready;
  logic [JOB_INDEX_WIDTH-1:0] dispatch_job;
  logic [TAG_WIDTH-1:0] dispatch_tag;
  logic [PASS_WIDTH-1:0] dispatch_pass_count;
  op_e dispatch_op;
  route_e dispatch_route;
  code_e dispatch_code;
  logic [POS_WIDTH-1:0] dispatch_shortening;
  logic [PENDING_DEPTH-1:0] waiting_valid;
  logic [PENDING_DEPTH-1:0][TAG_WIDTH-1:0] waiting_tag;
  logic [PENDING_DEPTH-1:0][PASS_WIDTH-1:0] waiting_last_pass;
  logic close_valid;
  logic [JOB_INDEX_WIDTH-1:0] close_job;
  logic close_last;
  logic close_framing_error;

  // Verdicts
  logic hard_verdict_valid;
  logic [JOB_INDEX_WIDTH-1:0] hard_verdict_job;
  logic hard_verdict_zero;
  logic [BIT_COUNT_WIDTH-1:0] hard_verdict_corrected;
  logic [BIT_COUNT_WIDTH-1:0] hard_verdict_up;
  logic enc_verdict_valid;
  logic [JOB_INDEX_WIDTH-1:0] enc_verdict_job;
  logic load_verdict_valid;
  logic [JOB_INDEX_WIDTH-1:0] load_verdict_job;
  logic [ATTEMPT_WIDTH-1:0] load_verdict_attempt;
  logic load_verdict_zero;
  logic [BIT_COUNT_WIDTH-1:0] load_verdict_corrected;
  logic [BIT_COUNT_WIDTH-1:0] load_verdict_up;
  logic soft_verdict_valid;
  logic [JOB_INDEX_WIDTH-1:0] soft_verdict_job;
  logic [ATTEMPT_WIDTH-1:0] soft_verdict_attempt;
  logic soft_verdict_zero;
  logic [BIT_COUNT_WIDTH-1:0] soft_verdict_corrected;
  logic [BIT_COUNT_WIDTH-1:0] soft_verdict_up;

  // Loader and launchers
  logic load_valid;
  logic load_ready;
  logic [JOB_INDEX_WIDTH-1:0] load_job;
  logic [ATTEMPT_WIDTH-1:0] load_attempt;
  code_e load_code;
  logic [POS_WIDTH-1:0] load_shortening;
  logic load_three_reads;
  logic [MAP1_ENTRIES-1:0][CHAN_LLR_WIDTH-1:0] load_map1;
  logic [MAP3_ENTRIES-1:0][CHAN_LLR_WIDTH-1:0] load_map3;
  logic line_start;
  logic [CONTEXT_WIDTH-1:0] line_start_context;
  logic [JOB_INDEX_WIDTH-1:0] line_start_job;
  logic [ATTEMPT_WIDTH-1:0] line_start_attempt;
  logic line_start_from_channel;
  code_e line_start_code;
  logic [POS_WIDTH-1:0] line_start_shortening;
  algorithm_e line_start_algorithm;
  logic [SCALE_WIDTH-1:0] line_start_tau8;
  logic [SCALE_WIDTH-1:0] line_start_lambda8;
  logic line_issuing;
  logic line_issue_next_last;
  logic line_issue_last;
  logic line_done;
  logic [CONTEXT_WIDTH-1:0] line_done_context;
  logic bit_start;
  logic [CONTEXT_WIDTH-1:0] bit_start_context;
  logic [JOB_INDEX_WIDTH-1:0] bit_start_job;
  logic [ATTEMPT_WIDTH-1:0] bit_start_attempt;
  logic bit_start_from_channel;
  code_e bit_start_code;
  logic [POS_WIDTH-1:0] bit_start_shortening;
  algorithm_e bit_start_algorithm;
  logic [SCALE_WIDTH-1:0] bit_start_tau8;
  logic [SCALE_WIDTH-1:0] bit_start_lambda8;
  logic bit_issuing;
  logic bit_issue_next_last;
  logic bit_issue_last;
  logic bit_done;
  logic [CONTEXT_WIDTH-1:0] bit_done_context;

  // State parity
  parity_flag_t line_flag;
  parity_flag_t acc_flag;
  parity_flag_t bit_flag;
  logic state_error_valid;
  logic [TAG_WIDTH-1:0] state_error_tag;
  logic [SLOT_WIDTH-1:0] state_error_slot;
  logic [CONTEXT_WIDTH-1:0] state_error_context;
  store_e state_error_store;
  logic state_error_bit_phase;

  // Output unit
  logic done_valid;
  logic done_ready;
  done_t done_rec;
  logic soft_done_valid;
  logic soft_done_ready;
  done_t soft_done_rec;
  logic hard_complete_valid;
  logic soft_complete_valid;

  // Internal
  logic push_valid;
  pending_t push_entry;
  logic pending_full;
  logic head_valid;
  pending_t head_entry;
  logic head_aborted;
  logic pop;
  logic job_write;
  job_info_t job_write_info;
  logic job_write_aborted;
  logic order_push;
  order_t order_entry;
  logic order_full;
  logic [PATH_COUNT-1:0] tag_free_valid;
  logic [PATH_COUNT-1:0][TAG_WIDTH-1:0] tag_free;
  logic [PATH_COUNT-1:0] job_free_valid;
  logic [PATH_COUNT-1:0][JOB_INDEX_WIDTH-1:0] job_free;
  logic [FLIGHT_COUNT-1:0] job_busy;
  logic [FLIGHT_COUNT-1:0] job_closed;
  logic [FLIGHT_COUNT-1:0] job_finished;
  logic verdict_enter;
  logic [JOB_INDEX_WIDTH-1:0] verdict_enter_job;
  logic dispatch_enter;
  job_info_t [FLIGHT_COUNT-1:0] job_info;
  job_result_t [FLIGHT_COUNT-1:0] job_result;
  logic [FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] job_corrected;
  logic [FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] job_up;

  // Read in full only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [PASS_WIDTH-1:0] close_pass;
  done_t hard_complete_rec;
  done_t soft_complete_rec;
  logic [TAG_COUNT-1:0] tag_live;
  soft_state_e [FLIGHT_COUNT-1:0] soft_state;
  logic [FLIGHT_COUNT-1:0] verdict_due;
  logic [FLIGHT_COUNT-1:0][ITER_WIDTH-1:0] iteration;
  logic [SOFT_POINTER_WIDTH-1:0] soft_count;
  logic [FLIGHT_COUNT-1:0][ATTEMPT_WIDTH-1:0] job_attempt;
  logic [FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] job_restarts;
  logic [FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] job_limit;
  logic [FLIGHT_COUNT-1:0] job_corrupt;
  logic [FLIGHT_COUNT-1:0] job_held;
  logic [FLIGHT_COUNT-1:0] job_counted;
  logic [FLIGHT_COUNT-1:0] job_go;
  logic [FLIGHT_COUNT-1:0] job_more;
  logic [FLIGHT_COUNT-1:0][FLIGHT_COUNT-1:0] older;
  logic [CONTEXT_COUNT-1:0] context_bound;
  logic [CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] context_job;
  logic [CONTEXT_COUNT-1:0] context_busy;
  logic [CONTEXT_COUNT-1:0] context_want_line;
  logic [CONTEXT_COUNT-1:0] context_release;
  logic [CONTEXT_COUNT-1:0] line_ready;
  logic [CONTEXT_COUNT-1:0] line_speculative;
  logic [CONTEXT_COUNT-1:0] bit_ready;
  logic line_launch;
  logic bit_launch;
  ring_state_e ring_state;
  logic [JOB_INDEX_WIDTH-1:0] ring_job;
  logic [CONTEXT_WIDTH-1:0] ring_context;
  // verilator lint_on UNUSEDSIGNAL

  // Interface unpacking
  assign admission_bank = admit.admission_bank;
  assign slot_hold = admit.slot_hold;
  assign admit.admit_valid = admit_valid;
  assign admit.admit_slot = admit_slot;
  assign admit.release_valid = release_valid;
  assign admit.release_slot = release_slot;
  assign admit.release_bank = release_bank;
  assign admit.pending_count = pending_count;
  assign admit.flight_count = flight_count;
  assign restart_limit = admit.restart_limit;
  assign contexts = admit.contexts;

  assign slot_mark = stale.mark;

  assign abort_valid = abort.valid;
  assign abort_tag = abort.tag;

  assign profile.req_valid = profile_req_valid;
  assign profile.req_slot = profile_req_slot;
  assign profile.req_bank = profile_req_bank;
  assign profile_rsp_valid = profile.rsp_valid;
  assign profile_rsp_words = profile.rsp_words;
  assign profile_rsp_parity_ok = profile.rsp_parity_ok;

  assign dispatch.valid = dispatch_valid;
  assign dispatch_ready = dispatch.ready;
  assign dispatch.job = dispatch_job;
  assign dispatch.tag = dispatch_tag;
  assign dispatch.pass_count = dispatch_pass_count;
  assign dispatch.op = dispatch_op;
  assign dispatch.route = dispatch_route;
  assign dispatch.code = dispatch_code;
  assign dispatch.shortening = dispatch_shortening;
  assign dispatch.waiting_valid = waiting_valid;
  assign dispatch.waiting_tag = waiting_tag;
  assign dispatch.waiting_last_pass = waiting_last_pass;

  assign close_valid = pass.close_valid;
  assign close_job = pass.close_job;
  assign close_pass = pass.close_pass;
  assign close_last = pass.close_last;
  assign close_framing_error = pass.close_framing_error;

  assign hard_verdict_valid = hard_verdict.valid;
  assign hard_verdict_job = hard_verdict.job;
  assign hard_verdict_zero = hard_verdict.zero;
  assign hard_verdict_corrected = hard_verdict.corrected;
  assign hard_verdict_up = hard_verdict.up;
  assign enc_verdict_valid = enc_verdict.valid;
  assign enc_verdict_job = enc_verdict.job;

  assign load_verdict_valid = load_verdict.valid;
  assign load_verdict_job = load_verdict.job;
  assign load_verdict_attempt = load_verdict.attempt;
  assign load_verdict_zero = load_verdict.zero;
  assign load_verdict_corrected = load_verdict.corrected;
  assign load_verdict_up = load_verdict.up;
  assign soft_verdict_valid = soft_verdict.valid;
  assign soft_verdict_job = soft_verdict.job;
  assign soft_verdict_attempt = soft_verdict.attempt;
  assign soft_verdict_zero = soft_verdict.zero;
  assign soft_verdict_corrected = soft_verdict.corrected;
  assign soft_verdict_up = soft_verdict.up;

  assign load.valid = load_valid;
  assign load_ready = load.ready;
  assign load.job = load_job;
  assign load.attempt = load_attempt;
  assign load.code = load_code;
  assign load.shortening = load_shortening;
  assign load.three_reads = load_three_reads;
  assign load.map1 = load_map1;
  assign load.map3 = load_map3;

  assign line_phase.start = line_start;
  assign line_phase.context_id = line_start_context;
  assign line_phase.job = line_start_job;
  assign line_phase.attempt = line_start_attempt;
  assign line_phase.from_channel = line_start_from_channel;
  assign line_phase.code = line_start_code;
  assign line_phase.shortening = line_start_shortening;
  assign line_phase.algorithm = line_start_algorithm;
  assign line_phase.tau8 = line_start_tau8;
  assign line_phase.lambda8 = line_start_lambda8;
  assign line_issuing = line_phase.issuing;
  assign line_issue_next_last = line_phase.issue_next_last;
  assign line_issue_last = line_phase.issue_last;
  assign line_done = line_phase.done;
  assign line_done_context = line_phase.done_context;

  assign bit_phase.start = bit_start;
  assign bit_phase.context_id = bit_start_context;
  assign bit_phase.job = bit_start_job;
  assign bit_phase.attempt = bit_start_attempt;
  assign bit_phase.from_channel = bit_start_from_channel;
  assign bit_phase.code = bit_start_code;
  assign bit_phase.shortening = bit_start_shortening;
  assign bit_phase.algorithm = bit_start_algorithm;
  assign bit_phase.tau8 = bit_start_tau8;
  assign bit_phase.lambda8 = bit_start_lambda8;
  assign bit_issuing = bit_phase.issuing;
  assign bit_issue_next_last = bit_phase.issue_next_last;
  assign bit_issue_last = bit_phase.issue_last;
  assign bit_done = bit_phase.done;
  assign bit_done_context = bit_phase.done_context;

  assign line_flag = '{
          valid: line_parity.valid,
          context_id: line_parity.context_id,
          job: line_parity.job,
          attempt: line_parity.attempt,
          store: line_parity.store,
          bit_phase: line_parity.bit_phase
      };
  assign acc_flag = '{
          valid: acc_parity.valid,
          context_id: acc_parity.context_id,
          job: acc_parity.job,
          attempt: acc_parity.attempt,
          store: acc_parity.store,
          bit_phase: acc_parity.bit_phase
      };
  assign bit_flag = '{
          valid: bit_parity.valid,
          context_id: bit_parity.context_id,
          job: bit_parity.job,
          attempt: bit_parity.attempt,
          store: bit_parity.store,
          bit_phase: bit_parity.bit_phase
      };

  assign state_error.valid = state_error_valid;
  assign state_error.tag = state_error_tag;
  assign state_error.slot = state_error_slot;
  assign state_error.context_id = state_error_context;
  assign state_error.store = state_error_store;
  assign state_error.bit_phase = state_error_bit_phase;

  assign hard_done.valid = done_valid;
  assign done_ready = hard_done.ready;
  assign hard_done.rec = done_rec;
  assign hard_complete_valid = hard_done.complete_valid;
  assign hard_complete_rec = hard_done.complete_rec;

  assign soft_done.valid = soft_done_valid;
  assign soft_done_ready = soft_done.ready;
  assign soft_done.rec = soft_done_rec;
  assign soft_complete_valid = soft_done.complete_valid;
  assign soft_complete_rec = soft_done.complete_rec;

  // Completion handshakes
  assign tag_free_valid[PATH_HARD] = hard_complete_valid && hard_complete_rec.owner;
  assign tag_free[PATH_HARD] = hard_complete_rec.tag;
  assign tag_free_valid[PATH_SOFT] = soft_complete_valid && soft_complete_rec.owner;
  assign tag_free[PATH_SOFT] = soft_complete_rec.tag;
  assign job_free_valid[PATH_HARD] = hard_complete_valid && hard_complete_rec.bound;
  assign job_free[PATH_HARD] = hard_complete_rec.job;
  assign job_free_valid[PATH_SOFT] = soft_complete_valid && soft_complete_rec.bound;
  assign job_free[PATH_SOFT] = soft_complete_rec.job;

  // The two paths never complete together because the output unit has one completion port
  assign release_valid = job_free_valid[PATH_HARD] || job_free_valid[PATH_SOFT];
  assign release_slot = job_free_valid[PATH_HARD] ? hard_complete_rec.slot : soft_complete_rec.slot;
  assign release_bank = job_free_valid[PATH_HARD] ? hard_complete_rec.bank : soft_complete_rec.bank;

  // Profile port: a soft stage start wins over the read-ahead of dispatch
  assign profile_req_valid = stage_req_valid || dispatch_req_valid;
  assign profile_req_slot = stage_req_valid ? stage_req_slot : dispatch_req_slot;
  assign profile_req_bank = stage_req_valid ? stage_req_bank : dispatch_req_bank;
  assign dispatch_req_grant = !stage_req_valid;
  assign dispatch_rsp_valid = profile_rsp_valid && dispatch_rsp_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispatch_rsp_expected <= 1'b0;
    end else begin
      dispatch_rsp_expected <= dispatch_req_valid && dispatch_req_grant;
    end
  end

  assign dispatch_enter = job_write && job_write_info.plan.route == ROUTE_SOFT;

  // Occupancy
  always_comb begin
    flight_count = '0;
    for (int unsigned index = 0; index < FLIGHT_COUNT; index++) begin
      flight_count = flight_count + (JOB_INDEX_WIDTH + 1)'(job_busy[index]);
    end
  end

  acf_jobq_admit u_admit (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_valid     (cmd_valid),
      .cmd_ready     (cmd_ready),
      .cmd_tag       (cmd_tag),
      .cmd_slot      (cmd_slot),
      .cmd_reads     (cmd_reads),
      .cmd_op        (cmd_op),
      .admission_bank(admission_bank),
      .slot_hold     (slot_hold),
      .admit_valid   (admit_valid),
      .admit_slot    (admit_slot),
      .slot_mark     (slot_mark),
      .tag_free_valid(tag_free_valid),
      .tag_free      (tag_free),
      .pending_full  (pending_full),
      .push_valid    (push_valid),
      .push_entry    (push_entry),
      .tag_live      (tag_live)
  );

  acf_jobq_pending u_pending (
      .clk              (clk),
      .rst_n            (rst_n),
      .push_valid       (push_valid),
      .push_entry       (push_entry),
      .pop              (pop),
      .abort_valid      (abort_valid),
      .abort_tag        (abort_tag),
      .slot_mark        (slot_mark),
      .head_valid       (head_valid),
      .head_entry       (head_entry),
      .head_aborted     (head_aborted),
      .pending_full     (pending_full),
      .pending_count    (pending_count),
      .waiting_valid    (waiting_valid),
      .waiting_tag      (waiting_tag),
      .waiting_last_pass(waiting_last_pass)
  );

  acf_jobq_dispatch u_dispatch (
      .clk                  (clk),
      .rst_n                (rst_n),
      .head_valid           (head_valid),
      .head_entry           (head_entry),
      .head_aborted         (head_aborted),
      .pop                  (pop),
      .abort_valid          (abort_valid),
      .abort_tag            (abort_tag),
      .slot_mark            (slot_mark),
      .profile_req_valid    (dispatch_req_valid),
      .profile_req_slot     (dispatch_req_slot),
      .profile_req_bank     (dispatch_req_bank),
      .profile_req_grant    (dispatch_req_grant),
      .profile_rsp_valid    (dispatch_rsp_valid),
      .profile_rsp_words    (profile_rsp_words),
      .profile_rsp_parity_ok(profile_rsp_parity_ok),
      .dispatch_valid       (dispatch_valid),
      .dispatch_ready       (dispatch_ready),
      .dispatch_job         (dispatch_job),
      .dispatch_tag         (dispatch_tag),
      .dispatch_pass_count  (dispatch_pass_count),
      .dispatch_op          (dispatch_op),
      .dispatch_route       (dispatch_route),
      .dispatch_code        (dispatch_code),
      .dispatch_shortening  (dispatch_shortening),
      .job_busy             (job_busy),
      .job_free_valid       (job_free_valid),
      .job_free             (job_free),
      .job_write            (job_write),
      .job_write_info       (job_write_info),
      .job_write_aborted    (job_write_aborted),
      .order_full           (order_full),
      .order_push           (order_push),
      .order_entry          (order_entry)
  );

  acf_jobq_table u_table (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .job_write             (job_write),
      .job_write_index       (dispatch_job),
      .job_write_info        (job_write_info),
      .job_write_aborted     (job_write_aborted),
      .close_valid           (close_valid),
      .close_job             (close_job),
      .close_last            (close_last),
      .close_framing_error   (close_framing_error),
      .hard_verdict_valid    (hard_verdict_valid),
      .hard_verdict_job      (hard_verdict_job),
      .hard_verdict_zero     (hard_verdict_zero),
      .hard_verdict_corrected(hard_verdict_corrected),
      .hard_verdict_up       (hard_verdict_up),
      .enc_verdict_valid     (enc_verdict_valid),
      .enc_verdict_job       (enc_verdict_job),
      .abort_valid           (abort_valid),
      .abort_tag             (abort_tag),
      .slot_mark             (slot_mark),
      .job_free_valid        (job_free_valid),
      .job_free              (job_free),
      .verdict_enter         (verdict_enter),
      .verdict_enter_job     (verdict_enter_job),
      .job_busy              (job_busy),
      .job_closed            (job_closed),
      .job_finished          (job_finished),
      .job_info              (job_info),
      .job_result            (job_result),
      .job_corrected         (job_corrected),
      .job_up                (job_up)
  );

  acf_jobq_order u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .order_push   (order_push),
      .order_entry  (order_entry),
      .order_full   (order_full),
      .drop_valid   (verdict_enter),
      .drop_job     (verdict_enter_job),
      .job_finished (job_finished),
      .job_info     (job_info),
      .job_result   (job_result),
      .job_corrected(job_corrected),
      .job_up       (job_up),
      .abort_valid  (abort_valid),
      .abort_tag    (abort_tag),
      .slot_mark    (slot_mark),
      .done_valid   (done_valid),
      .done_ready   (done_ready),
      .done_rec     (done_rec)
  );

  acf_jobq_soft u_soft (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .job_write              (job_write),
      .job_write_index        (dispatch_job),
      .dispatch_enter         (dispatch_enter),
      .verdict_enter          (verdict_enter),
      .verdict_enter_job      (verdict_enter_job),
      .job_closed             (job_closed),
      .job_info               (job_info),
      .job_result             (job_result),
      .abort_valid            (abort_valid),
      .abort_tag              (abort_tag),
      .slot_mark              (slot_mark),
      .restart_limit          (restart_limit),
      .contexts               (contexts),
      .stage_req_valid        (stage_req_valid),
      .stage_req_slot         (stage_req_slot),
      .stage_req_bank         (stage_req_bank),
      .stage_rsp_valid        (profile_rsp_valid),
      .stage_rsp_words        (profile_rsp_words),
      .stage_rsp_parity_ok    (profile_rsp_parity_ok),
      .load_valid             (load_valid),
      .load_ready             (load_ready),
      .load_job               (load_job),
      .load_attempt           (load_attempt),
      .load_code              (load_code),
      .load_shortening        (load_shortening),
      .load_three_reads       (load_three_reads),
      .load_map1              (load_map1),
      .load_map3              (load_map3),
      .load_verdict_valid     (load_verdict_valid),
      .load_verdict_job       (load_verdict_job),
      .load_verdict_attempt   (load_verdict_attempt),
      .load_verdict_zero      (load_verdict_zero),
      .load_verdict_corrected (load_verdict_corrected),
      .load_verdict_up        (load_verdict_up),
      .soft_verdict_valid     (soft_verdict_valid),
      .soft_verdict_job       (soft_verdict_job),
      .soft_verdict_attempt   (soft_verdict_attempt),
      .soft_verdict_zero      (soft_verdict_zero),
      .soft_verdict_corrected (soft_verdict_corrected),
      .soft_verdict_up        (soft_verdict_up),
      .line_start             (line_start),
      .line_start_context     (line_start_context),
      .line_start_job         (line_start_job),
      .line_start_attempt     (line_start_attempt),
      .line_start_from_channel(line_start_from_channel),
      .line_start_code        (line_start_code),
      .line_start_shortening  (line_start_shortening),
      .line_start_algorithm   (line_start_algorithm),
      .line_start_tau8        (line_start_tau8),
      .line_start_lambda8     (line_start_lambda8),
      .line_issuing           (line_issuing),
      .line_issue_next_last   (line_issue_next_last),
      .line_issue_last        (line_issue_last),
      .line_done              (line_done),
      .line_done_context      (line_done_context),
      .bit_start              (bit_start),
      .bit_start_context      (bit_start_context),
      .bit_start_job          (bit_start_job),
      .bit_start_attempt      (bit_start_attempt),
      .bit_start_from_channel (bit_start_from_channel),
      .bit_start_code         (bit_start_code),
      .bit_start_shortening   (bit_start_shortening),
      .bit_start_algorithm    (bit_start_algorithm),
      .bit_start_tau8         (bit_start_tau8),
      .bit_start_lambda8      (bit_start_lambda8),
      .bit_issuing            (bit_issuing),
      .bit_issue_next_last    (bit_issue_next_last),
      .bit_issue_last         (bit_issue_last),
      .bit_done               (bit_done),
      .bit_done_context       (bit_done_context),
      .line_flag              (line_flag),
      .acc_flag               (acc_flag),
      .bit_flag               (bit_flag),
      .state_error_valid      (state_error_valid),
      .state_error_tag        (state_error_tag),
      .state_error_slot       (state_error_slot),
      .state_error_context    (state_error_context),
      .state_error_store      (state_error_store),
      .state_error_bit_phase  (state_error_bit_phase),
      .done_valid             (soft_done_valid),
      .done_ready             (soft_done_ready),
      .done_rec               (soft_done_rec),
      .soft_state             (soft_state),
      .verdict_due            (verdict_due),
      .iteration              (iteration),
      .soft_count             (soft_count),
      .job_attempt            (job_attempt),
      .job_restarts           (job_restarts),
      .job_limit              (job_limit),
      .job_corrupt            (job_corrupt),
      .job_held               (job_held),
      .job_counted            (job_counted),
      .job_go                 (job_go),
      .job_more               (job_more),
      .older                  (older),
      .context_bound          (context_bound),
      .context_job            (context_job),
      .context_busy           (context_busy),
      .context_want_line      (context_want_line),
      .context_release        (context_release),
      .line_ready             (line_ready),
      .line_speculative       (line_speculative),
      .bit_ready              (bit_ready),
      .line_launch            (line_launch),
      .bit_launch             (bit_launch),
      .ring_state             (ring_state),
      .ring_job               (ring_job),
      .ring_context           (ring_context)
  );

endmodule

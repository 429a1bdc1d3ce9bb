// Job tracking
//
// Commands are checked and queued at admission, leave the pending queue in order into one of
// four job indices, and are tracked against their pass close events and verdicts. Finished jobs
// hand their completion records to the output unit in admission order, and each completion
// handshake frees the job index, the tag and the bank count.
// Completion events of the soft path are handled like those of the hard path.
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

    acf_admit_if.jobq    admit,
    acf_profile_if.jobq  profile,
    acf_abort_if.sink    abort,
    acf_dispatch_if.jobq dispatch,
    acf_pass_if.jobq     pass,
    acf_verdict_if.sink  hard_verdict,
    acf_verdict_if.sink  enc_verdict,
    acf_done_if.jobq     hard_done,
    acf_done_if.jobq     soft_done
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
  logic upcoming_valid;
  logic [TAG_WIDTH-1:0] upcoming_tag;
  logic close_valid;
  logic [JOB_INDEX_WIDTH-1:0] close_job;
  logic close_last;
  logic close_framing_error;

  // Verdicts
  logic hard_verdict_valid;
  logic [JOB_INDEX_WIDTH-1:0] hard_verdict_job;
  logic hard_verdict_zero;
  logic [BIT_COUNT_WIDTH-1:0] hard_verdict_corrected;
  logic enc_verdict_valid;
  logic [JOB_INDEX_WIDTH-1:0] enc_verdict_job;

  // Output unit
  logic done_valid;
  logic done_ready;
  done_t done_rec;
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
  logic [FLIGHT_COUNT-1:0] job_finished;
  job_info_t [FLIGHT_COUNT-1:0] job_info;
  job_result_t [FLIGHT_COUNT-1:0] job_result;
  logic [FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] job_corrected;

  // Read in full only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [PASS_WIDTH-1:0] close_pass;
  done_t hard_complete_rec;
  done_t soft_complete_rec;
  logic [TAG_COUNT-1:0] tag_live;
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
  assign dispatch.upcoming_valid = upcoming_valid;
  assign dispatch.upcoming_tag = upcoming_tag;

  assign close_valid = pass.close_valid;
  assign close_job = pass.close_job;
  assign close_pass = pass.close_pass;
  assign close_last = pass.close_last;
  assign close_framing_error = pass.close_framing_error;

  assign hard_verdict_valid = hard_verdict.valid;
  assign hard_verdict_job = hard_verdict.job;
  assign hard_verdict_zero = hard_verdict.zero;
  assign hard_verdict_corrected = hard_verdict.corrected;
  assign enc_verdict_valid = enc_verdict.valid;
  assign enc_verdict_job = enc_verdict.job;

  assign hard_done.valid = done_valid;
  assign done_ready = hard_done.ready;
  assign hard_done.rec = done_rec;
  assign hard_complete_valid = hard_done.complete_valid;
  assign hard_complete_rec = hard_done.complete_rec;

  // Nothing enters the soft path until the soft scheduler exists
  assign soft_done.valid = 1'b0;
  assign soft_done.rec = '0;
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
      .tag_free_valid(tag_free_valid),
      .tag_free      (tag_free),
      .pending_full  (pending_full),
      .push_valid    (push_valid),
      .push_entry    (push_entry),
      .tag_live      (tag_live)
  );

  acf_jobq_pending u_pending (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (push_valid),
      .push_entry    (push_entry),
      .pop           (pop),
      .abort_valid   (abort_valid),
      .abort_tag     (abort_tag),
      .head_valid    (head_valid),
      .head_entry    (head_entry),
      .head_aborted  (head_aborted),
      .pending_full  (pending_full),
      .pending_count (pending_count),
      .upcoming_valid(upcoming_valid),
      .upcoming_tag  (upcoming_tag)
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
      .profile_req_valid    (profile_req_valid),
      .profile_req_slot     (profile_req_slot),
      .profile_req_bank     (profile_req_bank),
      .profile_rsp_valid    (profile_rsp_valid),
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
      .enc_verdict_valid     (enc_verdict_valid),
      .enc_verdict_job       (enc_verdict_job),
      .abort_valid           (abort_valid),
      .abort_tag             (abort_tag),
      .job_free_valid        (job_free_valid),
      .job_free              (job_free),
      .job_busy              (job_busy),
      .job_finished          (job_finished),
      .job_info              (job_info),
      .job_result            (job_result),
      .job_corrected         (job_corrected)
  );

  acf_jobq_order u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .order_push   (order_push),
      .order_entry  (order_entry),
      .order_full   (order_full),
      .job_finished (job_finished),
      .job_info     (job_info),
      .job_result   (job_result),
      .job_corrected(job_corrected),
      .abort_valid  (abort_valid),
      .abort_tag    (abort_tag),
      .done_valid   (done_valid),
      .done_ready   (done_ready),
      .done_rec     (done_rec)
  );

endmodule

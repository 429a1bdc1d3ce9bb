// Soft-path scheduler
//
// Jobs of the soft path pass three in-order stations: the stage start (profile re-read and parity
// check once the last pass has closed), the load into the shared channel ring, and the completion
// register. A loaded job waits in the channel ring until its first line phase binds a free context,
// and the line and bit launchers then run its phases on that context until a zero verdict, Kmax, an
// abort or a corrupt attempt ends it. Verdicts are registered on arrival and act a cycle later. A
// corrupt attempt leaves its context like an aborted one, and the restart station sends the job
// through the stage start and the load again, ahead of the soft order.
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

    input logic [SLOT_COUNT-1:0] slot_mark,

    input logic [ RESTART_WIDTH-1:0] restart_limit,
    input logic [CONTEXTS_WIDTH-1:0] contexts,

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
    input logic [BIT_COUNT_WIDTH-1:0] load_verdict_up,
    input logic                       soft_verdict_valid,
    input logic [JOB_INDEX_WIDTH-1:0] soft_verdict_job,
    input logic [  ATTEMPT_WIDTH-1:0] soft_verdict_attempt,
    input logic                       soft_verdict_zero,
    input logic [BIT_COUNT_WIDTH-1:0] soft_verdict_corrected,
    input logic [BIT_COUNT_WIDTH-1:0] soft_verdict_up,

    // Line unit
    output logic                             line_start,
    output logic       [  CONTEXT_WIDTH-1:0] line_start_context,
    output logic       [JOB_INDEX_WIDTH-1:0] line_start_job,
    output logic       [  ATTEMPT_WIDTH-1:0] line_start_attempt,
    output logic                             line_start_from_channel,
    output code_e                            line_start_code,
    output logic       [      POS_WIDTH-1:0] line_start_shortening,
    output algorithm_e                       line_start_algorithm,
    output logic       [    SCALE_WIDTH-1:0] line_start_tau8,
    output logic       [    SCALE_WIDTH-1:0] line_start_lambda8,
    input  logic                             line_issuing,
    input  logic                             line_issue_next_last,
    input  logic                             line_issue_last,
    input  logic                             line_done,
    input  logic       [  CONTEXT_WIDTH-1:0] line_done_context,

    // Bit unit
    output logic                             bit_start,
    output logic       [  CONTEXT_WIDTH-1:0] bit_start_context,
    output logic       [JOB_INDEX_WIDTH-1:0] bit_start_job,
    output logic       [  ATTEMPT_WIDTH-1:0] bit_start_attempt,
    output logic                             bit_start_from_channel,
    output code_e                            bit_start_code,
    output logic       [      POS_WIDTH-1:0] bit_start_shortening,
    output algorithm_e                       bit_start_algorithm,
    output logic       [    SCALE_WIDTH-1:0] bit_start_tau8,
    output logic       [    SCALE_WIDTH-1:0] bit_start_lambda8,
    input  logic                             bit_issuing,
    input  logic                             bit_issue_next_last,
    input  logic                             bit_issue_last,
    input  logic                             bit_done,
    input  logic       [  CONTEXT_WIDTH-1:0] bit_done_context,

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
    output soft_state_e [      FLIGHT_COUNT-1:0]                      soft_state,
    output logic        [      FLIGHT_COUNT-1:0]                      verdict_due,
    output logic        [      FLIGHT_COUNT-1:0][     ITER_WIDTH-1:0] iteration,
    output logic        [SOFT_POINTER_WIDTH-1:0]                      soft_count,
    output logic        [      FLIGHT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] job_attempt,
    output logic        [      FLIGHT_COUNT-1:0][  RESTART_WIDTH-1:0] job_restarts,
    output logic        [      FLIGHT_COUNT-1:0][  RESTART_WIDTH-1:0] job_limit,
    output logic        [      FLIGHT_COUNT-1:0]                      job_corrupt,
    output logic        [      FLIGHT_COUNT-1:0]                      job_held,
    output logic        [      FLIGHT_COUNT-1:0]                      job_counted,
    output logic        [      FLIGHT_COUNT-1:0]                      job_go,
    output logic        [      FLIGHT_COUNT-1:0]                      job_more,
    output logic        [      FLIGHT_COUNT-1:0][   FLIGHT_COUNT-1:0] older,
    output logic        [     CONTEXT_COUNT-1:0]                      context_bound,
    output logic        [     CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] context_job,
    output logic        [     CONTEXT_COUNT-1:0]                      context_busy,
    output logic        [     CONTEXT_COUNT-1:0]                      context_want_line,
    output logic        [     CONTEXT_COUNT-1:0]                      context_release,
    output logic        [     CONTEXT_COUNT-1:0]                      line_ready,
    output logic        [     CONTEXT_COUNT-1:0]                      line_speculative,
    output logic        [     CONTEXT_COUNT-1:0]                      bit_ready,
    output logic                                                      line_launch,
    output logic                                                      bit_launch,
    output ring_state_e                                               ring_state,
    output logic        [   JOB_INDEX_WIDTH-1:0]                      ring_job,
    output logic        [     CONTEXT_WIDTH-1:0]                      ring_context
);

  // Per job
  soft_cfg_t     [   FLIGHT_COUNT-1:0]                      cfg;
  soft_outcome_t [   FLIGHT_COUNT-1:0]                      outcome;
  logic          [   FLIGHT_COUNT-1:0]                      aborted;
  logic          [   FLIGHT_COUNT-1:0]                      job_stop;
  logic          [   FLIGHT_COUNT-1:0]                      job_finish;
  code_e         [   FLIGHT_COUNT-1:0]                      job_code;
  logic          [   FLIGHT_COUNT-1:0][      POS_WIDTH-1:0] job_shortening;
  algorithm_e    [   FLIGHT_COUNT-1:0]                      job_algorithm;
  logic          [   FLIGHT_COUNT-1:0][    SCALE_WIDTH-1:0] job_tau8;
  logic          [   FLIGHT_COUNT-1:0][    SCALE_WIDTH-1:0] job_lambda8;

  // Registered verdicts
  logic          [JOB_INDEX_WIDTH-1:0]                      load_verdict_job_q;
  logic                                                     load_verdict_zero_q;
  logic          [BIT_COUNT_WIDTH-1:0]                      load_verdict_corrected_q;
  logic          [BIT_COUNT_WIDTH-1:0]                      load_verdict_up_q;
  logic          [JOB_INDEX_WIDTH-1:0]                      soft_verdict_job_q;
  logic                                                     soft_verdict_zero_q;
  logic          [BIT_COUNT_WIDTH-1:0]                      soft_verdict_corrected_q;
  logic          [BIT_COUNT_WIDTH-1:0]                      soft_verdict_up_q;
  logic                                                     load_verdict_take;
  logic                                                     load_verdict_end;
  logic                                                     verdict_take;
  logic          [   FLIGHT_COUNT-1:0]                      verdict_take_job;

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
  logic                                                     start_skip;

  // Channel ring and load request
  logic                                                     load_skip;
  logic                                                     load_drop;
  logic                                                     load_take;
  logic                                                     load_from_restart;
  logic                                                     ring_waiting;
  logic                                                     ring_drop;

  // Contexts and launchers
  logic          [  CONTEXT_COUNT-1:0]                      line_from_channel;
  logic          [  CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] line_job;
  logic          [  CONTEXT_COUNT-1:0]                      bit_speculative;
  logic          [  CONTEXT_COUNT-1:0]                      bit_from_channel;
  logic          [  CONTEXT_COUNT-1:0]                      line_busy;
  logic          [  CONTEXT_COUNT-1:0]                      line_end;
  logic          [  CONTEXT_COUNT-1:0]                      line_done_now;
  logic          [JOB_INDEX_WIDTH-1:0]                      line_end_job;
  logic          [  CONTEXT_WIDTH-1:0]                      line_launch_context;
  logic          [JOB_INDEX_WIDTH-1:0]                      line_launch_job;
  logic                                                     line_launch_from_channel;
  logic          [  CONTEXT_WIDTH-1:0]                      bit_launch_context;
  logic          [JOB_INDEX_WIDTH-1:0]                      bit_launch_job;
  // verilator lint_off UNUSEDSIGNAL
  logic                                                     bit_launch_from_channel;
  // verilator lint_on UNUSEDSIGNAL

  // Flags and restarts
  logic          [   FLIGHT_COUNT-1:0]                      line_hit;
  error_info_t   [   FLIGHT_COUNT-1:0]                      line_info;
  logic          [   FLIGHT_COUNT-1:0]                      bit_hit;
  error_info_t   [   FLIGHT_COUNT-1:0]                      bit_info;
  logic          [  CONTEXT_COUNT-1:0]                      tail_hit;
  store_e        [  CONTEXT_COUNT-1:0]                      tail_store;
  logic          [  CONTEXT_COUNT-1:0]                      tail_armed_next;
  logic          [  CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] tail_job_next;
  logic          [  CONTEXT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] tail_attempt_next;
  logic          [   FLIGHT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] job_attempt_next;
  logic                                                     restart_read;
  logic                                                     restart_read_pending;
  logic                                                     restart_load_ready;
  logic          [JOB_INDEX_WIDTH-1:0]                      restart_job;
  logic                                                     restart_drop;
  logic                                                     restart_claim;
  logic          [   FLIGHT_COUNT-1:0]                      restart_owned;
  logic          [   FLIGHT_COUNT-1:0]                      expire;
  logic          [   FLIGHT_COUNT-1:0]                      job_corrupt_now;
  logic          [   FLIGHT_COUNT-1:0]                      job_draining;
  logic          [   FLIGHT_COUNT-1:0]                      event_pending;

  // Job conditions, from registers and the matched flags
  for (genvar job = 0; job < FLIGHT_COUNT; job++) begin : g_job
    assign aborted[job] = job_result[job].aborted;
    assign job_stop[job] = aborted[job] || job_corrupt[job];
    assign job_go[job] = soft_state[job] == SOFT_HELD && !job_stop[job] && !job_corrupt_now[job];
    assign job_more[job] = iteration[job] < cfg[job].kmax;
    assign job_finish[job] = verdict_take && soft_verdict_job_q == JOB_INDEX_WIDTH'(job) &&
        soft_verdict_zero_q && !job_corrupt[job];
    assign job_code[job] = job_info[job].plan.code;
    assign job_shortening[job] = job_info[job].plan.shortening;
    assign job_algorithm[job] = cfg[job].algorithm;
    assign job_tau8[job] = cfg[job].tau8;
    assign job_lambda8[job] = cfg[job].lambda8;
  end

  // Verdict registers
  acf_jobq_soft_verdicts u_verdicts (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .load_verdict_valid      (load_verdict_valid),
      .load_verdict_job        (load_verdict_job),
      .load_verdict_attempt    (load_verdict_attempt),
      .load_verdict_zero       (load_verdict_zero),
      .load_verdict_corrected  (load_verdict_corrected),
      .load_verdict_up         (load_verdict_up),
      .soft_verdict_valid      (soft_verdict_valid),
      .soft_verdict_job        (soft_verdict_job),
      .soft_verdict_attempt    (soft_verdict_attempt),
      .soft_verdict_zero       (soft_verdict_zero),
      .soft_verdict_corrected  (soft_verdict_corrected),
      .soft_verdict_up         (soft_verdict_up),
      .soft_state              (soft_state),
      .verdict_due             (verdict_due),
      .job_attempt             (job_attempt),
      .job_attempt_next        (job_attempt_next),
      .aborted                 (aborted),
      .load_verdict_job_q      (load_verdict_job_q),
      .load_verdict_zero_q     (load_verdict_zero_q),
      .load_verdict_corrected_q(load_verdict_corrected_q),
      .load_verdict_up_q       (load_verdict_up_q),
      .soft_verdict_job_q      (soft_verdict_job_q),
      .soft_verdict_zero_q     (soft_verdict_zero_q),
      .soft_verdict_corrected_q(soft_verdict_corrected_q),
      .soft_verdict_up_q       (soft_verdict_up_q),
      .load_verdict_take       (load_verdict_take),
      .load_verdict_end        (load_verdict_end),
      .verdict_take            (verdict_take),
      .verdict_take_job        (verdict_take_job)
  );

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
      .soft_count        (soft_count),
      .older             (older)
  );

  // Stage start
  acf_jobq_soft_start u_start (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start_valid         (start_valid),
      .start_job           (start_job),
      .start_skip          (start_skip),
      .start_advance       (start_advance),
      .read_pending        (read_pending),
      .job_closed          (job_closed),
      .job_info            (job_info),
      .job_result          (job_result),
      .soft_state          (soft_state),
      .aborted             (aborted),
      .restart_read        (restart_read),
      .restart_read_pending(restart_read_pending),
      .restart_job         (restart_job),
      .stage_req_valid     (stage_req_valid),
      .stage_req_slot      (stage_req_slot),
      .stage_req_bank      (stage_req_bank),
      .stage_rsp_valid     (stage_rsp_valid),
      .stage_rsp_words     (stage_rsp_words),
      .cfg                 (cfg)
  );

  // Channel ring and load request
  acf_jobq_ring u_ring (
      .clk              (clk),
      .rst_n            (rst_n),
      .order_valid      (load_entry),
      .order_job        (order_job),
      .order_ready      (soft_state[order_job] == SOFT_READY),
      .order_done       (soft_state[order_job] == SOFT_DONE),
      .order_aborted    (aborted[order_job]),
      .restart_claim    (restart_claim),
      .restart_pending  (restart_load_ready),
      .restart_aborted  (aborted[restart_job]),
      .restart_job      (restart_job),
      .load_valid       (load_valid),
      .load_ready       (load_ready),
      .load_job         (load_job),
      .load_take        (load_take),
      .load_from_restart(load_from_restart),
      .load_skip        (load_skip),
      .load_drop        (load_drop),
      .load_advance     (load_advance),
      .load_verdict_take(load_verdict_take),
      .load_verdict_end (load_verdict_end),
      .bind_valid       (line_launch && line_launch_from_channel),
      .bind_context     (line_launch_context),
      .line_done        (line_done),
      .line_done_context(line_done_context),
      .aborted          (aborted),
      .ring_drop        (ring_drop),
      .ring_state       (ring_state),
      .ring_job         (ring_job),
      .ring_context     (ring_context),
      .ring_waiting     (ring_waiting)
  );

  assign load_attempt = job_attempt[load_job];
  assign load_code = job_info[load_job].plan.code;
  assign load_shortening = job_info[load_job].plan.shortening;
  assign load_three_reads = job_info[load_job].plan.soft3;
  assign load_map1 = cfg[load_job].map1;
  assign load_map3 = cfg[load_job].map3;

  // Contexts and launchers
  acf_jobq_contexts u_contexts (
      .clk                (clk),
      .rst_n              (rst_n),
      .contexts           (contexts),
      .job_go             (job_go),
      .job_more           (job_more),
      .job_stop           (job_stop),
      .verdict_due        (verdict_due),
      .job_finish         (job_finish),
      .ring_waiting       (ring_waiting),
      .ring_job           (ring_job),
      .line_launch        (line_launch),
      .line_launch_context(line_launch_context),
      .line_launch_job    (line_launch_job),
      .line_launch_bind   (line_launch_from_channel),
      .bit_launch         (bit_launch),
      .bit_launch_context (bit_launch_context),
      .line_done          (line_done),
      .line_done_context  (line_done_context),
      .bit_done           (bit_done),
      .bit_done_context   (bit_done_context),
      .line_ready         (line_ready),
      .line_speculative   (line_speculative),
      .line_from_channel  (line_from_channel),
      .line_job           (line_job),
      .bit_ready          (bit_ready),
      .bound              (context_bound),
      .context_job        (context_job),
      .busy               (context_busy),
      .line_busy          (line_busy),
      .want_line          (context_want_line),
      .release_now        (context_release),
      .line_end           (line_end)
  );

  acf_jobq_launch u_line (
      .clk                (clk),
      .rst_n              (rst_n),
      .ready              (line_ready),
      .speculative        (line_speculative),
      .from_channel       (line_from_channel),
      .context_job        (line_job),
      .older              (older),
      .job_attempt        (job_attempt),
      .job_code           (job_code),
      .job_shortening     (job_shortening),
      .job_algorithm      (job_algorithm),
      .job_tau8           (job_tau8),
      .job_lambda8        (job_lambda8),
      .launch             (line_launch),
      .launch_context     (line_launch_context),
      .launch_job         (line_launch_job),
      .launch_from_channel(line_launch_from_channel),
      .start              (line_start),
      .start_context      (line_start_context),
      .start_job          (line_start_job),
      .start_attempt      (line_start_attempt),
      .start_from_channel (line_start_from_channel),
      .start_code         (line_start_code),
      .start_shortening   (line_start_shortening),
      .start_algorithm    (line_start_algorithm),
      .start_tau8         (line_start_tau8),
      .start_lambda8      (line_start_lambda8),
      .issuing            (line_issuing),
      .issue_next_last    (line_issue_next_last),
      .issue_last         (line_issue_last)
  );

  assign bit_speculative  = '0;
  assign bit_from_channel = '0;

  acf_jobq_launch u_bit (
      .clk                (clk),
      .rst_n              (rst_n),
      .ready              (bit_ready),
      .speculative        (bit_speculative),
      .from_channel       (bit_from_channel),
      .context_job        (context_job),
      .older              (older),
      .job_attempt        (job_attempt),
      .job_code           (job_code),
      .job_shortening     (job_shortening),
      .job_algorithm      (job_algorithm),
      .job_tau8           (job_tau8),
      .job_lambda8        (job_lambda8),
      .launch             (bit_launch),
      .launch_context     (bit_launch_context),
      .launch_job         (bit_launch_job),
      .launch_from_channel(bit_launch_from_channel),
      .start              (bit_start),
      .start_context      (bit_start_context),
      .start_job          (bit_start_job),
      .start_attempt      (bit_start_attempt),
      .start_from_channel (bit_start_from_channel),
      .start_code         (bit_start_code),
      .start_shortening   (bit_start_shortening),
      .start_algorithm    (bit_start_algorithm),
      .start_tau8         (bit_start_tau8),
      .start_lambda8      (bit_start_lambda8),
      .issuing            (bit_issuing),
      .issue_next_last    (bit_issue_next_last),
      .issue_last         (bit_issue_last)
  );

  // Flag collection and restarts
  for (genvar index = 0; index < CONTEXT_COUNT; index++) begin : g_line_done
    assign line_done_now[index] = line_done && line_done_context == CONTEXT_WIDTH'(index);
  end

  always_comb begin
    line_end_job = '0;
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      if (line_done_now[index]) line_end_job = context_job[index];
    end
  end

  acf_jobq_flags u_flags (
      .clk              (clk),
      .rst_n            (rst_n),
      .line_flag        (line_flag),
      .acc_flag         (acc_flag),
      .bit_flag         (bit_flag),
      .job_attempt_next (job_attempt_next),
      .tail_armed_next  (tail_armed_next),
      .tail_job_next    (tail_job_next),
      .tail_attempt_next(tail_attempt_next),
      .line_hit         (line_hit),
      .line_info        (line_info),
      .bit_hit          (bit_hit),
      .bit_info         (bit_info),
      .tail_hit         (tail_hit),
      .tail_store       (tail_store)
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
      .tail_armed_next      (tail_armed_next),
      .tail_job_next        (tail_job_next),
      .tail_attempt_next    (tail_attempt_next),
      .verdict_take         (verdict_take),
      .verdict_job          (soft_verdict_job_q),
      .verdict_zero         (soft_verdict_zero_q),
      .verdict_take_job     (verdict_take_job),
      .line_launch          (line_launch),
      .line_launch_job      (line_launch_job),
      .line_launch_context  (line_launch_context),
      .line_end             (line_end != '0),
      .line_end_job         (line_end_job),
      .line_busy            (line_busy),
      .line_done            (line_done_now),
      .stage_rsp_parity_ok  (stage_rsp_parity_ok),
      .load_busy            (load_valid),
      .restart_load_take    (load_take && load_from_restart),
      .restart_read         (restart_read),
      .restart_read_pending (restart_read_pending),
      .restart_load_ready   (restart_load_ready),
      .restart_job          (restart_job),
      .restart_drop         (restart_drop),
      .restart_claim        (restart_claim),
      .restart_owned        (restart_owned),
      .expire               (expire),
      .job_attempt          (job_attempt),
      .job_attempt_next     (job_attempt_next),
      .job_restarts         (job_restarts),
      .job_limit            (job_limit),
      .job_corrupt          (job_corrupt),
      .job_corrupt_now      (job_corrupt_now),
      .job_draining         (job_draining),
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

  // Job updates
  acf_jobq_soft_update u_update (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .job_write               (job_write),
      .job_write_index         (job_write_index),
      .dispatch_enter          (dispatch_enter),
      .verdict_enter           (verdict_enter),
      .verdict_enter_job       (verdict_enter_job),
      .start_skip              (start_skip),
      .read_pending            (read_pending),
      .start_job               (start_job),
      .stage_rsp_parity_ok     (stage_rsp_parity_ok),
      .load_verdict_take       (load_verdict_take),
      .load_verdict_job_q      (load_verdict_job_q),
      .load_verdict_zero_q     (load_verdict_zero_q),
      .load_verdict_corrected_q(load_verdict_corrected_q),
      .load_verdict_up_q       (load_verdict_up_q),
      .verdict_take            (verdict_take),
      .soft_verdict_job_q      (soft_verdict_job_q),
      .soft_verdict_zero_q     (soft_verdict_zero_q),
      .soft_verdict_corrected_q(soft_verdict_corrected_q),
      .soft_verdict_up_q       (soft_verdict_up_q),
      .aborted                 (aborted),
      .job_corrupt             (job_corrupt),
      .job_more                (job_more),
      .job_finish              (job_finish),
      .bit_launch              (bit_launch),
      .bit_launch_job          (bit_launch_job),
      .context_release         (context_release),
      .context_job             (context_job),
      .restart_read_pending    (restart_read_pending),
      .restart_job             (restart_job),
      .restart_drop            (restart_drop),
      .restart_owned           (restart_owned),
      .expire                  (expire),
      .ring_drop               (ring_drop),
      .ring_job                (ring_job),
      .load_skip               (load_skip),
      .load_drop               (load_drop),
      .order_job               (order_job),
      .load_take               (load_take),
      .load_job                (load_job),
      .soft_state              (soft_state),
      .verdict_due             (verdict_due),
      .iteration               (iteration),
      .outcome                 (outcome)
  );

  // Completion register, as in the hard path
  acf_jobq_soft_done u_done (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_valid     (head_valid),
      .head_job       (head_job),
      .head_advance   (head_advance),
      .job_info       (job_info),
      .job_result     (job_result),
      .soft_state     (soft_state),
      .outcome        (outcome),
      .aborted        (aborted),
      .job_restarts   (job_restarts),
      .job_corrupt    (job_corrupt),
      .job_corrupt_now(job_corrupt_now),
      .job_draining   (job_draining),
      .event_pending  (event_pending),
      .abort_valid    (abort_valid),
      .abort_tag      (abort_tag),
      .slot_mark      (slot_mark),
      .done_valid     (done_valid),
      .done_ready     (done_ready),
      .done_rec       (done_rec)
  );

endmodule

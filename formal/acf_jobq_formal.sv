// Formal harness of job tracking
//
// The unit runs against small models of its neighbours: an ingress that closes the passes of
// dispatched jobs in dispatch order, hard and encoder verdict sources that answer in pass 0 order,
// and an output unit that holds one record at a time, as acf_out does. Every free choice of these
// models is a port of this module. We watch two host tags through admission, hand-over and
// completion, and keep a shadow of each job index. With PROGRESS set, every model answers within
// FAIR_LIMIT idle cycles, and each stage of the unit must answer within a bound.
// Without SOFT the profile never enables a soft stage and the soft neighbours stay idle, which
// keeps the induction of the hard path small. With SOFT a loader, a ring controller per unit and an
// iterative remainder engine answer the soft scheduler, and the soft rules are checked as well.
// With FLAGS the three parity checking units report freely within the windows of the phases
// that ran, and the attempt and restart rules are checked on top.
module acf_jobq_formal
  import acf_pkg::*;
  import acf_jobq_pkg::*;
#(
    parameter bit          PROGRESS            = 1'b0,
    parameter bit          SOFT                = 1'b0,
    parameter bit          FLAGS               = 1'b0,
    parameter bit          DEEP_COVER          = 1'b0,
    parameter int unsigned FAIR_LIMIT          = 1,
    parameter int unsigned TAG_SPAN            = 5,
    parameter int unsigned COMPLETION_BOUND    = 14,
    parameter int unsigned SOFT_PHASE_BOUND    = 18,
    parameter int unsigned SOFT_BIND_BOUND     = 18,
    parameter int unsigned SOFT_OFFER_LIMIT    = 6,
    parameter int unsigned SOFT_DISPATCH_DELAY = 6,
    parameter int unsigned SOFT_RESTART_BOUND  = 40
) (
    input logic clk,
    input logic reset_request,

    // Host commands, tags limited to TAG_SPAN low bits
    input logic                   cmd_valid,
    input logic [   TAG_SPAN-1:0] cmd_tag_low,
    input logic [ SLOT_WIDTH-1:0] cmd_slot,
    input logic [READS_WIDTH-1:0] cmd_reads,
    input logic [   OP_WIDTH-1:0] cmd_op,

    // Register file
    input logic [SLOT_COUNT-1:0] admission_bank,
    input logic [SLOT_COUNT-1:0] slot_hold,
    input logic [WORD_WIDTH-1:0] profile_cfg,
    input logic                  profile_parity_ok,
    input logic                  abort_request,
    input logic [  TAG_SPAN-1:0] abort_tag_low,

    // Ingress, verdict sources and output unit
    input logic                       dispatch_go,
    input logic                       close_go,
    input logic                       close_error,
    input logic                       hard_go,
    input logic                       hard_zero,
    input logic [BIT_COUNT_WIDTH-1:0] hard_corrected,
    input logic [BIT_COUNT_WIDTH-1:0] hard_up,
    input logic                       enc_go,
    input logic                       accept_go,
    input logic                       complete_go,
    input logic                       complete_aborted,

    // Loader, ring controller and iterative remainder engine
    input logic                       load_go,
    input logic                       load_verdict_go,
    input logic                       load_zero,
    input logic [BIT_COUNT_WIDTH-1:0] load_corrected,
    input logic [BIT_COUNT_WIDTH-1:0] load_up,
    input logic                       line_done_go,
    input logic                       bit_done_go,
    input logic                       soft_go,
    input logic                       soft_zero,
    input logic [BIT_COUNT_WIDTH-1:0] soft_corrected,
    input logic [BIT_COUNT_WIDTH-1:0] soft_up,

    // Restart limit, context count and the three parity checking units
    input logic [  RESTART_WIDTH-1:0] restart_limit,
    input logic [ CONTEXTS_WIDTH-1:0] contexts_value,
    input logic                       line_flag_go,
    input logic [  CONTEXT_WIDTH-1:0] line_flag_context,
    input logic [JOB_INDEX_WIDTH-1:0] line_flag_job,
    input logic [  ATTEMPT_WIDTH-1:0] line_flag_attempt,
    input logic                       line_flag_llr,
    input logic                       acc_flag_go,
    input logic [  CONTEXT_WIDTH-1:0] acc_flag_context,
    input logic [JOB_INDEX_WIDTH-1:0] acc_flag_job,
    input logic [  ATTEMPT_WIDTH-1:0] acc_flag_attempt,
    input logic                       bit_flag_go,
    input logic [  CONTEXT_WIDTH-1:0] bit_flag_context,
    input logic [JOB_INDEX_WIDTH-1:0] bit_flag_job,
    input logic [  ATTEMPT_WIDTH-1:0] bit_flag_attempt,
    input logic                       bit_flag_total,

    // Accepted offset writes of the output unit
    input logic [SLOT_COUNT-1:0] slot_mark,

    // Watched tags, held constant
    input logic [TAG_SPAN-1:0] watch_tag_low,
    input logic [TAG_SPAN-1:0] later_tag_low
);

  localparam int unsigned DISPATCH_BOUND = 2 + FAIR_LIMIT + (SOFT ? SOFT_DISPATCH_DELAY : 0);
  localparam int unsigned OFFER_BOUND = SOFT ? 4 * FAIR_LIMIT + 2 : 2 * FAIR_LIMIT;
  localparam int unsigned RECORD_BOUND = OFFER_BOUND;
  localparam int unsigned AGE_WIDTH = $clog2(DISPATCH_BOUND + OFFER_BOUND + 1) + 1;
  localparam int unsigned QUIET_WIDTH = 6;
  localparam int unsigned FAIR_WIDTH = $clog2(FAIR_LIMIT + 1) + 1;
  localparam int unsigned SOFT_AGE_WIDTH = 6;

  // Phases of (63,45) issue four groups. A group comes back no earlier than the cycle after its
  // issue and done follows one cycle later. With FLAGS a bit phase's verdict comes no earlier than
  // its groups, acf_bund's two cycles and acf_vnu's six after its start, as in the design. The
  // other tasks let it come from the cycle after the start, which job tracking allows.
  localparam int unsigned GROUPS = (code_n(CODE_63_45) + 1) / LANE_COUNT;
  localparam int unsigned DONE_DELAY = 2;
  localparam int unsigned VNU_DELAY = 6;
  localparam int unsigned VERDICT_DELAY = FLAGS ? GROUPS + BUND_LATENCY + VNU_DELAY : 1;

  // Reset in the first cycle, and whenever the environment asks
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started && !reset_request;

  // Buses
  acf_admit_if admit ();
  acf_profile_if profile ();
  acf_abort_if abort ();
  acf_dispatch_if dispatch ();
  acf_pass_if pass ();
  acf_verdict_if hard_verdict ();
  acf_verdict_if enc_verdict ();
  acf_verdict_if load_verdict ();
  acf_verdict_if soft_verdict ();
  acf_load_if load ();
  acf_phase_if line_phase ();
  acf_phase_if bit_phase ();
  acf_done_if hard_done ();
  acf_done_if soft_done ();
  acf_parity_if line_parity ();
  acf_parity_if acc_parity ();
  acf_parity_if bit_parity ();
  acf_state_error_if state_error ();
  acf_stale_if stale ();

  logic                 cmd_ready;
  logic [TAG_WIDTH-1:0] cmd_tag;
  logic [TAG_WIDTH-1:0] watch_tag;
  logic [TAG_WIDTH-1:0] later_tag;

  assign cmd_tag   = TAG_WIDTH'(cmd_tag_low);
  assign watch_tag = TAG_WIDTH'(watch_tag_low);
  assign later_tag = TAG_WIDTH'(later_tag_low);

  acf_jobq u_jobq (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_valid   (cmd_valid),
      .cmd_ready   (cmd_ready),
      .cmd_tag     (cmd_tag),
      .cmd_slot    (cmd_slot),
      .cmd_reads   (cmd_reads),
      .cmd_op      (cmd_op),
      .admit       (admit),
      .profile     (profile),
      .abort       (abort),
      .dispatch    (dispatch),
      .pass        (pass),
      .hard_verdict(hard_verdict),
      .enc_verdict (enc_verdict),
      .load_verdict(load_verdict),
      .soft_verdict(soft_verdict),
      .load        (load),
      .line_phase  (line_phase),
      .bit_phase   (bit_phase),
      .hard_done   (hard_done),
      .soft_done   (soft_done),
      .line_parity (line_parity),
      .acc_parity  (acc_parity),
      .bit_parity  (bit_parity),
      .state_error (state_error),
      .stale       (stale)
  );

  // Register file: free admission banks and holds, profile answer one cycle after the request
  logic [WORD_WIDTH-1:0] profile_word;

  assign admit.admission_bank = admission_bank;
  assign admit.slot_hold = slot_hold;
  assign admit.restart_limit = restart_limit;
  assign admit.contexts = contexts_value;
  assign stale.mark = slot_mark;

  always_comb begin
    profile_word = profile_cfg;
    profile_word[CFG_CODE_LSB+:CODE_WIDTH] = CODE_WIDTH'(CODE_63_45);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      profile.rsp_valid <= 1'b0;
    end else begin
      profile.rsp_valid <= profile.req_valid;
    end
  end

  assign profile.rsp_words = {{(PROFILE_WORDS - 1) {WORD_WIDTH'(0)}}, profile_word};
  assign profile.rsp_parity_ok = profile_parity_ok;

  // Abort pulses are at least two cycles apart, as APB writes are
  logic abort_previous;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_previous <= 1'b0;
    end else begin
      abort_previous <= abort.valid;
    end
  end

  assign abort.valid = rst_n && abort_request;
  assign abort.tag   = TAG_WIDTH'(abort_tag_low);

  // Shadow of each job index, from dispatch to completion handshake
  logic dispatch_take;
  logic [FLIGHT_COUNT-1:0] held;
  logic [FLIGHT_COUNT-1:0] held_handed;
  logic [FLIGHT_COUNT-1:0][FLIGHT_COUNT-1:0] held_older;
  logic [FLIGHT_COUNT-1:0][TAG_WIDTH-1:0] held_tag;
  route_e [FLIGHT_COUNT-1:0] held_route;
  logic [FLIGHT_COUNT-1:0][PASS_WIDTH-1:0] held_passes;
  logic [FLIGHT_COUNT-1:0][PASS_WIDTH-1:0] held_closed;
  logic [FLIGHT_COUNT-1:0] held_framing;
  logic [FLIGHT_COUNT-1:0] held_hard_seen;
  logic [FLIGHT_COUNT-1:0] held_hard_zero;
  logic [FLIGHT_COUNT-1:0] held_enc_seen;
  logic [FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] held_corrected;

  // Ingress: closes the passes of the oldest dispatched job that still has some open
  logic ingress_empty;
  logic ingress_full;
  logic [JOB_INDEX_WIDTH-1:0] ingress_job;
  logic ingress_pop;

  assign dispatch_take = dispatch.valid && dispatch.ready;
  assign dispatch.ready = rst_n && dispatch_go;

  assign pass.close_valid = rst_n && !ingress_empty && close_go;
  assign pass.close_job = ingress_job;
  assign pass.close_pass = held_closed[ingress_job];
  assign pass.close_last = held_closed[ingress_job] == held_passes[ingress_job] - 1'b1;
  assign pass.close_framing_error = close_error;
  assign pass.drop = 1'b0;
  assign ingress_pop = pass.close_valid && pass.close_last;

  acf_formal_fifo #(
      .WIDTH(JOB_INDEX_WIDTH),
      .DEPTH(FLIGHT_COUNT)
  ) u_ingress (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dispatch_take),
      .push_data(dispatch.job),
      .pop      (ingress_pop),
      .empty    (ingress_empty),
      .full     (ingress_full),
      .head     (ingress_job),
      .count    (),
      .ready    ()
  );

  // Verdict sources answer in the order in which pass 0 of their jobs closed
  logic first_close;
  logic hard_empty;
  logic hard_full;
  logic enc_empty;
  logic enc_full;
  logic [JOB_INDEX_WIDTH-1:0] hard_job;
  logic [JOB_INDEX_WIDTH-1:0] enc_job;

  assign first_close = pass.close_valid && pass.close_pass == '0;

  acf_formal_fifo #(
      .WIDTH(JOB_INDEX_WIDTH),
      .DEPTH(FLIGHT_COUNT)
  ) u_hard (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (first_close && held_route[ingress_job] == ROUTE_HARD),
      .push_data(ingress_job),
      .pop      (hard_verdict.valid),
      .empty    (hard_empty),
      .full     (hard_full),
      .head     (hard_job),
      .count    (),
      .ready    ()
  );

  acf_formal_fifo #(
      .WIDTH(JOB_INDEX_WIDTH),
      .DEPTH(FLIGHT_COUNT)
  ) u_enc (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (first_close && held_route[ingress_job] == ROUTE_ENC),
      .push_data(ingress_job),
      .pop      (enc_verdict.valid),
      .empty    (enc_empty),
      .full     (enc_full),
      .head     (enc_job),
      .count    (),
      .ready    ()
  );

  assign hard_verdict.valid = rst_n && !hard_empty && hard_go;
  assign hard_verdict.job = hard_job;
  assign hard_verdict.attempt = '0;
  assign hard_verdict.zero = hard_zero;
  assign hard_verdict.corrected = hard_corrected;
  assign hard_verdict.up = hard_up;
  assign enc_verdict.valid = rst_n && !enc_empty && enc_go;
  assign enc_verdict.job = enc_job;
  assign enc_verdict.attempt = '0;
  assign enc_verdict.zero = 1'b1;
  assign enc_verdict.corrected = '0;
  assign enc_verdict.up = '0;

  // Output unit: takes a record when idle or in its completion handshake, and alternates
  // between the two paths when both offer one, as acf_out does
  logic  out_busy;
  logic  out_soft;
  logic  last_soft;
  done_t out_rec;
  logic  complete_now;
  done_t complete_rec;
  logic  intake;
  logic  pick_soft;
  logic  hard_handover;
  logic  soft_handover;
  logic  handover;
  done_t handover_rec;

  assign complete_now = rst_n && out_busy && complete_go;
  assign complete_rec = complete_aborted && out_rec.owner ? aborted_record(out_rec) : out_rec;
  assign intake = rst_n && accept_go && (!out_busy || complete_now);
  assign pick_soft = soft_done.valid && (!hard_done.valid || !last_soft);
  assign hard_done.ready = intake && !pick_soft;
  assign soft_done.ready = intake && pick_soft;
  assign hard_handover = hard_done.valid && hard_done.ready;
  assign soft_handover = soft_done.valid && soft_done.ready;
  assign handover = hard_handover || soft_handover;
  assign handover_rec = pick_soft ? soft_done.rec : hard_done.rec;
  assign hard_done.complete_valid = complete_now && !out_soft;
  assign hard_done.complete_rec = complete_rec;
  assign soft_done.complete_valid = complete_now && out_soft;
  assign soft_done.complete_rec = complete_rec;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_busy  <= 1'b0;
      last_soft <= 1'b1;
    end else if (handover) begin
      out_busy  <= 1'b1;
      last_soft <= pick_soft;
    end else if (complete_now) begin
      out_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (handover) begin
      out_rec  <= handover_rec;
      out_soft <= pick_soft;
    end
  end

  // Loader: takes a request when it chooses and gives the load verdicts in request order, at
  // the earliest one cycle after the request
  logic load_take;
  logic load_empty;
  logic load_full;
  logic [JOB_INDEX_WIDTH-1:0] load_head;

  assign load.ready = SOFT && rst_n && load_go;
  assign load_take  = load.valid && load.ready;

  acf_formal_fifo #(
      .WIDTH(JOB_INDEX_WIDTH),
      .DEPTH(FLIGHT_COUNT)
  ) u_load (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (load_take),
      .push_data(load.job),
      .pop      (load_verdict.valid),
      .empty    (load_empty),
      .full     (load_full),
      .head     (load_head),
      .count    (),
      .ready    ()
  );

  logic [ATTEMPT_WIDTH-1:0] load_head_attempt;

  acf_formal_fifo #(
      .WIDTH(ATTEMPT_WIDTH),
      .DEPTH(FLIGHT_COUNT)
  ) u_load_attempt (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (load_take),
      .push_data(load.attempt),
      .pop      (load_verdict.valid),
      .empty    (),
      .full     (),
      .head     (load_head_attempt),
      .count    (),
      .ready    ()
  );

  assign load_verdict.valid = SOFT && rst_n && !load_empty && load_verdict_go;
  assign load_verdict.job = load_head;
  assign load_verdict.attempt = load_head_attempt;
  assign load_verdict.zero = load_zero;
  assign load_verdict.corrected = load_corrected;
  assign load_verdict.up = load_up;

  // Ring controller, one per unit
  logic line_taken;
  logic line_refused;
  logic line_ring_full;
  logic bit_taken;
  logic bit_refused;
  logic bit_ring_full;

  acf_formal_ring #(
      .GROUPS    (GROUPS),
      .DONE_DELAY(DONE_DELAY)
  ) u_line_ring (
      .clk    (clk),
      .rst_n  (rst_n),
      .enable (SOFT),
      .done_go(line_done_go),
      .phase  (line_phase),
      .taken  (line_taken),
      .refused(line_refused),
      .full   (line_ring_full)
  );

  acf_formal_ring #(
      .GROUPS    (GROUPS),
      .DONE_DELAY(DONE_DELAY)
  ) u_bit_ring (
      .clk    (clk),
      .rst_n  (rst_n),
      .enable (SOFT),
      .done_go(bit_done_go),
      .phase  (bit_phase),
      .taken  (bit_taken),
      .refused(bit_refused),
      .full   (bit_ring_full)
  );

  // Iterative remainder engine: one verdict per bit phase, in start order, VERDICT_DELAY cycles
  // after the start at the earliest. The verdict may come before or after the phase is done.
  logic bit_push;
  logic bit_empty;
  logic bit_full;
  logic bit_verdict_ready;
  logic [JOB_INDEX_WIDTH-1:0] bit_head;
  logic [$clog2(FLIGHT_COUNT):0] bit_count;

  assign bit_push = bit_phase.start;

  acf_formal_fifo #(
      .WIDTH  (JOB_INDEX_WIDTH),
      .DEPTH  (FLIGHT_COUNT),
      .MIN_AGE(VERDICT_DELAY)
  ) u_bit (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (bit_push),
      .push_data(bit_phase.job),
      .pop      (soft_verdict.valid),
      .empty    (bit_empty),
      .full     (bit_full),
      .head     (bit_head),
      .count    (bit_count),
      .ready    (bit_verdict_ready)
  );

  // The attempt and context of each bit phase travel beside its job index
  logic [ATTEMPT_WIDTH-1:0] bit_head_attempt;
  logic [CONTEXT_WIDTH-1:0] bit_head_context;

  acf_formal_fifo #(
      .WIDTH(ATTEMPT_WIDTH + CONTEXT_WIDTH),
      .DEPTH(FLIGHT_COUNT)
  ) u_bit_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (bit_push),
      .push_data({bit_phase.attempt, bit_phase.context_id}),
      .pop      (soft_verdict.valid),
      .empty    (),
      .full     (),
      .head     ({bit_head_attempt, bit_head_context}),
      .count    (),
      .ready    ()
  );

  assign soft_verdict.valid = SOFT && rst_n && bit_verdict_ready && soft_go;
  assign soft_verdict.job = bit_head;
  assign soft_verdict.attempt = bit_head_attempt;
  assign soft_verdict.zero = soft_zero;
  assign soft_verdict.corrected = soft_corrected;
  assign soft_verdict.up = soft_up;

  // Parity checking units, quiet without FLAGS. Each names a context, job and attempt, which the
  // parity task holds to the phases that ran.
  assign line_parity.valid = FLAGS && SOFT && rst_n && line_flag_go;
  assign line_parity.context_id = line_flag_context;
  assign line_parity.job = line_flag_job;
  assign line_parity.attempt = line_flag_attempt;
  assign line_parity.store = line_flag_llr ? STORE_LLR : STORE_CHAN;
  assign line_parity.bit_phase = 1'b0;
  assign acc_parity.valid = FLAGS && SOFT && rst_n && acc_flag_go;
  assign acc_parity.context_id = acc_flag_context;
  assign acc_parity.job = acc_flag_job;
  assign acc_parity.attempt = acc_flag_attempt;
  assign acc_parity.store = STORE_BUNDLE;
  assign acc_parity.bit_phase = 1'b0;
  assign bit_parity.valid = FLAGS && SOFT && rst_n && bit_flag_go;
  assign bit_parity.context_id = bit_flag_context;
  assign bit_parity.job = bit_flag_job;
  assign bit_parity.attempt = bit_flag_attempt;
  assign bit_parity.store = bit_flag_total ? STORE_BUNDLE : STORE_MSG;
  assign bit_parity.bit_phase = 1'b1;

  // Phases in flight per context, from start to done, and the job and attempt of each
  logic [CONTEXT_COUNT-1:0]                      line_flight;
  logic [CONTEXT_COUNT-1:0]                      bit_flight;
  logic [CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] flight_job;
  logic [CONTEXT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] flight_attempt;
  logic [CONTEXT_COUNT-1:0]                      flight_channel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_flight <= '0;
      bit_flight  <= '0;
    end else begin
      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        if (line_phase.done && line_phase.done_context == CONTEXT_WIDTH'(index)) begin
          line_flight[index] <= 1'b0;
        end
        if (bit_phase.done && bit_phase.done_context == CONTEXT_WIDTH'(index)) begin
          bit_flight[index] <= 1'b0;
        end
        if (line_phase.start && line_phase.context_id == CONTEXT_WIDTH'(index)) begin
          line_flight[index] <= 1'b1;
        end
        if (bit_phase.start && bit_phase.context_id == CONTEXT_WIDTH'(index)) begin
          bit_flight[index] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (line_phase.start) begin
      flight_job[line_phase.context_id] <= line_phase.job;
      flight_attempt[line_phase.context_id] <= line_phase.attempt;
      flight_channel[line_phase.context_id] <= line_phase.from_channel;
    end
    if (bit_phase.start) begin
      flight_job[bit_phase.context_id] <= bit_phase.job;
      flight_attempt[bit_phase.context_id] <= bit_phase.attempt;
      flight_channel[bit_phase.context_id] <= 1'b0;
    end
  end

  // Job index shadow
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      held_handed <= '0;
    end else begin
      if (complete_now && complete_rec.bound) begin
        held[complete_rec.job] <= 1'b0;
      end
      if (handover && handover_rec.bound) begin
        held_handed[handover_rec.job] <= 1'b1;
      end
      if (dispatch_take) begin
        held[dispatch.job] <= 1'b1;
        held_handed[dispatch.job] <= 1'b0;
        for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
          held_older[job][dispatch.job] <= held[job];
          held_older[dispatch.job][job] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pass.close_valid) begin
      held_closed[pass.close_job] <= held_closed[pass.close_job] + 1'b1;
      if (pass.close_framing_error) begin
        held_framing[pass.close_job] <= 1'b1;
      end
    end
    if (hard_verdict.valid) begin
      held_hard_seen[hard_verdict.job] <= 1'b1;
      held_hard_zero[hard_verdict.job] <= hard_verdict.zero;
      held_corrected[hard_verdict.job] <= hard_verdict.corrected;
    end
    if (enc_verdict.valid) begin
      held_enc_seen[enc_verdict.job] <= 1'b1;
    end
    if (dispatch_take) begin
      held_tag[dispatch.job] <= dispatch.tag;
      held_route[dispatch.job] <= dispatch.route;
      held_passes[dispatch.job] <= dispatch.pass_count;
      held_closed[dispatch.job] <= '0;
      held_framing[dispatch.job] <= 1'b0;
      held_hard_seen[dispatch.job] <= 1'b0;
      held_enc_seen[dispatch.job] <= 1'b0;
    end
  end

  // Watched tags. The later tag is flagged when it is admitted while the watched tag is live,
  // and it must then be handed over and completed after the watched one.
  logic watch_admit;
  logic watch_handover;
  logic watch_complete;
  logic later_admit;
  logic later_handover;
  logic later_complete;
  logic watch_live;
  logic watch_handed;
  logic watch_dispatched;
  logic later_behind_handover;
  logic later_behind_complete;
  logic [TAG_SPAN-1:0] watch_tag_previous;
  logic [TAG_SPAN-1:0] later_tag_previous;

  assign watch_admit = admit.admit_valid && cmd_tag == watch_tag;
  assign watch_handover = handover && handover_rec.owner && handover_rec.tag == watch_tag;
  assign watch_complete = complete_now && complete_rec.owner && complete_rec.tag == watch_tag;
  assign later_admit = admit.admit_valid && cmd_tag == later_tag;
  assign later_handover = handover && handover_rec.owner && handover_rec.tag == later_tag;
  assign later_complete = complete_now && complete_rec.owner && complete_rec.tag == later_tag;

  always_ff @(posedge clk) begin
    watch_tag_previous <= watch_tag_low;
    later_tag_previous <= later_tag_low;
    if (!rst_n) begin
      watch_live <= 1'b0;
      watch_handed <= 1'b0;
      watch_dispatched <= 1'b0;
      later_behind_handover <= 1'b0;
      later_behind_complete <= 1'b0;
    end else begin
      if (watch_complete) begin
        watch_live <= 1'b0;
        watch_handed <= 1'b0;
        watch_dispatched <= 1'b0;
        later_behind_complete <= 1'b0;
      end
      if (watch_handover) begin
        watch_handed <= 1'b1;
        later_behind_handover <= 1'b0;
      end
      if (dispatch_take && dispatch.tag == watch_tag) begin
        watch_dispatched <= 1'b1;
      end
      if (watch_admit) begin
        watch_live <= 1'b1;
      end
      if (later_admit) begin
        later_behind_handover <= watch_live && !watch_handed && !watch_handover;
        later_behind_complete <= watch_live && !watch_complete;
      end
    end
  end

  // Offers of the unit, one cycle back
  typedef struct packed {
    logic [JOB_INDEX_WIDTH-1:0] job;
    logic [TAG_WIDTH-1:0]       tag;
    logic [PASS_WIDTH-1:0]      pass_count;
    op_e                        op;
    route_e                     route;
    code_e                      code;
    logic [POS_WIDTH-1:0]       shortening;
  } offer_t;

  logic   dispatch_waiting;
  offer_t dispatch_payload;
  offer_t dispatch_payload_previous;
  logic   record_waiting;
  logic   record_abort_previous;
  done_t  record_previous;

  assign dispatch_payload = {
    dispatch.job,
    dispatch.tag,
    dispatch.pass_count,
    dispatch.op,
    dispatch.route,
    dispatch.code,
    dispatch.shortening
  };

  always_ff @(posedge clk) begin
    dispatch_waiting <= rst_n && dispatch.valid && !dispatch.ready;
    dispatch_payload_previous <= dispatch_payload;
    record_waiting <= rst_n && hard_done.valid && !hard_done.ready;
    record_abort_previous <= abort.valid && hard_done.rec.owner && hard_done.rec.tag == abort.tag;
    record_previous <= stale_marked(hard_done.rec, slot_mark);
  end

  // Environment rules
  logic cmd_waiting;
  logic [TAG_SPAN+SLOT_WIDTH+READS_WIDTH+OP_WIDTH-1:0] cmd_payload;
  logic [TAG_SPAN+SLOT_WIDTH+READS_WIDTH+OP_WIDTH-1:0] cmd_payload_previous;

  assign cmd_payload = {cmd_tag_low, cmd_slot, cmd_reads, cmd_op};

  always_ff @(posedge clk) begin
    cmd_waiting <= rst_n && cmd_valid && !cmd_ready;
    cmd_payload_previous <= cmd_payload;
  end

  always_comb begin
    if (started) begin
      assume (watch_tag_low == watch_tag_previous);
      assume (later_tag_low == later_tag_previous);
    end
    assume (watch_tag_low != later_tag_low);
    if (cmd_waiting) begin
      assume (cmd_valid && cmd_payload == cmd_payload_previous);
    end
    assume (32'(profile_cfg[CFG_SHORTEN_LSB+:POS_WIDTH]) < code_k(CODE_63_45));
    if (!SOFT) begin
      assume (!profile_cfg[CFG_POLICY_LSB+POLICY_SOFT1] &&
              !profile_cfg[CFG_POLICY_LSB+POLICY_SOFT3]);
    end
    assume (profile_cfg[CFG_KMAX_LSB+:ITER_WIDTH] != '0 &&
            profile_cfg[CFG_KMAX_LSB+:ITER_WIDTH] <= ITER_WIDTH'(MAX_ITERATIONS));
    assume (contexts_value >= CONTEXTS_MIN && 32'(contexts_value) <= CONTEXT_COUNT);
    if (abort_previous) begin
      assume (!abort_request);
    end
  end

  // Invariants that make the properties inductive. They tie every place a job can be in (the
  // pending queue, a job index, the completion order, the output register and the output unit)
  // to the shadows above, so that each owned tag and each busy job index is held exactly once.
  localparam int unsigned TAG_SPACE = 2 ** TAG_SPAN;
  localparam int unsigned PLACE_WIDTH = 5;
  localparam int unsigned RANK_WIDTH = 5;
  localparam logic [RANK_WIDTH-1:0] ORDER_RANK = 2;
  localparam logic [RANK_WIDTH-1:0] PENDING_RANK = ORDER_RANK + RANK_WIDTH'(ORDER_DEPTH);

  function automatic logic plan_matches(logic encode, plan_t plan);
    if (encode) begin
      return !plan.no_stage && plan.route == (plan.profile_error ? ROUTE_SINK : ROUTE_ENC);
    end
    return plan.route != ROUTE_ENC &&
        (plan.route == ROUTE_SINK) == (plan.profile_error || plan.no_stage);
  endfunction

  logic [PENDING_DEPTH-1:0] pending_occupied;
  pending_t pending_entries[PENDING_DEPTH];
  logic [PENDING_INDEX_WIDTH-1:0] pending_read;
  logic [PENDING_INDEX_WIDTH-1:0] pending_write;
  logic [PENDING_INDEX_WIDTH:0] pending_count;
  logic [PENDING_DEPTH-1:0] pending_valid;
  order_t order_entries[ORDER_DEPTH];
  logic [ORDER_INDEX_WIDTH-1:0] order_read;
  logic [ORDER_INDEX_WIDTH-1:0] order_write;
  logic [ORDER_INDEX_WIDTH:0] order_count;
  logic [ORDER_DEPTH-1:0] order_valid;
  logic [ORDER_DEPTH-1:0] order_dropped;
  logic [JOB_INDEX_WIDTH-1:0] soft_entries[FLIGHT_COUNT];
  logic [SOFT_POINTER_WIDTH-1:0] soft_read;
  logic [SOFT_POINTER_WIDTH-1:0] soft_fill;
  logic [TAG_COUNT-1:0] tag_live;
  logic [FLIGHT_COUNT-1:0] job_busy;
  logic [FLIGHT_COUNT-1:0] job_closed;
  logic [FLIGHT_COUNT-1:0] job_verdict_seen;
  job_info_t [FLIGHT_COUNT-1:0] job_info;
  job_result_t [FLIGHT_COUNT-1:0] job_result;
  logic [FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] job_corrected;
  logic done_valid;
  done_t done_rec;
  logic head_valid;
  pending_t head_entry;

  assign pending_occupied = u_jobq.u_pending.occupied;
  assign pending_entries = u_jobq.u_pending.entries;
  assign pending_read = u_jobq.u_pending.read_index;
  assign pending_write = u_jobq.u_pending.write_index;
  assign pending_count = u_jobq.u_pending.pending_count;
  assign order_entries = u_jobq.u_order.entries;
  assign order_read = u_jobq.u_order.read_index;
  assign order_write = u_jobq.u_order.write_index;
  assign order_count = u_jobq.u_order.order_count;
  assign tag_live = u_jobq.tag_live;
  assign job_busy = u_jobq.u_table.job_busy;
  assign job_closed = u_jobq.u_table.job_closed;
  assign job_verdict_seen = u_jobq.u_table.job_verdict_seen;
  assign job_info = u_jobq.u_table.job_info;
  assign job_result = u_jobq.u_table.job_result;
  assign job_corrected = u_jobq.u_table.job_corrected;
  assign order_dropped = u_jobq.u_order.dropped;
  assign soft_entries = u_jobq.u_soft.u_order.entries;
  assign soft_read = u_jobq.u_soft.u_order.read_pointer;
  assign soft_fill = u_jobq.u_soft.u_order.write_pointer - soft_read;
  assign done_valid = hard_done.valid;
  assign done_rec = hard_done.rec;
  assign head_valid = u_jobq.head_valid;
  assign head_entry = u_jobq.head_entry;

  // Where each job index and each owned tag is held
  logic [FLIGHT_COUNT-1:0][PLACE_WIDTH-1:0] index_places;
  logic [FLIGHT_COUNT-1:0] index_out;
  logic [FLIGHT_COUNT-1:0][PLACE_WIDTH-1:0] ingress_places;
  logic [FLIGHT_COUNT-1:0][PLACE_WIDTH-1:0] hard_places;
  logic [FLIGHT_COUNT-1:0][PLACE_WIDTH-1:0] enc_places;
  logic [TAG_SPACE-1:0][PLACE_WIDTH-1:0] tag_places;
  logic tags_in_range;
  logic watch_held;
  logic [RANK_WIDTH-1:0] watch_rank;
  logic [RANK_WIDTH-1:0] later_rank;

  always_comb begin
    for (int unsigned index = 0; index < PENDING_DEPTH; index++) begin
      pending_valid[index] = PENDING_INDEX_WIDTH'(index - pending_read) < pending_count;
    end
    for (int unsigned index = 0; index < ORDER_DEPTH; index++) begin
      order_valid[index] = ORDER_INDEX_WIDTH'(index - order_read) < order_count;
    end

    index_places = '0;
    index_out = '0;
    ingress_places = '0;
    hard_places = '0;
    enc_places = '0;
    tag_places = '0;
    tags_in_range = tag_live[TAG_COUNT-1:TAG_SPACE] == '0;
    watch_rank = '0;
    later_rank = '0;

    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      for (int unsigned index = 0; index < ORDER_DEPTH; index++) begin
        if (order_valid[index] && order_entries[index].bound && !order_dropped[index] &&
            order_entries[index].job == JOB_INDEX_WIDTH'(job)) begin
          index_places[job] = index_places[job] + 1'b1;
        end
      end
      for (int unsigned index = 0; index < FLIGHT_COUNT; index++) begin
        if (SOFT_POINTER_WIDTH'(index) < soft_fill &&
            soft_entries[JOB_INDEX_WIDTH'(soft_read + index)] == JOB_INDEX_WIDTH'(job)) begin
          index_places[job] = index_places[job] + 1'b1;
        end
      end
      if (soft_done.valid && soft_done.rec.job == JOB_INDEX_WIDTH'(job)) begin
        index_places[job] = index_places[job] + 1'b1;
      end
      if (done_valid && done_rec.bound && done_rec.job == JOB_INDEX_WIDTH'(job)) begin
        index_places[job] = index_places[job] + 1'b1;
      end
      index_out[job] = out_busy && out_rec.bound && out_rec.job == JOB_INDEX_WIDTH'(job);
      if (index_out[job]) begin
        index_places[job] = index_places[job] + 1'b1;
      end
      for (int unsigned index = 0; index < FLIGHT_COUNT; index++) begin
        if (JOB_INDEX_WIDTH'(index - u_ingress.read_index) < u_ingress.count &&
            u_ingress.entries[index] == JOB_INDEX_WIDTH'(job)) begin
          ingress_places[job] = ingress_places[job] + 1'b1;
        end
        if (JOB_INDEX_WIDTH'(index - u_hard.read_index) < u_hard.count &&
            u_hard.entries[index] == JOB_INDEX_WIDTH'(job)) begin
          hard_places[job] = hard_places[job] + 1'b1;
        end
        if (JOB_INDEX_WIDTH'(index - u_enc.read_index) < u_enc.count &&
            u_enc.entries[index] == JOB_INDEX_WIDTH'(job)) begin
          enc_places[job] = enc_places[job] + 1'b1;
        end
      end
    end

    for (int unsigned index = 0; index < PENDING_DEPTH; index++) begin
      if (pending_valid[index]) begin
        tags_in_range = tags_in_range && pending_entries[index].tag < TAG_WIDTH'(TAG_SPACE);
        if (!pending_entries[index].invalid) begin
          for (int unsigned tag = 0; tag < TAG_SPACE; tag++) begin
            if (pending_entries[index].tag == TAG_WIDTH'(tag)) begin
              tag_places[tag] = tag_places[tag] + 1'b1;
            end
          end
          if (pending_entries[index].tag == watch_tag) begin
            watch_rank = PENDING_RANK + RANK_WIDTH'(PENDING_INDEX_WIDTH'(index - pending_read));
          end
          if (pending_entries[index].tag == later_tag) begin
            later_rank = PENDING_RANK + RANK_WIDTH'(PENDING_INDEX_WIDTH'(index - pending_read));
          end
        end
      end
    end
    watch_held = 1'b0;
    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      if (held[job]) begin
        watch_held = watch_held || held_tag[job] == watch_tag;
        tags_in_range = tags_in_range && held_tag[job] < TAG_WIDTH'(TAG_SPACE);
        for (int unsigned tag = 0; tag < TAG_SPACE; tag++) begin
          if (held_tag[job] == TAG_WIDTH'(tag)) begin
            tag_places[tag] = tag_places[tag] + 1'b1;
          end
        end
      end
    end

    for (int unsigned index = 0; index < ORDER_DEPTH; index++) begin
      if (order_valid[index] && order_entries[index].bound) begin
        if (held_tag[order_entries[index].job] == watch_tag) begin
          watch_rank = ORDER_RANK + RANK_WIDTH'(ORDER_INDEX_WIDTH'(index - order_read));
        end
        if (held_tag[order_entries[index].job] == later_tag) begin
          later_rank = ORDER_RANK + RANK_WIDTH'(ORDER_INDEX_WIDTH'(index - order_read));
        end
      end
    end
    if (done_valid && done_rec.owner && done_rec.tag == watch_tag) begin
      watch_rank = 1;
    end
    if (done_valid && done_rec.owner && done_rec.tag == later_tag) begin
      later_rank = 1;
    end
  end

  // Without SOFT: soft side empty, and the hard order never drops an entry
  logic soft_empty;

  always_comb begin
    soft_empty = u_jobq.soft_count == '0 && !u_jobq.soft_done_valid &&
        !u_jobq.u_soft.read_pending && !u_jobq.load_valid && !line_phase.start &&
        !bit_phase.start && !u_jobq.u_soft.line_launch && !u_jobq.u_soft.bit_launch &&
        u_jobq.u_soft.context_bound == '0 && u_jobq.u_soft.context_busy == '0 &&
        u_jobq.u_soft.ring_state == RING_FREE && u_jobq.u_order.dropped == '0 &&
        u_jobq.u_soft.u_order.start_pointer == u_jobq.u_soft.u_order.write_pointer &&
        u_jobq.u_soft.u_order.load_pointer == u_jobq.u_soft.u_order.write_pointer &&
        (!out_busy || !out_soft);
    soft_empty = soft_empty && (!u_jobq.u_dispatch.stage_valid ||
        (!u_jobq.u_dispatch.stage_plan.soft_next && u_jobq.u_dispatch.stage_plan.route != ROUTE_SOFT));
    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      soft_empty = soft_empty && (!held[job] ||
          (!job_result[job].soft_path && !job_info[job].plan.soft_next &&
           job_info[job].plan.route != ROUTE_SOFT));
    end
  end

  a_soft_empty :
  assert property (@(posedge clk) !rst_n || SOFT || soft_empty);

  // Queue shapes
  a_pending_shape :
  assert property (@(posedge clk) !rst_n ||
      (pending_count <= (PENDING_INDEX_WIDTH + 1)'(PENDING_DEPTH) &&
      pending_write == pending_read + pending_count[PENDING_INDEX_WIDTH-1:0] &&
      pending_occupied == pending_valid));
  a_order_shape :
  assert property (@(posedge clk) !rst_n ||
      (order_count <= (ORDER_INDEX_WIDTH + 1)'(ORDER_DEPTH) &&
      order_write == order_read + order_count[ORDER_INDEX_WIDTH-1:0]));

  // Tags: each owned tag is held by exactly one bound job
  a_tag_places :
  assert property (@(posedge clk) !rst_n || tags_in_range);
  for (genvar tag = 0; tag < TAG_SPACE; tag++) begin : g_tag
    a_tag_owned :
    assert property (@(posedge clk) !rst_n || tag_places[tag] == PLACE_WIDTH'(tag_live[tag]));
  end

  // Waiting list at the ingress port: the offered job is in it, and every owned tag is named once,
  // by a waiting job or by a job from its dispatch to its completion handshake
  logic offer_waiting;
  logic waiting_owned;
  logic [TAG_SPACE-1:0][PLACE_WIDTH-1:0] waiting_places;

  always_comb begin
    offer_waiting = 1'b0;
    waiting_owned = 1'b1;
    waiting_places = '0;
    for (int unsigned index = 0; index < PENDING_DEPTH; index++) begin
      if (dispatch.waiting_valid[index]) begin
        offer_waiting = offer_waiting || (dispatch.waiting_tag[index] == dispatch.tag &&
            dispatch.waiting_last_pass[index] == dispatch.pass_count - 1'b1);
        waiting_owned = waiting_owned && dispatch.waiting_tag[index] < TAG_WIDTH'(TAG_SPACE);
        for (int unsigned tag = 0; tag < TAG_SPACE; tag++) begin
          if (dispatch.waiting_tag[index] == TAG_WIDTH'(tag)) begin
            waiting_places[tag] = waiting_places[tag] + 1'b1;
          end
        end
      end
    end
    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      for (int unsigned tag = 0; tag < TAG_SPACE; tag++) begin
        if (held[job] && held_tag[job] == TAG_WIDTH'(tag)) begin
          waiting_places[tag] = waiting_places[tag] + 1'b1;
        end
      end
    end
    for (int unsigned tag = 0; tag < TAG_SPACE; tag++) begin
      waiting_owned = waiting_owned && waiting_places[tag] == PLACE_WIDTH'(tag_live[tag]);
    end
  end

  a_dispatch_waiting :
  assert property (@(posedge clk) !rst_n || !dispatch.valid || offer_waiting);
  a_waiting_owned :
  assert property (@(posedge clk) !rst_n || waiting_owned);

  // Dispatch stage
  logic stage_matches;

  assign stage_matches = plan_matches(head_entry.encode, u_jobq.u_dispatch.stage_plan);

  a_stage_head :
  assert property (@(posedge clk) !rst_n || !u_jobq.u_dispatch.stage_valid ||
      (head_valid && !head_entry.invalid && stage_matches));
  a_response_head :
  assert property (@(posedge clk) !rst_n || !profile.rsp_valid || u_jobq.u_soft.read_pending ||
      u_jobq.u_soft.restart_read_pending || (head_valid && !head_entry.invalid));
  a_response_owner :
  assert property (@(posedge clk) !rst_n || !u_jobq.dispatch_rsp_expected ||
      (profile.rsp_valid && !u_jobq.u_soft.read_pending && !u_jobq.u_soft.restart_read_pending &&
       head_valid && !head_entry.invalid));
  a_offer_held :
  assert property (@(posedge clk) !rst_n || !u_jobq.u_dispatch.offer_hold ||
      (u_jobq.u_dispatch.stage_valid && !job_busy[u_jobq.u_dispatch.offer_job] &&
       !u_jobq.order_full));

  // Job indices against their shadows
  logic [FLIGHT_COUNT-1:0] finished;

  always_comb begin
    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      finished[job] = held_closed[job] == held_passes[job] &&
          (held_route[job] != ROUTE_HARD || held_hard_seen[job]) &&
          (held_route[job] != ROUTE_ENC || held_enc_seen[job]);
    end
  end

  a_busy_shadow :
  assert property (@(posedge clk) !rst_n || job_busy == held);
  for (genvar job = 0; job < FLIGHT_COUNT; job++) begin : g_job
    logic passes_open;
    logic hard_due;
    logic enc_due;

    assign passes_open = held_closed[job] != held_passes[job];
    assign hard_due = held_route[job] == ROUTE_HARD && held_closed[job] != '0 &&
        !held_hard_seen[job];
    assign enc_due = held_route[job] == ROUTE_ENC && held_closed[job] != '0 && !held_enc_seen[job];

    a_job_fields :
    assert property (@(posedge clk) !rst_n || !held[job] ||
        (job_info[job].tag == held_tag[job] && job_info[job].plan.route == held_route[job] &&
         plan_matches(
        job_info[job].encode, job_info[job].plan
    ) && held_passes[job] != '0 && held_closed[job] <= held_passes[job] &&
        job_closed[job] == !passes_open && job_result[job].framing_error == held_framing[job]));
    a_job_verdict :
    assert property (@(posedge clk) !rst_n || !held[job] ||
        (job_verdict_seen[job] == (held_hard_seen[job] || held_enc_seen[job]) &&
         (job_verdict_seen[job] || !job_result[job].verdict_zero) &&
         (held_closed[job] != '0 || !job_verdict_seen[job]) &&
         (!held_hard_seen[job] || (held_route[job] == ROUTE_HARD &&
          job_result[job].verdict_zero == held_hard_zero[job] &&
          job_corrected[job] == held_corrected[job])) &&
         (!held_enc_seen[job] || (held_route[job] == ROUTE_ENC && job_result[job].verdict_zero))));
    a_job_places :
    assert property (@(posedge clk) !rst_n || (index_places[job] == PLACE_WIDTH'(held[job]) &&
        ingress_places[job] == PLACE_WIDTH'(held[job] && passes_open) &&
        hard_places[job] == PLACE_WIDTH'(held[job] && hard_due) &&
        enc_places[job] == PLACE_WIDTH'(held[job] && enc_due) &&
        (!held[job] || held_handed[job] == index_out[job])));
  end

  // Dispatch order: every queue of the models and of the unit keeps it, and a job has no pass
  // closed while an older one still has passes open
  logic [FLIGHT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] ingress_queue;
  logic [FLIGHT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] hard_queue;
  logic [FLIGHT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] enc_queue;
  logic [ORDER_DEPTH-1:0] order_queue_bound;
  logic [ORDER_DEPTH-1:0][JOB_INDEX_WIDTH-1:0] order_queue_job;
  logic order_kept;

  always_comb begin
    for (int unsigned place = 0; place < FLIGHT_COUNT; place++) begin
      ingress_queue[place] = u_ingress.entries[JOB_INDEX_WIDTH'(u_ingress.read_index+place)];
      hard_queue[place] = u_hard.entries[JOB_INDEX_WIDTH'(u_hard.read_index+place)];
      enc_queue[place] = u_enc.entries[JOB_INDEX_WIDTH'(u_enc.read_index+place)];
    end
    for (int unsigned place = 0; place < ORDER_DEPTH; place++) begin
      order_queue_bound[place] = place < order_count &&
          order_entries[ORDER_INDEX_WIDTH'(order_read + place)].bound &&
          !order_dropped[ORDER_INDEX_WIDTH'(order_read + place)];
      order_queue_job[place] = order_entries[ORDER_INDEX_WIDTH'(order_read+place)].job;
    end

    order_kept = 1'b1;
    for (int unsigned first = 0; first < FLIGHT_COUNT; first++) begin
      for (int unsigned second = 0; second < FLIGHT_COUNT; second++) begin
        if (held[first] && held[second] && first != second) begin
          order_kept = order_kept && held_older[first][second] != held_older[second][first];
          if (held_older[first][second] && held_closed[first] != held_passes[first]) begin
            order_kept = order_kept && held_closed[second] == '0;
          end
        end
      end
    end
    for (int unsigned ahead = 0; ahead < FLIGHT_COUNT; ahead++) begin
      for (int unsigned behind = ahead + 1; behind < FLIGHT_COUNT; behind++) begin
        if (behind < u_ingress.count) begin
          order_kept = order_kept && held_older[ingress_queue[ahead]][ingress_queue[behind]];
        end
        if (behind < u_hard.count) begin
          order_kept = order_kept && held_older[hard_queue[ahead]][hard_queue[behind]];
        end
        if (behind < u_enc.count) begin
          order_kept = order_kept && held_older[enc_queue[ahead]][enc_queue[behind]];
        end
      end
    end
    for (int unsigned behind = 0; behind < ORDER_DEPTH; behind++) begin
      if (order_queue_bound[behind]) begin
        for (int unsigned ahead = 0; ahead < behind; ahead++) begin
          if (order_queue_bound[ahead]) begin
            order_kept = order_kept && held_older[order_queue_job[ahead]][order_queue_job[behind]];
          end
        end
        if (done_valid && done_rec.bound) begin
          order_kept = order_kept && held_older[done_rec.job][order_queue_job[behind]];
        end
        if (out_busy && out_rec.bound && !out_soft) begin
          order_kept = order_kept && held_older[out_rec.job][order_queue_job[behind]];
        end
      end
    end
    if (out_busy && out_rec.bound && !out_soft && done_valid && done_rec.bound) begin
      order_kept = order_kept && held_older[out_rec.job][done_rec.job];
    end
  end

  a_order_kept :
  assert property (@(posedge clk) !rst_n || order_kept);

  // Records in the output register and the output unit
  a_done_record :
  assert property (@(posedge clk) !rst_n || !(done_valid && done_rec.bound) ||
      (done_rec.tag == held_tag[done_rec.job] && finished[done_rec.job]));
  a_out_record :
  assert property (@(posedge clk) !rst_n || !out_busy ||
      (out_rec.owner == out_rec.bound &&
       (!out_rec.bound || (out_rec.tag == held_tag[out_rec.job] && finished[out_rec.job]))));

  // Watched tags
  a_watch_shadow :
  assert property (@(posedge clk) !rst_n || (watch_live == tag_live[watch_tag] &&
      watch_handed == (out_busy && out_rec.owner && out_rec.tag == watch_tag) &&
      watch_dispatched == watch_held));
  a_order_ranks :
  assert property (@(posedge clk) !rst_n || SOFT ||
      ((!later_behind_handover || (watch_live && !watch_handed && tag_live[later_tag] &&
        watch_rank < later_rank)) &&
       (!later_behind_complete || (watch_live && tag_live[later_tag] &&
        watch_rank < later_rank))));

  // Admission and ownership
  a_tag_single :
  assert property (@(posedge clk) !rst_n || !(watch_admit && watch_live));
  a_record_owner :
  assert property (@(posedge clk) !rst_n || !hard_done.valid ||
      hard_done.rec.owner == hard_done.rec.bound);
  a_dispatch_owner :
  assert property (@(posedge clk) !rst_n || !(dispatch.valid && dispatch.tag == watch_tag) ||
      (watch_live && !watch_dispatched));

  // Exactly one hand-over and one completion per admission
  a_handover_once :
  assert property (@(posedge clk) !rst_n || !watch_handover || (watch_live && !watch_handed));
  a_complete_once :
  assert property (@(posedge clk) !rst_n || !watch_complete || (watch_live && watch_handed));

  // Job indices
  a_index_free :
  assert property (@(posedge clk) !rst_n || !dispatch_take || !held[dispatch.job]);
  a_record_index :
  assert property (@(posedge clk) !rst_n || !(hard_done.valid && hard_done.rec.bound) ||
      (held[hard_done.rec.job] && !held_handed[hard_done.rec.job] &&
       held_tag[hard_done.rec.job] == hard_done.rec.tag &&
       held_closed[hard_done.rec.job] == held_passes[hard_done.rec.job]));

  // Hard path order
  a_order_handover :
  assert property (@(posedge clk) !rst_n || SOFT || !later_handover || !later_behind_handover);
  a_order_complete :
  assert property (@(posedge clk) !rst_n || SOFT || !later_complete || !later_behind_complete);

  // An OK record needs a zero verdict of its own job
  done_t offered;
  logic  ok_hard;
  logic  ok_encode;
  logic  record_held;
  done_t record_aborted;

  assign offered = hard_done.rec;
  assign ok_hard = offered.source == SOURCE_HARD_STAGING && held_route[offered.job] == ROUTE_HARD &&
      held_hard_seen[offered.job] && held_hard_zero[offered.job] &&
      offered.corrected == held_corrected[offered.job];
  assign ok_encode = offered.source == SOURCE_ENC_STAGING && held_route[offered.job] == ROUTE_ENC &&
      held_enc_seen[offered.job];
  assign record_aborted = aborted_record(record_previous);
  assign record_held = offered == record_previous ||
      (record_abort_previous && offered == record_aborted);

  a_ok_verdict :
  assert property (@(posedge clk) !rst_n || !(hard_done.valid && offered.status == STATUS_OK) ||
      (offered.bound && !held_framing[offered.job] && (ok_hard || ok_encode)));

  // Offers hold still until taken, except that an abort may turn a waiting record into ABORTED and an
  // offset write of its slot may mark it stale
  a_dispatch_stable :
  assert property (@(posedge clk) !rst_n || !dispatch_waiting ||
      (dispatch.valid && dispatch_payload == dispatch_payload_previous));
  a_record_stable :
  assert property (@(posedge clk) !rst_n || !record_waiting || (hard_done.valid && record_held));

  // The models never overflow, so the unit never has more than four jobs in flight
  a_ingress_room :
  assert property (@(posedge clk) !rst_n || !(dispatch_take && ingress_full));
  a_verdict_room :
  assert property (@(posedge clk) !rst_n || !(first_close && (hard_full || enc_full)));

  // Progress
  if (PROGRESS) begin : g_progress
    logic [FAIR_WIDTH-1:0] dispatch_wait;
    logic [FAIR_WIDTH-1:0] close_wait;
    logic [FAIR_WIDTH-1:0] hard_wait;
    logic [FAIR_WIDTH-1:0] enc_wait;
    logic [FAIR_WIDTH-1:0] accept_wait;
    logic [FAIR_WIDTH-1:0] complete_wait;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        dispatch_wait <= '0;
        close_wait <= '0;
        hard_wait <= '0;
        enc_wait <= '0;
        accept_wait <= '0;
        complete_wait <= '0;
      end else begin
        dispatch_wait <= dispatch.valid && !dispatch.ready ? dispatch_wait + 1'b1 : '0;
        close_wait <= !ingress_empty && !close_go ? close_wait + 1'b1 : '0;
        hard_wait <= !hard_empty && !hard_go ? hard_wait + 1'b1 : '0;
        enc_wait <= !enc_empty && !enc_go ? enc_wait + 1'b1 : '0;
        accept_wait <= (hard_done.valid || soft_done.valid) && (!out_busy || complete_now) &&
            !accept_go ?
            accept_wait + 1'b1 : '0;
        complete_wait <= out_busy && !complete_go ? complete_wait + 1'b1 : '0;
      end
    end

    // Each model idles at most FAIR_LIMIT cycles while it has work
    always_comb begin
      if (rst_n) begin
        assume (dispatch_wait < FAIR_LIMIT || dispatch_go);
        assume (close_wait < FAIR_LIMIT || close_go);
        assume (hard_wait < FAIR_LIMIT || hard_go);
        assume (enc_wait < FAIR_LIMIT || enc_go);
        assume (accept_wait < FAIR_LIMIT || accept_go);
        assume (complete_wait < FAIR_LIMIT || complete_go);
      end
    end

    // Each stage answers within a bound: dispatch of a bound head once an index and a place in
    // the completion order are free, the skip of an INVALID head, the load of a ready record and
    // the hand-over of a loaded one
    logic dispatch_due;
    logic [AGE_WIDTH-1:0] dispatch_age;
    logic [AGE_WIDTH-1:0] record_age;
    logic [AGE_WIDTH-1:0] offer_age;

    assign dispatch_due = head_valid && !head_entry.invalid && job_busy != '1 && !u_jobq.order_full;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        dispatch_age <= '0;
        record_age <= '0;
        offer_age <= '0;
      end else begin
        dispatch_age <= dispatch_due && !dispatch_take ? dispatch_age + 1'b1 : '0;
        record_age <= u_jobq.u_order.head_ready && !u_jobq.u_order.head_dropped &&
            !u_jobq.u_order.load ? record_age + 1'b1 : '0;
        offer_age <= hard_done.valid && !hard_done.ready ? offer_age + 1'b1 : '0;
      end
    end

    a_dispatch_progress :
    assert property (@(posedge clk) !rst_n || dispatch_age <= AGE_WIDTH'(DISPATCH_BOUND));
    a_skip_progress :
    assert property (@(posedge clk) !rst_n ||
        !(head_valid && head_entry.invalid && !u_jobq.order_full) || u_jobq.pop);
    a_record_progress :
    assert property (@(posedge clk) !rst_n || record_age <= AGE_WIDTH'(RECORD_BOUND));
    a_offer_progress :
    assert property (@(posedge clk) !rst_n || offer_age <= AGE_WIDTH'(OFFER_BOUND));

    // While any command is held, completions follow each other within a bound
    logic outstanding;
    logic [QUIET_WIDTH-1:0] quiet_age;

    assign outstanding = pending_count != '0 || order_count != '0 || done_valid || out_busy;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        quiet_age <= '0;
      end else begin
        quiet_age <= outstanding && !complete_now ? quiet_age + 1'b1 : '0;
      end
    end

    a_completion_progress :
    assert property (@(posedge clk) !rst_n || SOFT || quiet_age <= QUIET_WIDTH'(COMPLETION_BOUND));
  end

  // Soft path. A shadow per job index follows the job through soft entry, stage start, load,
  // binding, line and bit phases and verdicts. The stage start, the restart pick and the context
  // table are read from inside the unit, because no port shows them.
  if (SOFT) begin : g_soft
    localparam int unsigned COUNT_WIDTH = ITER_WIDTH + 1;

    logic                                                   verdict_enter;
    logic        [JOB_INDEX_WIDTH-1:0]                      verdict_job;
    logic                                                   dispatch_enter;
    logic                                                   stage_read;
    logic        [JOB_INDEX_WIDTH-1:0]                      stage_job;
    soft_state_e [   FLIGHT_COUNT-1:0]                      soft_state;
    logic        [   FLIGHT_COUNT-1:0]                      verdict_due;
    logic        [   FLIGHT_COUNT-1:0][     ITER_WIDTH-1:0] iteration;
    logic        [   FLIGHT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] job_attempt;
    logic        [   FLIGHT_COUNT-1:0]                      job_corrupt;
    logic        [   FLIGHT_COUNT-1:0]                      aborted;
    logic        [  CONTEXT_COUNT-1:0]                      context_bound;
    logic        [  CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] context_job;
    logic        [  CONTEXT_COUNT-1:0]                      context_busy;
    ring_state_e                                            ring_state;
    logic        [JOB_INDEX_WIDTH-1:0]                      ring_job;
    logic        [  CONTEXT_WIDTH-1:0]                      ring_context;
    logic                                                   finish;
    logic        [JOB_INDEX_WIDTH-1:0]                      finish_job;

    assign verdict_enter = u_jobq.verdict_enter;
    assign verdict_job = u_jobq.verdict_enter_job;
    assign dispatch_enter = dispatch_take && dispatch.route == ROUTE_SOFT;
    assign stage_read = u_jobq.u_soft.read_pending;
    assign stage_job = u_jobq.u_soft.start_job;
    assign soft_state = u_jobq.soft_state;
    assign verdict_due = u_jobq.verdict_due;
    assign iteration = u_jobq.iteration;
    assign job_attempt = u_jobq.job_attempt;
    assign job_corrupt = u_jobq.job_corrupt;
    assign context_bound = u_jobq.u_soft.context_bound;
    assign context_job = u_jobq.u_soft.context_job;
    assign context_busy = u_jobq.u_soft.context_busy;
    assign ring_state = u_jobq.u_soft.ring_state;
    assign ring_job = u_jobq.u_soft.ring_job;
    assign ring_context = u_jobq.u_soft.ring_context;
    assign finish = u_jobq.u_soft.verdict_take && u_jobq.u_soft.soft_verdict_zero_q &&
        !job_corrupt[u_jobq.u_soft.soft_verdict_job_q];
    assign finish_job = u_jobq.u_soft.soft_verdict_job_q;

    for (genvar job = 0; job < FLIGHT_COUNT; job++) begin : g_aborted
      assign aborted[job] = job_result[job].aborted;
    end

    // Soft entry order
    logic [FLIGHT_COUNT-1:0]                   entered;
    logic [FLIGHT_COUNT-1:0][FLIGHT_COUNT-1:0] entered_older;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entered <= '0;
      end else begin
        if (verdict_enter) begin
          entered[verdict_job] <= 1'b1;
          for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
            entered_older[job][verdict_job] <= entered[job];
            entered_older[verdict_job][job] <= 1'b0;
          end
        end
        // A verdict entry and a dispatch entry in one cycle are left unordered
        if (dispatch_take) begin
          entered[dispatch.job] <= dispatch_enter;
          for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
            entered_older[job][dispatch.job] <= entered[job];
            entered_older[dispatch.job][job] <= 1'b0;
          end
        end
      end
    end

    // A restart starts the attempt shadows again and reads the profile once more
    logic                       restart_pick;
    logic [JOB_INDEX_WIDTH-1:0] restart_pick_job;
    logic                       restart_read;
    logic [JOB_INDEX_WIDTH-1:0] restart_job;

    assign restart_pick = u_jobq.u_soft.u_restart.restart_pick;
    assign restart_pick_job = u_jobq.u_soft.u_restart.pick_job;
    assign restart_read = u_jobq.u_soft.restart_read_pending;
    assign restart_job = u_jobq.u_soft.restart_job;

    // Shadow per job index
    logic [FLIGHT_COUNT-1:0]                      staged;
    logic [FLIGHT_COUNT-1:0]                      stage_ok;
    logic [FLIGHT_COUNT-1:0][     ITER_WIDTH-1:0] kmax;
    algorithm_e [FLIGHT_COUNT-1:0]                latched_algorithm;
    logic [FLIGHT_COUNT-1:0]                      loaded;
    logic [FLIGHT_COUNT-1:0]                      load_seen;
    logic [FLIGHT_COUNT-1:0]                      load_zero_seen;
    logic [FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] load_corrected_seen;
    logic [FLIGHT_COUNT-1:0][    COUNT_WIDTH-1:0] lines;
    logic [FLIGHT_COUNT-1:0][    COUNT_WIDTH-1:0] bits;
    logic [FLIGHT_COUNT-1:0][    COUNT_WIDTH-1:0] verdicts;
    logic [FLIGHT_COUNT-1:0]                      last_zero;
    logic [FLIGHT_COUNT-1:0]                      soft_zero_seen;
    logic [FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] soft_corrected_seen;
    logic [FLIGHT_COUNT-1:0]                      bind_valid;
    logic [FLIGHT_COUNT-1:0][  CONTEXT_WIDTH-1:0] bind_context;
    logic                                         line_verdict;
    logic                                         line_bind;

    // A verdict counts for the shadow when it names the current attempt of its job
    assign line_verdict = soft_verdict.valid &&
        soft_verdict.attempt == job_attempt[soft_verdict.job];
    assign line_bind = line_phase.start && line_phase.from_channel;

    always_ff @(posedge clk) begin
      if (stage_read) begin
        staged[stage_job] <= 1'b1;
        stage_ok[stage_job] <= profile.rsp_parity_ok;
        kmax[stage_job] <= profile_word[CFG_KMAX_LSB+:ITER_WIDTH];
        latched_algorithm[stage_job] <= algorithm_e'(profile_word[CFG_ALGORITHM_BIT]);
      end
      if (restart_read) begin
        stage_ok[restart_job] <= profile.rsp_parity_ok;
        kmax[restart_job] <= profile_word[CFG_KMAX_LSB+:ITER_WIDTH];
        latched_algorithm[restart_job] <= algorithm_e'(profile_word[CFG_ALGORITHM_BIT]);
      end
      if (load_take) begin
        loaded[load.job] <= 1'b1;
      end
      if (load_verdict.valid) begin
        load_seen[load_verdict.job] <= 1'b1;
        load_zero_seen[load_verdict.job] <= load_verdict.zero;
        load_corrected_seen[load_verdict.job] <= load_verdict.corrected;
      end
      if (line_phase.start) begin
        lines[line_phase.job] <= lines[line_phase.job] + 1'b1;
      end
      if (line_bind) begin
        bind_valid[line_phase.job] <= 1'b1;
        bind_context[line_phase.job] <= line_phase.context_id;
      end
      if (bit_phase.start) begin
        bits[bit_phase.job] <= bits[bit_phase.job] + 1'b1;
      end
      if (line_verdict) begin
        verdicts[soft_verdict.job] <= verdicts[soft_verdict.job] + 1'b1;
        last_zero[soft_verdict.job] <= soft_verdict.zero;
      end
      // The unit takes a verdict a cycle after it arrives, and a corrupt attempt ignores it
      if (finish) begin
        soft_zero_seen[finish_job] <= 1'b1;
        soft_corrected_seen[finish_job] <= u_jobq.u_soft.soft_verdict_corrected_q;
      end
      if (restart_pick) begin
        loaded[restart_pick_job] <= 1'b0;
        load_seen[restart_pick_job] <= 1'b0;
        load_zero_seen[restart_pick_job] <= 1'b0;
        lines[restart_pick_job] <= '0;
        bits[restart_pick_job] <= '0;
        verdicts[restart_pick_job] <= '0;
        soft_zero_seen[restart_pick_job] <= 1'b0;
        bind_valid[restart_pick_job] <= 1'b0;
      end
      if (dispatch_take) begin
        staged[dispatch.job] <= 1'b0;
        loaded[dispatch.job] <= 1'b0;
        load_seen[dispatch.job] <= 1'b0;
        load_zero_seen[dispatch.job] <= 1'b0;
        lines[dispatch.job] <= '0;
        bits[dispatch.job] <= '0;
        verdicts[dispatch.job] <= '0;
        soft_zero_seen[dispatch.job] <= 1'b0;
        bind_valid[dispatch.job] <= 1'b0;
      end
    end

    // Jobs whose zero verdict the unit took in the cycle before. A line phase launched in that
    // cycle still starts, and runs out without the context.
    logic [FLIGHT_COUNT-1:0] finish_previous;

    always_ff @(posedge clk) begin
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        finish_previous[job] <= rst_n && finish && finish_job == JOB_INDEX_WIDTH'(job);
      end
    end

    // A bound job still needs its context while it has phases to come
    logic [ FLIGHT_COUNT-1:0] bind_live;
    logic [CONTEXT_COUNT-1:0] context_live;
    logic [CONTEXT_COUNT-1:0] context_taken;
    logic [CONTEXTS_WIDTH:0] taken_count;
    logic [CONTEXTS_WIDTH:0] taken_previous;
    logic [CONTEXTS_WIDTH-1:0] contexts_previous;

    always_comb begin
      context_live = '0;
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        bind_live[job] = bind_valid[job] && held[job] && !aborted[job] && !job_corrupt[job] &&
            !soft_zero_seen[job] && bits[job] < COUNT_WIDTH'(kmax[job]);
        if (bind_live[job]) begin
          context_live[bind_context[job]] = 1'b1;
        end
      end
      context_taken = context_live | line_flight | bit_flight;
      taken_count = '0;
      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        taken_count = taken_count + (CONTEXTS_WIDTH + 1)'(context_taken[index]);
      end
    end

    always_ff @(posedge clk) begin
      taken_previous <= taken_count;
      contexts_previous <= admit.contexts;
    end

    // Shared channel ring: loading from the load request until its verdict, then waiting for the
    // first line phase, which reads it until done. A job that ends at its load verdict or is
    // aborted while it waits gives it back.
    ring_state_e                       ring_shadow;
    logic        [JOB_INDEX_WIDTH-1:0] ring_owner;
    logic        [  CONTEXT_WIDTH-1:0] ring_reader;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ring_shadow <= RING_FREE;
      end else begin
        case (ring_shadow)
          RING_FREE: begin
            if (load_take) ring_shadow <= RING_LOADING;
          end
          RING_LOADING: begin
            if (load_verdict.valid && load_verdict.job == ring_owner) begin
              ring_shadow <= load_verdict.zero || aborted[ring_owner] ? RING_FREE : RING_WAITING;
            end
          end
          RING_WAITING: begin
            if (line_bind && line_phase.job == ring_owner) ring_shadow <= RING_READING;
            else if (aborted[ring_owner]) ring_shadow <= RING_FREE;
          end
          default: begin
            if (line_phase.done && line_phase.done_context == ring_reader) begin
              ring_shadow <= RING_FREE;
            end
          end
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (load_take) ring_owner <= load.job;
      if (line_bind) ring_reader <= line_phase.context_id;
    end

    // One owner of the channel ring at a time
    a_ring_owner :
    assert property (@(posedge clk) !rst_n || !load_take || ring_shadow == RING_FREE);

    // Starts are taken by the ring controller
    a_phase_accepted :
    assert property (@(posedge clk) !rst_n || (!line_refused && !bit_refused));

    // A context ready for a unit at the group before its last gets its start with the last group
    logic line_decide_previous;
    logic bit_decide_previous;

    always_ff @(posedge clk) begin
      line_decide_previous <= rst_n && line_phase.issue_next_last && u_jobq.line_ready != '0;
      bit_decide_previous  <= rst_n && bit_phase.issue_next_last && u_jobq.bit_ready != '0;
    end

    a_phase_no_gap :
    assert property (@(posedge clk) !rst_n ||
        ((!line_decide_previous || (line_phase.start && line_phase.issue_last)) &&
         (!bit_decide_previous || (bit_phase.start && bit_phase.issue_last))));

    // A context has one phase at a time, so the two units never work on one context together
    a_phase_context :
    assert property (@(posedge clk) !rst_n ||
        ((!line_phase.start || (32'(line_phase.context_id) < CONTEXT_COUNT &&
          !line_flight[line_phase.context_id] && !bit_flight[line_phase.context_id])) &&
         (!bit_phase.start || (32'(bit_phase.context_id) < CONTEXT_COUNT &&
          !line_flight[bit_phase.context_id] && !bit_flight[bit_phase.context_id])) &&
         !(line_phase.start && bit_phase.start &&
           line_phase.context_id == bit_phase.context_id)));

    // Line and bit phases alternate after a nonzero load verdict, the first line phase (and only
    // that one) reads the channel ring and binds its context, no phase passes Kmax, and no
    // phase starts after the unit has taken a zero verdict except a line phase launched in the
    // cycle it took it
    logic [JOB_INDEX_WIDTH-1:0] line_job;
    logic [JOB_INDEX_WIDTH-1:0] bit_job;
    logic                       line_rules;
    logic                       bit_rules;
    logic                       bind_rules;

    assign line_job = line_phase.job;
    assign bit_job  = bit_phase.job;

    always_comb begin
      line_rules = held[line_job] && entered[line_job] && !held_handed[line_job] &&
          load_seen[line_job] && !load_zero_seen[line_job] &&
          lines[line_job] == bits[line_job] && bits[line_job] < COUNT_WIDTH'(kmax[line_job]) &&
          (!soft_zero_seen[line_job] || finish_previous[line_job]) &&
          line_phase.attempt == job_attempt[line_job] &&
          line_phase.from_channel == (lines[line_job] == '0) &&
          line_phase.code == CODE_63_45 && (line_phase.from_channel ||
          (bind_valid[line_job] && bind_context[line_job] == line_phase.context_id));
      bit_rules = held[bit_job] && entered[bit_job] && !held_handed[bit_job] &&
          load_seen[bit_job] && !load_zero_seen[bit_job] && !bit_phase.from_channel &&
          lines[bit_job] == bits[bit_job] + 1'b1 && verdicts[bit_job] == bits[bit_job] &&
          bits[bit_job] < COUNT_WIDTH'(kmax[bit_job]) && !soft_zero_seen[bit_job] &&
          bit_phase.attempt == job_attempt[bit_job] && bit_phase.code == CODE_63_45 &&
          bind_valid[bit_job] && bind_context[bit_job] == bit_phase.context_id;
      // A binding takes a context that no live job holds, with fewer than CONTEXTS taken in
      // the decision cycle, and the job that waits in the channel ring
      bind_rules = ring_shadow == RING_WAITING && ring_owner == line_job &&
          !context_live[line_phase.context_id] && taken_previous < {1'b0, contexts_previous};
    end

    // A bit phase starts one cycle or more after the done of its context's line phase, since the
    // line phase leaves line_flight with its done. With the verdict bound of the models, every
    // report of that line phase (PARITY_DRAIN cycles after its done at the latest) then arrives
    // before the bit phase's verdict.
    a_bit_after_line :
    assert property (@(posedge clk) !rst_n || !bit_phase.start ||
        !line_flight[bit_phase.context_id]);

    a_line_start :
    assert property (@(posedge clk) !rst_n || !line_phase.start || line_rules);
    a_bit_start :
    assert property (@(posedge clk) !rst_n || !bit_phase.start || bit_rules);
    a_bind :
    assert property (@(posedge clk) !rst_n || !line_bind || bind_rules);

    // Every phase start carries the ALGORITHM that its job read at its stage start or at its
    // last restart
    a_phase_algorithm :
    assert property (@(posedge clk) !rst_n ||
        ((!line_phase.start || line_phase.algorithm == latched_algorithm[line_job]) &&
         (!bit_phase.start || bit_phase.algorithm == latched_algorithm[bit_job])));

    // A bound context whose job has no phase to come and none in flight is released in the next
    // cycle: an aborted job, a corrupt attempt, Kmax bit phases done, or a zero verdict taken
    logic [CONTEXT_COUNT-1:0] release_due;
    logic [CONTEXT_COUNT-1:0] release_due_previous;

    always_comb begin
      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        logic [JOB_INDEX_WIDTH-1:0] job;
        job = context_job[index];
        release_due[index] = context_bound[index] && !line_flight[index] &&
            !bit_flight[index] && (!held[job] || aborted[job] || job_corrupt[job] ||
            soft_zero_seen[job] || (bits[job] == COUNT_WIDTH'(kmax[job]) &&
            lines[job] == bits[job]));
      end
    end

    always_ff @(posedge clk) begin
      release_due_previous <= rst_n ? release_due : '0;
    end

    a_release :
    assert property (@(posedge clk) !rst_n || (release_due & release_due_previous) == '0);

    // Soft entry, stage start and load follow the job's own history
    a_soft_entry :
    assert property (@(posedge clk) !rst_n || !verdict_enter ||
        (hard_verdict.valid && hard_verdict.job == verdict_job && !hard_verdict.zero &&
         held[verdict_job] && held_route[verdict_job] == ROUTE_HARD && !entered[verdict_job]));
    a_load_request :
    assert property (@(posedge clk) !rst_n || !load_take ||
        (held[load.job] && entered[load.job] && !loaded[load.job] && staged[load.job] &&
         stage_ok[load.job] && !held_handed[load.job] &&
         held_closed[load.job] == held_passes[load.job] && !load_full &&
         load.attempt == job_attempt[load.job]));

    // Every verdict is expected by the job it names
    a_load_verdict :
    assert property (@(posedge clk) !rst_n || !load_verdict.valid ||
        (held[load_verdict.job] && loaded[load_verdict.job] && !load_seen[load_verdict.job] &&
         soft_state[load_verdict.job] == SOFT_LOAD));
    a_soft_verdict :
    assert property (@(posedge clk) !rst_n || !soft_verdict.valid ||
        (held[soft_verdict.job] && entered[soft_verdict.job] &&
         verdicts[soft_verdict.job] < bits[soft_verdict.job] && verdict_due[soft_verdict.job]));

    // Soft records: one per job that entered, once every verdict is in and the job has left
    // its context, with an OK status only from a zero verdict of its own
    done_t                       soft_offer;
    logic  [JOB_INDEX_WIDTH-1:0] soft_offer_job;
    logic                        soft_ok;
    logic                        soft_failed;
    logic                        soft_placed;

    assign soft_offer = soft_done.rec;
    assign soft_offer_job = soft_offer.job;
    assign soft_ok = !held_framing[soft_offer_job] && stage_ok[soft_offer_job] &&
        ((load_zero_seen[soft_offer_job] && soft_offer.iterations == '0 &&
          soft_offer.corrected == load_corrected_seen[soft_offer_job]) ||
         (soft_zero_seen[soft_offer_job] &&
          COUNT_WIDTH'(soft_offer.iterations) == bits[soft_offer_job] &&
          soft_offer.corrected == soft_corrected_seen[soft_offer_job]));
    assign soft_failed = load_seen[soft_offer_job] && !load_zero_seen[soft_offer_job] &&
        !soft_zero_seen[soft_offer_job] &&
        bits[soft_offer_job] == COUNT_WIDTH'(kmax[soft_offer_job]) &&
        COUNT_WIDTH'(soft_offer.iterations) == bits[soft_offer_job];

    always_comb begin
      soft_placed = ring_state != RING_FREE && ring_job == soft_offer_job;
      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        soft_placed = soft_placed || (context_bound[index] && context_job[index] == soft_offer_job);
      end
    end

    a_soft_record :
    assert property (@(posedge clk) !rst_n || !soft_done.valid ||
        (soft_offer.bound && soft_offer.owner && held[soft_offer_job] && entered[soft_offer_job] &&
         !held_handed[soft_offer_job] && soft_offer.tag == held_tag[soft_offer_job] &&
         held_closed[soft_offer_job] == held_passes[soft_offer_job] &&
         (!loaded[soft_offer_job] || load_seen[soft_offer_job]) &&
         verdicts[soft_offer_job] == bits[soft_offer_job] && !soft_placed &&
         (soft_offer.status != STATUS_OK || soft_ok) &&
         (soft_offer.status != STATUS_UNCORRECTABLE || soft_failed)));
    a_hard_record_path :
    assert property (@(posedge clk) !rst_n || !(hard_done.valid && hard_done.rec.bound) ||
        !entered[hard_done.rec.job]);

    // Order within each path
    logic soft_order_kept;
    logic hard_order_kept;

    always_comb begin
      soft_order_kept = 1'b1;
      hard_order_kept = 1'b1;
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        if (held[job] && !held_handed[job] && entered[job] &&
            entered_older[job][soft_offer_job] && JOB_INDEX_WIDTH'(job) != soft_offer_job) begin
          soft_order_kept = 1'b0;
        end
        if (held[job] && !held_handed[job] && !entered[job] &&
            held_older[job][hard_done.rec.job] && JOB_INDEX_WIDTH'(job) != hard_done.rec.job) begin
          hard_order_kept = 1'b0;
        end
      end
    end

    a_soft_order :
    assert property (@(posedge clk) !rst_n || !soft_handover || soft_order_kept);
    a_hard_order :
    assert property (@(posedge clk) !rst_n || !(hard_handover && hard_done.rec.bound) ||
        hard_order_kept);

    // The soft offer holds still until taken, except for an abort
    logic  soft_waiting;
    logic  soft_abort_previous;
    done_t soft_previous;

    always_ff @(posedge clk) begin
      soft_waiting <= rst_n && soft_done.valid && !soft_done.ready;
      soft_abort_previous <= abort.valid && soft_offer.owner && soft_offer.tag == abort.tag;
      soft_previous <= stale_marked(soft_offer, slot_mark);
    end

    a_soft_stable :
    assert property (@(posedge clk) !rst_n || !soft_waiting || (soft_done.valid &&
        (soft_offer == soft_previous ||
        (soft_abort_previous && soft_offer == aborted_record(
        soft_previous
    )))));

    // The models never overflow
    a_soft_room :
    assert property (@(posedge clk) !rst_n ||
        (!(load_take && load_full) && !(bit_push && bit_full) &&
         !(line_taken && line_ring_full) && !(bit_taken && bit_ring_full)));

    // Invariants that make the soft properties inductive. They tie the soft order, the context
    // table, the channel ring, the verdict registers and the models to the shadow of each job.
    // The unit acts on a verdict one cycle after it arrives, and a bit phase counts its
    // iteration and expects its verdict from its launch, a cycle before its start.
    localparam int unsigned JOB_CLAUSES = 42;
    localparam int unsigned CONTEXT_CLAUSES = 10;

    logic [SOFT_POINTER_WIDTH-1:0]      start_offset;
    logic [SOFT_POINTER_WIDTH-1:0]      load_offset;
    logic [      FLIGHT_COUNT-1:0][2:0] bit_places;
    logic [      FLIGHT_COUNT-1:0][2:0] load_places;
    logic [      FLIGHT_COUNT-1:0]      bit_now;
    logic [      FLIGHT_COUNT-1:0]      verdict_queued;
    logic [      FLIGHT_COUNT-1:0]      load_queued;
    logic [      FLIGHT_COUNT-1:0]      restarting;
    logic                               soft_shape;
    logic [       JOB_CLAUSES-1:0]      soft_jobs_kept;
    logic [   CONTEXT_CLAUSES-1:0]      contexts_kept;
    logic                               ring_kept;
    logic                               registers_kept;
    logic                               models_kept;

    assign start_offset = u_jobq.u_soft.u_order.start_pointer - soft_read;
    assign load_offset = u_jobq.u_soft.u_order.load_pointer - soft_read;
    assign soft_shape = soft_fill <= SOFT_POINTER_WIDTH'(FLIGHT_COUNT) &&
        start_offset <= soft_fill && load_offset <= start_offset;

    // Verdicts that arrived in the cycle before and that the unit takes now
    logic                       verdict_previous;
    logic [JOB_INDEX_WIDTH-1:0] verdict_previous_job;
    logic [  ATTEMPT_WIDTH-1:0] verdict_previous_attempt;
    logic                       verdict_previous_zero;
    logic                       load_previous;
    logic [JOB_INDEX_WIDTH-1:0] load_previous_job;
    logic [  ATTEMPT_WIDTH-1:0] load_previous_attempt;
    logic                       load_previous_zero;

    always_ff @(posedge clk) begin
      verdict_previous <= rst_n && soft_verdict.valid;
      verdict_previous_job <= soft_verdict.job;
      verdict_previous_attempt <= soft_verdict.attempt;
      verdict_previous_zero <= soft_verdict.zero;
      load_previous <= rst_n && load_verdict.valid;
      load_previous_job <= load_verdict.job;
      load_previous_attempt <= load_verdict.attempt;
      load_previous_zero <= load_verdict.zero;
    end

    assign registers_kept = u_jobq.u_soft.u_verdicts.soft_verdict_q == verdict_previous &&
        (!verdict_previous || (u_jobq.u_soft.soft_verdict_job_q == verdict_previous_job &&
         u_jobq.u_soft.u_verdicts.soft_verdict_attempt_q == verdict_previous_attempt &&
         u_jobq.u_soft.soft_verdict_zero_q == verdict_previous_zero)) &&
        u_jobq.u_soft.u_verdicts.load_verdict_q == load_previous &&
        (!load_previous || (u_jobq.u_soft.load_verdict_job_q == load_previous_job &&
         u_jobq.u_soft.u_verdicts.load_verdict_attempt_q == load_previous_attempt &&
         u_jobq.u_soft.load_verdict_zero_q == load_previous_zero));

    // With flags, a job whose attempt is corrupt, or that waits for its restart or is in the
    // restart station, is held to the restart clauses instead of the attempt clauses
    always_comb begin
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        restarting[job] = FLAGS && (job_corrupt[job] || soft_state[job] == SOFT_RESTART ||
            u_jobq.u_soft.restart_owned[job]);
        bit_now[job] = bit_phase.start && bit_phase.job == JOB_INDEX_WIDTH'(job);
        verdict_queued[job] = verdict_previous && verdict_previous_job == JOB_INDEX_WIDTH'(job) &&
            verdict_previous_attempt == job_attempt[job];
        load_queued[job] = load_previous && load_previous_job == JOB_INDEX_WIDTH'(job) &&
            load_previous_attempt == job_attempt[job];
      end
    end

    always_comb begin
      bit_places  = '0;
      load_places = '0;
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        for (int unsigned index = 0; index < FLIGHT_COUNT; index++) begin
          if (JOB_INDEX_WIDTH'(index - u_bit.read_index) < u_bit.count &&
              u_bit.entries[index] == JOB_INDEX_WIDTH'(job)) begin
            bit_places[job] = bit_places[job] + 1'b1;
          end
          if (JOB_INDEX_WIDTH'(index - u_load.read_index) < u_load.count &&
              u_load.entries[index] == JOB_INDEX_WIDTH'(job)) begin
            load_places[job] = load_places[job] + 1'b1;
          end
        end
      end

      // Each job against its place in the soft order
      soft_jobs_kept = '1;
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        logic recorded;
        logic placed;
        recorded = (soft_done.valid && soft_done.rec.job == JOB_INDEX_WIDTH'(job)) ||
            (out_busy && out_soft && out_rec.job == JOB_INDEX_WIDTH'(job));
        placed = ring_state != RING_FREE && ring_job == JOB_INDEX_WIDTH'(job);
        for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
          placed = placed || (context_bound[index] &&
              context_job[index] == JOB_INDEX_WIDTH'(job));
        end
        if (held[job]) begin
          soft_jobs_kept[0] = soft_jobs_kept[0] && job_result[job].soft_path == entered[job];
          soft_jobs_kept[1] = soft_jobs_kept[1] && job_info[job].plan.code == CODE_63_45 &&
              (!entered[job] || held_route[job] == ROUTE_SOFT ||
               (held_route[job] == ROUTE_HARD && held_hard_seen[job] && !held_hard_zero[job]));
          soft_jobs_kept[2] = soft_jobs_kept[2] &&
              verdicts[job] + COUNT_WIDTH'(verdict_due[job]) ==
              bits[job] + COUNT_WIDTH'(bit_now[job]) + COUNT_WIDTH'(verdict_queued[job]);
          soft_jobs_kept[3] = soft_jobs_kept[3] && verdicts[job] <= bits[job] &&
              (!verdict_queued[job] || verdicts[job] != '0) &&
              (!load_queued[job] || (loaded[job] && load_seen[job] &&
               load_zero_seen[job] == u_jobq.u_soft.load_verdict_zero_q &&
               load_corrected_seen[job] == u_jobq.u_soft.load_verdict_corrected_q)) &&
              (!verdict_queued[job] || last_zero[job] == u_jobq.u_soft.soft_verdict_zero_q);
          soft_jobs_kept[4] = soft_jobs_kept[4] && (staged[job] || (bits[job] == '0 &&
              lines[job] == '0));
          soft_jobs_kept[5] = soft_jobs_kept[5] && (lines[job] == bits[job] ||
              lines[job] == bits[job] + 1'b1);
          soft_jobs_kept[6] = soft_jobs_kept[6] && (restarting[job] ||
              COUNT_WIDTH'(iteration[job]) == bits[job] + COUNT_WIDTH'(bit_now[job]));
          soft_jobs_kept[7] = soft_jobs_kept[7] && bit_places[job] + 3'(bit_now[job]) +
              3'(verdict_queued[job]) == 3'(verdict_due[job]);
          soft_jobs_kept[8] = soft_jobs_kept[8] && load_places[job] + 3'(load_queued[job]) ==
              3'(soft_state[job] == SOFT_LOAD);
          soft_jobs_kept[9] = soft_jobs_kept[9] && (soft_state[job] == SOFT_LOAD) ==
              (loaded[job] && (!load_seen[job] || load_queued[job])) &&
              (soft_state[job] != SOFT_LOAD || (ring_state == RING_LOADING &&
               ring_job == JOB_INDEX_WIDTH'(job)));
          soft_jobs_kept[10] = soft_jobs_kept[10] && (!loaded[job] || (staged[job] &&
              stage_ok[job]));
          soft_jobs_kept[11] = soft_jobs_kept[11] && (!staged[job] ||
              held_closed[job] == held_passes[job]);
          soft_jobs_kept[12] = soft_jobs_kept[12] && (!staged[job] ||
              (u_jobq.u_soft.cfg[job].kmax == kmax[job] && kmax[job] != '0 &&
              kmax[job] <= ITER_WIDTH'(MAX_ITERATIONS)));
          soft_jobs_kept[13] = soft_jobs_kept[13] && (bits[job] == '0 || (load_seen[job] &&
              !load_zero_seen[job] && !load_queued[job]));
          soft_jobs_kept[14] = soft_jobs_kept[14] && (lines[job] == '0 || (load_seen[job] &&
              !load_zero_seen[job] && !load_queued[job]));
          soft_jobs_kept[15] = soft_jobs_kept[15] && (loaded[job] || (!load_seen[job] &&
              !load_zero_seen[job]));
          soft_jobs_kept[16] = soft_jobs_kept[16] && (!staged[job] ||
              lines[job] <= COUNT_WIDTH'(kmax[job]));
          soft_jobs_kept[17] = soft_jobs_kept[17] && (restarting[job] ||
              (!soft_zero_seen[job] || (bits[job] != '0 && !verdict_due[job])));
          soft_jobs_kept[18] = soft_jobs_kept[18] &&
              u_jobq.u_soft.outcome[job].profile_error == (staged[job] && !stage_ok[job]);
          soft_jobs_kept[19] = soft_jobs_kept[19] &&
              (restarting[job] || u_jobq.u_soft.outcome[job].ok ==
              ((load_zero_seen[job] && !load_queued[job]) || soft_zero_seen[job]));
          soft_jobs_kept[20] = soft_jobs_kept[20] && (restarting[job] ||
              (!load_zero_seen[job] || (load_seen[job] && bits[job] == '0 &&
               (load_queued[job] ||
                u_jobq.u_soft.outcome[job].corrected == load_corrected_seen[job]))));
          soft_jobs_kept[21] = soft_jobs_kept[21] && (restarting[job] ||
              (!soft_zero_seen[job] ||
              u_jobq.u_soft.outcome[job].corrected == soft_corrected_seen[job]));
          soft_jobs_kept[22] = soft_jobs_kept[22] && (restarting[job] ||
              job_result[job].aborted ||
              u_jobq.u_soft.outcome[job].iterations == ((soft_zero_seen[job] || (staged[job] &&
              !verdict_due[job] && bits[job] == COUNT_WIDTH'(kmax[job]))) ?
              bits[job][ITER_WIDTH-1:0] : '0));
          if (!entered[job]) begin
            soft_jobs_kept[23] = soft_jobs_kept[23] && soft_state[job] == SOFT_IDLE &&
                !staged[job] && !loaded[job] && bits[job] == '0 && lines[job] == '0 &&
                !load_seen[job] && !soft_zero_seen[job] && !verdict_due[job] &&
                !bind_valid[job];
          end
          if (soft_state[job] == SOFT_HELD) begin
            soft_jobs_kept[24] = soft_jobs_kept[24] && (restarting[job] || (!soft_zero_seen[job] &&
                (placed || job_result[job].aborted)));
          end
          if (soft_state[job] == SOFT_FINAL) begin
            soft_jobs_kept[25] = soft_jobs_kept[25] && (restarting[job] ||
                (verdict_due[job] && loaded[job] && load_seen[job] && !soft_zero_seen[job] &&
                 !placed && (job_result[job].aborted || bits[job] == COUNT_WIDTH'(kmax[job]))));
          end
          if (soft_state[job] == SOFT_DONE) begin
            soft_jobs_kept[26] = soft_jobs_kept[26] && (restarting[job] ||
                (!verdict_due[job] && !placed && (job_result[job].aborted ||
                 held_framing[job] || (staged[job] && (!stage_ok[job] ||
                 load_zero_seen[job] || soft_zero_seen[job] ||
                 bits[job] == COUNT_WIDTH'(kmax[job]))))));
          end
          if (recorded) begin
            soft_jobs_kept[27] = soft_jobs_kept[27] && entered[job] &&
                soft_state[job] == SOFT_DONE && held_closed[job] == held_passes[job] && !placed;
          end
        end else begin
          soft_jobs_kept[28] = soft_jobs_kept[28] && !verdict_due[job] && bit_places[job] == '0 &&
              load_places[job] == '0 && !verdict_queued[job] && !load_queued[job] && !placed &&
              (!FLAGS || ((soft_state[job] == SOFT_IDLE || soft_state[job] == SOFT_DONE) &&
               !u_jobq.u_soft.restart_owned[job]));
        end
      end

      // Hard order entries that are not dropped belong to jobs of the hard path
      for (int unsigned index = 0; index < ORDER_DEPTH; index++) begin
        if (order_valid[index] && order_entries[index].bound && !order_dropped[index]) begin
          soft_jobs_kept[29] = soft_jobs_kept[29] && !entered[order_entries[index].job];
        end
      end
      if (u_jobq.u_dispatch.stage_valid) begin
        soft_jobs_kept[29] = soft_jobs_kept[29] && u_jobq.u_dispatch.stage_plan.code == CODE_63_45;
      end

      // Entries by segment of the soft order, and the order itself
      for (int unsigned place = 0; place < FLIGHT_COUNT; place++) begin
        logic [JOB_INDEX_WIDTH-1:0] job;
        job = soft_entries[JOB_INDEX_WIDTH'(soft_read+place)];
        if (SOFT_POINTER_WIDTH'(place) < soft_fill) begin
          soft_jobs_kept[30] = soft_jobs_kept[30] && held[job] && entered[job] && !held_handed[job];
          if (SOFT_POINTER_WIDTH'(place) >= start_offset) begin
            soft_jobs_kept[31] = soft_jobs_kept[31] && soft_state[job] == SOFT_START &&
                !staged[job] && !loaded[job] && lines[job] == '0 && bits[job] == '0;
          end else begin
            soft_jobs_kept[32] = soft_jobs_kept[32] && held_closed[job] == held_passes[job];
          end
          if (SOFT_POINTER_WIDTH'(place) >= start_offset) begin
          end else if (SOFT_POINTER_WIDTH'(place) >= load_offset) begin
            soft_jobs_kept[33] = soft_jobs_kept[33] && !loaded[job] && lines[job] == '0 &&
                bits[job] == '0 && ((soft_state[job] == SOFT_READY && staged[job] &&
                stage_ok[job]) || (soft_state[job] == SOFT_DONE && (!staged[job] ||
                !stage_ok[job])));
          end else begin
            soft_jobs_kept[34] = soft_jobs_kept[34] && (restarting[job] ||
                (soft_state[job] != SOFT_START && soft_state[job] != SOFT_READY &&
                 soft_state[job] != SOFT_IDLE && (soft_state[job] == SOFT_DONE || loaded[job])));
          end
          for (int unsigned later = place + 1; later < FLIGHT_COUNT; later++) begin
            if (SOFT_POINTER_WIDTH'(later) < soft_fill) begin
              soft_jobs_kept[35] = soft_jobs_kept[35] &&
                  !entered_older[soft_entries[JOB_INDEX_WIDTH'(soft_read + later)]][job];
            end
          end
          if (soft_done.valid) begin
            soft_jobs_kept[36] = soft_jobs_kept[36] && !entered_older[job][soft_done.rec.job];
          end
          if (out_busy && out_soft) begin
            soft_jobs_kept[37] = soft_jobs_kept[37] && !entered_older[job][out_rec.job];
          end
        end
      end
      if (soft_done.valid && out_busy && out_soft) begin
        soft_jobs_kept[38] = soft_jobs_kept[38] && !entered_older[soft_done.rec.job][out_rec.job];
      end

      // The unit's age matrix orders every two jobs of the soft path as they entered it
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        for (int unsigned other = 0; other < FLIGHT_COUNT; other++) begin
          if (job != other && held[job] && held[other] && entered[job] && entered[other]) begin
            soft_jobs_kept[38] = soft_jobs_kept[38] &&
                u_jobq.u_soft.older[job][other] != u_jobq.u_soft.older[other][job] &&
                (!entered_older[job][other] || u_jobq.u_soft.older[job][other]);
          end
        end
      end
      if (out_busy && out_rec.bound) begin
        soft_jobs_kept[39] = soft_jobs_kept[39] && out_soft == entered[out_rec.job];
      end
      if (out_busy && out_soft) begin
        soft_jobs_kept[39] = soft_jobs_kept[39] && out_rec.bound;
      end
      if (u_jobq.u_soft.read_pending) begin
        soft_jobs_kept[40] = soft_jobs_kept[40] && start_offset < soft_fill && profile.rsp_valid &&
            soft_state[stage_job] == SOFT_START && job_closed[stage_job];
      end
      if (u_jobq.load_valid) begin
        soft_jobs_kept[41] = soft_jobs_kept[41] &&
            (u_jobq.u_soft.load_from_restart || load_offset < start_offset) &&
            soft_state[u_jobq.load_job] == SOFT_READY && ring_state == RING_FREE &&
            ring_shadow == RING_FREE && held[u_jobq.load_job] && entered[u_jobq.load_job] &&
            staged[u_jobq.load_job] && stage_ok[u_jobq.load_job] && !loaded[u_jobq.load_job] &&
            (u_jobq.u_soft.load_from_restart || u_jobq.load_job == u_jobq.u_soft.order_job);
      end
    end

    // Channel ring against its shadow. The unit leaves RING_LOADING a cycle after the shadow.
    always_comb begin
      if (ring_state == RING_LOADING && load_queued[ring_job]) begin
        ring_kept = ring_shadow == RING_FREE || ring_shadow == RING_WAITING;
      end else if (ring_state == RING_READING && ring_shadow == RING_WAITING) begin
        ring_kept = line_bind && line_phase.job == ring_owner;
      end else begin
        ring_kept = ring_state == ring_shadow;
      end
      ring_kept = ring_kept &&
          (ring_shadow != RING_LOADING || (loaded[ring_owner] && !load_seen[ring_owner] &&
           held[ring_owner])) &&
          (ring_shadow != RING_WAITING || (load_seen[ring_owner] && !load_zero_seen[ring_owner] &&
           held[ring_owner])) &&
          (!(ring_state == RING_LOADING && load_queued[ring_job] && ring_shadow == RING_FREE) ||
           load_zero_seen[ring_job] || aborted[ring_job]) &&
          (ring_state == RING_FREE || (ring_job == ring_owner && held[ring_job] &&
           entered[ring_job] && loaded[ring_job] && !held_handed[ring_job] &&
           (!load_zero_seen[ring_job] || (ring_state == RING_LOADING &&
            load_queued[ring_job])))) &&
          (ring_shadow == RING_FREE || ring_state != RING_FREE) &&
          (ring_state != RING_LOADING || soft_state[ring_job] == SOFT_LOAD) &&
          (ring_state != RING_WAITING || (soft_state[ring_job] == SOFT_HELD &&
           lines[ring_job] == '0 && !bind_valid[ring_job])) &&
          (ring_state != RING_READING || (soft_state[ring_job] == SOFT_HELD &&
           32'(ring_context) < CONTEXT_COUNT && context_bound[ring_context] &&
           context_job[ring_context] == ring_job && bits[ring_job] == '0 &&
           lines[ring_job] == COUNT_WIDTH'(!line_bind))) &&
          (!line_bind || (ring_state == RING_READING && ring_shadow == RING_WAITING &&
           ring_job == line_phase.job && ring_context == line_phase.context_id)) &&
          (ring_state != RING_READING || (ring_context == ring_reader &&
           32'(ring_reader) < CONTEXT_COUNT &&
           line_flight[ring_reader] && flight_channel[ring_reader] &&
           flight_job[ring_reader] == ring_job) || (line_bind && line_phase.job == ring_job &&
           line_phase.context_id == ring_context));
    end

    // Contexts against the phases in flight and the bindings
    always_comb begin
      contexts_kept = '1;
      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        logic [JOB_INDEX_WIDTH-1:0] job;
        logic                       line_now;
        logic                       bit_start_now;
        job = context_job[index];
        line_now = line_phase.start && line_phase.context_id == CONTEXT_WIDTH'(index);
        bit_start_now = bit_phase.start && bit_phase.context_id == CONTEXT_WIDTH'(index);
        contexts_kept[0] = contexts_kept[0] && context_busy[index] == (line_flight[index] ||
            bit_flight[index] || line_now || bit_start_now) &&
            !(line_flight[index] && bit_flight[index]);
        if (line_now || bit_start_now) begin
          contexts_kept[1] = contexts_kept[1] &&
              (context_bound[index] || (line_now && finish_previous[job])) &&
              (line_now ? line_phase.job : bit_phase.job) == job &&
              u_jobq.u_soft.u_contexts.phase_line[index] == line_now &&
              u_jobq.u_soft.context_want_line[index] == line_now;
        end
        if (line_flight[index] || bit_flight[index]) begin
          contexts_kept[2] = contexts_kept[2] && flight_job[index] == job &&
              u_jobq.u_soft.u_contexts.phase_line[index] == line_flight[index];
        end
        if (context_bound[index]) begin
          contexts_kept[3] = contexts_kept[3] && held[job] && entered[job] && !held_handed[job] &&
              ((bind_valid[job] && bind_context[job] == CONTEXT_WIDTH'(index) &&
                lines[job] != '0) || (line_now && line_phase.from_channel)) &&
              !soft_zero_seen[job] && (soft_state[job] == SOFT_HELD || restarting[job]);
          if (!line_now && !bit_start_now) begin
            contexts_kept[4] = contexts_kept[4] &&
                u_jobq.u_soft.context_want_line[index] == (line_flight[index] ||
                (lines[job] == bits[job] && !bit_flight[index])) &&
                (!line_flight[index] || lines[job] == bits[job] + 1'b1) &&
                (!bit_flight[index] || lines[job] == bits[job]);
          end
        end
        if (line_flight[index] && context_bound[index]) begin
          contexts_kept[5] = contexts_kept[5] &&
              flight_channel[index] == (lines[job] == COUNT_WIDTH'(1));
        end
      end
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        if (bind_live[job]) begin
          contexts_kept[6] = contexts_kept[6] && context_bound[bind_context[job]] &&
              context_job[bind_context[job]] == JOB_INDEX_WIDTH'(job);
        end
        if (bind_valid[job] && held[job]) begin
          contexts_kept[7] = contexts_kept[7] && lines[job] != '0 && entered[job] &&
              32'(bind_context[job]) < CONTEXT_COUNT;
        end
        if (held[job] && !bind_valid[job]) begin
          contexts_kept[8] = contexts_kept[8] && lines[job] == '0 && bits[job] == '0;
        end
      end
      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        for (int unsigned other = index + 1; other < CONTEXT_COUNT; other++) begin
          contexts_kept[9] = contexts_kept[9] && !(context_bound[index] &&
              context_bound[other] && context_job[index] == context_job[other]);
        end
      end
    end

    // Models: the rings hold one phase per context, with the fields of its start
    always_comb begin
      models_kept = 1'b1;
      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        logic [2:0] line_entries;
        logic [2:0] bit_entries;
        line_entries = '0;
        bit_entries  = '0;
        for (int unsigned entry = 0; entry < 4; entry++) begin
          if (2'(entry - u_line_ring.read_index) < u_line_ring.count &&
              u_line_ring.entry_context[entry] == CONTEXT_WIDTH'(index)) begin
            line_entries = line_entries + 1'b1;
            models_kept = models_kept && u_line_ring.entry_job[entry] == flight_job[index] &&
                u_line_ring.entry_attempt[entry] == flight_attempt[index] &&
                u_line_ring.entry_channel[entry] == flight_channel[index];
          end
          if (2'(entry - u_bit_ring.read_index) < u_bit_ring.count &&
              u_bit_ring.entry_context[entry] == CONTEXT_WIDTH'(index)) begin
            bit_entries = bit_entries + 1'b1;
            models_kept = models_kept && u_bit_ring.entry_job[entry] == flight_job[index] &&
                u_bit_ring.entry_attempt[entry] == flight_attempt[index];
          end
        end
        models_kept = models_kept && line_entries == 3'(line_flight[index]) &&
            bit_entries == 3'(bit_flight[index]);
      end
      for (int unsigned entry = 0; entry < 4; entry++) begin
        if (2'(entry - u_line_ring.read_index) < u_line_ring.count) begin
          models_kept = models_kept && 32'(u_line_ring.entry_context[entry]) < CONTEXT_COUNT;
        end
        if (2'(entry - u_bit_ring.read_index) < u_bit_ring.count) begin
          models_kept = models_kept && 32'(u_bit_ring.entry_context[entry]) < CONTEXT_COUNT;
        end
      end
    end

    // The verdict models carry the current attempt of their job
    logic attempts_kept;

    always_comb begin
      attempts_kept = u_load_attempt.read_index == u_load.read_index &&
          u_load_attempt.count == u_load.count && u_bit_tag.read_index == u_bit.read_index &&
          u_bit_tag.count == u_bit.count;
      for (int unsigned index = 0; index < FLIGHT_COUNT; index++) begin
        if (JOB_INDEX_WIDTH'(index - u_load.read_index) < u_load.count) begin
          attempts_kept = attempts_kept &&
              u_load_attempt.entries[index] == job_attempt[u_load.entries[index]];
        end
        if (JOB_INDEX_WIDTH'(index - u_bit.read_index) < u_bit.count) begin
          attempts_kept = attempts_kept &&
              u_bit_tag.entries[index][CONTEXT_WIDTH+:ATTEMPT_WIDTH] ==
              job_attempt[u_bit.entries[index]];
        end
      end
      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        if ((line_flight[index] || bit_flight[index]) && held[flight_job[index]] &&
            context_bound[index]) begin
          attempts_kept = attempts_kept &&
              flight_attempt[index] == job_attempt[flight_job[index]];
        end
      end
    end

    a_soft_shape :
    assert property (@(posedge clk) !rst_n || soft_shape);
    for (genvar clause = 0; clause < JOB_CLAUSES; clause++) begin : g_jobs
      a_soft_jobs :
      assert property (@(posedge clk) !rst_n || soft_jobs_kept[clause]);
    end
    for (genvar clause = 0; clause < CONTEXT_CLAUSES; clause++) begin : g_contexts
      a_soft_contexts :
      assert property (@(posedge clk) !rst_n || contexts_kept[clause]);
    end
    a_soft_ring :
    assert property (@(posedge clk) !rst_n || ring_kept);
    a_soft_registers :
    assert property (@(posedge clk) !rst_n || registers_kept);
    a_soft_models :
    assert property (@(posedge clk) !rst_n || models_kept);
    a_soft_attempts :
    assert property (@(posedge clk) !rst_n || attempts_kept);

    // The unit's latched ALGORITHM of every staged job equals the shadow's. This is kept apart
    // from the job clauses so that the restart task can assume those and still prove it.
    logic algorithm_kept;

    always_comb begin
      algorithm_kept = 1'b1;
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        if (held[job] && staged[job]) begin
          algorithm_kept = algorithm_kept &&
              u_jobq.u_soft.cfg[job].algorithm == latched_algorithm[job];
        end
      end
    end

    a_soft_algorithm :
    assert property (@(posedge clk) !rst_n || algorithm_kept);

    // Restarts: the station holds one job that waits in SOFT_RESTART for its profile read and
    // then in SOFT_READY for its load, with its attempt shadows cleared
    localparam int unsigned RESTART_CLAUSES = 5;

    logic [RESTART_CLAUSES-1:0] restarts_kept;
    logic [JOB_INDEX_WIDTH-1:0] station_job;
    logic [                1:0] station;

    assign station_job = u_jobq.u_soft.restart_job;
    assign station = u_jobq.u_soft.u_restart.station;

    always_comb begin
      logic fresh_attempt;
      logic placed;
      placed = ring_state != RING_FREE && ring_job == station_job;
      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        placed = placed || (context_bound[index] && context_job[index] == station_job);
      end
      fresh_attempt = held[station_job] && entered[station_job] && !held_handed[station_job] &&
          !placed && !loaded[station_job] && lines[station_job] == '0 &&
          bits[station_job] == '0 && !verdict_due[station_job] && staged[station_job] &&
          !load_seen[station_job] && !load_zero_seen[station_job] &&
          !soft_zero_seen[station_job] &&
          !bind_valid[station_job] && !job_corrupt[station_job] &&
          held_closed[station_job] == held_passes[station_job];
      restarts_kept = '1;
      if (station == 2'd1 || station == 2'd2) begin
        restarts_kept[0] = fresh_attempt && soft_state[station_job] == SOFT_RESTART;
      end
      if (station == 2'd3) begin
        restarts_kept[1] = fresh_attempt && soft_state[station_job] == SOFT_READY &&
            stage_ok[station_job];
      end
      if (u_jobq.load_valid && u_jobq.u_soft.load_from_restart) begin
        restarts_kept[2] = station == 2'd3 && u_jobq.load_job == station_job;
      end
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        logic job_placed;
        job_placed = ring_state != RING_FREE && ring_job == JOB_INDEX_WIDTH'(job);
        for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
          job_placed = job_placed || (context_bound[index] &&
              context_job[index] == JOB_INDEX_WIDTH'(job));
        end
        if (held[job] && soft_state[job] == SOFT_RESTART) begin
          restarts_kept[3] = restarts_kept[3] && entered[job] && !held_handed[job] &&
              !job_placed && staged[job] && held_closed[job] == held_passes[job] &&
              (job_corrupt[job] || u_jobq.u_soft.restart_owned[job]);
        end
        if (held[job] && job_corrupt[job]) begin
          restarts_kept[4] = restarts_kept[4] && entered[job] && !held_handed[job] &&
              loaded[job] && load_seen[job] && lines[job] != '0 &&
              (soft_state[job] == SOFT_HELD || soft_state[job] == SOFT_FINAL ||
               soft_state[job] == SOFT_DONE || soft_state[job] == SOFT_RESTART);
        end
      end
    end

    for (genvar clause = 0; clause < RESTART_CLAUSES; clause++) begin : g_restarts
      a_restart_kept :
      assert property (@(posedge clk) !rst_n || !FLAGS || restarts_kept[clause]);
    end
  end

  // Reachability of the soft cases, left to the soft cover tasks. The deep cases need 25 to 40
  // cycles from reset and have a task of their own.
  if (SOFT && !FLAGS) begin : g_soft_cover
    done_t                       soft_offer;
    logic  [JOB_INDEX_WIDTH-1:0] soft_offer_job;

    assign soft_offer = soft_done.rec;
    assign soft_offer_job = soft_offer.job;

    if (!DEEP_COVER) begin : g_shallow
      c_load_ok :
      cover property (@(posedge clk) rst_n && soft_handover && soft_offer.status == STATUS_OK &&
          soft_offer.iterations == '0);
      c_after_hard :
      cover property (@(posedge clk) rst_n && soft_handover &&
          held_route[soft_offer_job] == ROUTE_HARD);
      c_table_phase :
      cover property (@(posedge clk) rst_n && line_phase.start &&
          line_phase.algorithm == ALGORITHM_TABLE);
    end else begin : g_deep
      c_soft_ok :
      cover property (@(posedge clk) rst_n && soft_done.valid && soft_offer.status == STATUS_OK &&
          soft_offer.iterations == ITER_WIDTH'(1));
      c_soft_failed :
      cover property (@(posedge clk) rst_n && soft_done.valid &&
          soft_offer.status == STATUS_UNCORRECTABLE);
      c_soft_aborted :
      cover property (@(posedge clk) rst_n && soft_handover &&
          soft_offer.status == STATUS_ABORTED && g_soft.lines[soft_offer_job] != '0);
      c_waiting_loaded :
      cover property (@(posedge clk) rst_n && g_soft.context_bound != '0 &&
          g_soft.ring_state == RING_WAITING);
      c_both_units :
      cover property (@(posedge clk) rst_n && line_flight != '0 && bit_flight != '0);
      c_two_contexts :
      cover property (@(posedge clk) rst_n && g_soft.context_bound != '0 &&
          (g_soft.context_bound & (g_soft.context_bound - 1'b1)) != '0);
      c_early_verdict :
      cover property (@(posedge clk) rst_n && soft_verdict.valid && bit_flight != '0 &&
          bit_flight[bit_head_context]);
      c_back_to_back :
      cover property (@(posedge clk) rst_n && line_phase.start && u_line_ring.count != '0);
      c_three_in_flight :
      cover property (@(posedge clk) rst_n && u_line_ring.count == 3'd3);
    end
  end

  // State parity. Reports come only from phases that ran: a line or accumulator report names the
  // context, job and attempt of a line phase from the cycle after its start until PARITY_DRAIN
  // cycles after its done, and a bit report those of a bit phase from the cycle after its start
  // until the cycle of its verdict. Windows of old attempts stay open, so stale reports come too.
  // We keep the windows per job index and attempt number, and mark the current attempt of each
  // job tainted when a report of a phase that feeds its result arrives.
  if (SOFT && FLAGS) begin : g_parity
    localparam int unsigned ATTEMPT_COUNT = 2 ** ATTEMPT_WIDTH;
    localparam int unsigned WINDOW_COUNT = FLIGHT_COUNT * ATTEMPT_COUNT;
    localparam int unsigned WINDOW_AGE_WIDTH = $clog2(PARITY_DRAIN + 3);
    localparam logic [WINDOW_AGE_WIDTH-1:0] WINDOW_CLOSED = WINDOW_AGE_WIDTH'(PARITY_DRAIN + 2);
    localparam int unsigned COUNT_WIDTH = RESTART_WIDTH + 1;

    function automatic int unsigned window(logic [JOB_INDEX_WIDTH-1:0] job,
                                           logic [ATTEMPT_WIDTH-1:0] attempt);
      return int'(job) * ATTEMPT_COUNT + int'(attempt);
    endfunction

    logic [FLIGHT_COUNT-1:0][ATTEMPT_WIDTH-1:0] job_attempt;
    logic                                       restart_pick;
    logic [JOB_INDEX_WIDTH-1:0]                 restart_pick_job;
    logic [FLIGHT_COUNT-1:0]                    fresh;

    assign job_attempt = u_jobq.job_attempt;
    assign restart_pick = g_soft.restart_pick;
    assign restart_pick_job = g_soft.restart_pick_job;

    always_comb begin
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        fresh[job] = (dispatch_take && dispatch.job == JOB_INDEX_WIDTH'(job)) ||
            (restart_pick && restart_pick_job == JOB_INDEX_WIDTH'(job));
      end
    end

    // A line phase is speculative when it starts before the verdict of its job's last bit phase
    // has arrived. It is dropped when that verdict is zero.
    logic [JOB_INDEX_WIDTH-1:0] start_job;
    logic                       start_after_bit;
    logic                       start_spec;
    logic                       start_dropped;

    assign start_job = line_phase.job;
    assign start_after_bit = g_soft.bits[start_job] != '0;
    assign start_spec = start_after_bit && g_soft.verdicts[start_job] != g_soft.bits[start_job];
    assign start_dropped = start_after_bit && !start_spec && g_soft.last_zero[start_job];

    parity_flag_t [2:0] flags_previous;

    always_ff @(posedge clk) begin
      flags_previous <= rst_n ? {u_jobq.bit_flag, u_jobq.acc_flag, u_jobq.line_flag} : '0;
    end

    // Line windows. A window stays at age 0 while its line phase runs and ages from its done.
    logic [WINDOW_COUNT-1:0][WINDOW_AGE_WIDTH-1:0] real_age;
    logic [WINDOW_COUNT-1:0][WINDOW_AGE_WIDTH-1:0] spec_age;
    logic [WINDOW_COUNT-1:0]                       spec_pending;
    logic [WINDOW_COUNT-1:0][   CONTEXT_WIDTH-1:0] window_context;
    logic [WINDOW_COUNT-1:0]                       running;
    logic [WINDOW_COUNT-1:0]                       flying;
    logic [WINDOW_COUNT-1:0]                       real_open;
    logic [WINDOW_COUNT-1:0]                       spec_open;
    logic                                          verdict_now;
    int unsigned                                   verdict_window;
    int unsigned                                   start_window;

    assign verdict_now = soft_verdict.valid;
    assign verdict_window = window(soft_verdict.job, soft_verdict.attempt);
    assign start_window = window(line_phase.job, line_phase.attempt);

    always_comb begin
      running = '0;
      flying  = '0;
      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        if (line_flight[index]) begin
          flying[window(flight_job[index], flight_attempt[index])] = 1'b1;
        end
        if (line_flight[index] && !(line_phase.done &&
            line_phase.done_context == CONTEXT_WIDTH'(index))) begin
          running[window(flight_job[index], flight_attempt[index])] = 1'b1;
        end
      end
      for (int unsigned index = 0; index < WINDOW_COUNT; index++) begin
        real_open[index] = real_age[index] <= WINDOW_AGE_WIDTH'(PARITY_DRAIN);
        spec_open[index] = spec_age[index] <= WINDOW_AGE_WIDTH'(PARITY_DRAIN);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        real_age <= '{default: WINDOW_CLOSED};
        spec_age <= '{default: WINDOW_CLOSED};
        spec_pending <= '0;
      end else begin
        for (int unsigned index = 0; index < WINDOW_COUNT; index++) begin
          if (!(running[index] && real_age[index] == '0) && real_age[index] != WINDOW_CLOSED) begin
            real_age[index] <= real_age[index] + 1'b1;
          end
          if (!(running[index] && spec_age[index] == '0) && spec_age[index] != WINDOW_CLOSED) begin
            spec_age[index] <= spec_age[index] + 1'b1;
          end
          if (spec_age[index] == WINDOW_AGE_WIDTH'(PARITY_DRAIN)) begin
            spec_pending[index] <= 1'b0;
          end
        end

        // A verdict settles the speculative window of its attempt: a zero drops the phase, and
        // anything else makes it a real one
        if (verdict_now && spec_pending[verdict_window]) begin
          spec_pending[verdict_window] <= 1'b0;
          if (!soft_verdict.zero) begin
            real_age[verdict_window] <= spec_age[verdict_window] == WINDOW_CLOSED ?
                spec_age[verdict_window] : spec_age[verdict_window] +
                WINDOW_AGE_WIDTH'(!running[verdict_window]);
            spec_age[verdict_window] <= WINDOW_CLOSED;
          end
        end

        // Line phase start
        if (line_phase.start) begin
          window_context[start_window] <= line_phase.context_id;
          if (start_spec && !(verdict_now && verdict_window == start_window)) begin
            spec_age[start_window] <= '0;
            spec_pending[start_window] <= 1'b1;
          end else if (start_dropped || (start_spec && soft_verdict.zero)) begin
            spec_age[start_window] <= '0;
            spec_pending[start_window] <= 1'b0;
          end else begin
            real_age[start_window] <= '0;
          end
        end
      end
    end

    // Bit windows: the bit phases that wait for their verdict
    function automatic logic bit_window(logic [JOB_INDEX_WIDTH-1:0] job,
                                        logic [ATTEMPT_WIDTH-1:0] attempt,
                                        logic [CONTEXT_WIDTH-1:0] context_id);
      logic found;
      found = 1'b0;
      for (int unsigned index = 0; index < FLIGHT_COUNT; index++) begin
        if (JOB_INDEX_WIDTH'(index - u_bit.read_index) < u_bit.count &&
            u_bit.entries[index] == job && u_bit_tag.entries[index] == {attempt, context_id}) begin
          found = 1'b1;
        end
      end
      return found;
    endfunction

    function automatic logic bit_window_any(logic [JOB_INDEX_WIDTH-1:0] job,
                                            logic [ATTEMPT_WIDTH-1:0] attempt);
      logic found;
      found = 1'b0;
      for (int unsigned index = 0; index < FLIGHT_COUNT; index++) begin
        if (JOB_INDEX_WIDTH'(index - u_bit.read_index) < u_bit.count &&
            u_bit.entries[index] == job &&
            u_bit_tag.entries[index][CONTEXT_WIDTH+:ATTEMPT_WIDTH] == attempt) begin
          found = 1'b1;
        end
      end
      return found;
    endfunction

    // Reports only from open windows
    logic line_allowed;
    logic acc_allowed;
    logic bit_allowed;
    int unsigned line_window;
    int unsigned acc_window;

    assign line_window = window(line_flag_job, line_flag_attempt);
    assign acc_window = window(acc_flag_job, acc_flag_attempt);
    assign line_allowed = (real_open[line_window] || spec_open[line_window]) &&
        window_context[line_window] == line_flag_context;
    assign acc_allowed = (real_open[acc_window] || spec_open[acc_window]) &&
        window_context[acc_window] == acc_flag_context;
    assign bit_allowed = bit_window(bit_flag_job, bit_flag_attempt, bit_flag_context);

    always_comb begin
      if (rst_n) begin
        if (line_flag_go) assume (line_allowed);
        if (acc_flag_go) assume (acc_allowed);
        if (bit_flag_go) assume (bit_allowed);
      end
    end

    // The line phase before a bit phase has drained before that bit phase's verdict, which is
    // what lets an OK completion skip the drain of its last line phase
    a_line_drained :
    assert property (@(posedge clk) !rst_n || !g_soft.line_verdict ||
        !real_open[verdict_window]);

    // Taint of the current attempt of each job. A report of a speculative line phase is held
    // until its verdict, and a report that either line phase may have sent counts as a real one.
    logic [FLIGHT_COUNT-1:0] tainted;
    logic [FLIGHT_COUNT-1:0] flag_held;
    logic [FLIGHT_COUNT-1:0] hit_real;
    logic [FLIGHT_COUNT-1:0] hit_spec;
    logic [FLIGHT_COUNT-1:0] hit_any;
    logic [FLIGHT_COUNT-1:0] verdict_bad;
    logic [FLIGHT_COUNT-1:0] verdict_good;

    always_comb begin
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        int unsigned current;
        current = window(JOB_INDEX_WIDTH'(job), job_attempt[job]);
        hit_real[job] = 1'b0;
        hit_spec[job] = 1'b0;
        hit_any[job] = 1'b0;
        if (line_parity.valid && line_flag_job == JOB_INDEX_WIDTH'(job) &&
            line_flag_attempt == job_attempt[job]) begin
          hit_any[job] = 1'b1;
          if (real_open[current]) hit_real[job] = 1'b1;
          else if (spec_pending[current]) hit_spec[job] = 1'b1;
        end
        if (acc_parity.valid && acc_flag_job == JOB_INDEX_WIDTH'(job) &&
            acc_flag_attempt == job_attempt[job]) begin
          hit_any[job] = 1'b1;
          if (real_open[current]) hit_real[job] = 1'b1;
          else if (spec_pending[current]) hit_spec[job] = 1'b1;
        end
        if (bit_parity.valid && bit_flag_job == JOB_INDEX_WIDTH'(job) &&
            bit_flag_attempt == job_attempt[job]) begin
          hit_any[job] = 1'b1;
          hit_real[job] = 1'b1;
        end
        verdict_bad[job] = soft_verdict.valid && soft_verdict.job == JOB_INDEX_WIDTH'(job) &&
            soft_verdict.attempt == job_attempt[job] && !soft_verdict.zero;
        verdict_good[job] = soft_verdict.valid && soft_verdict.job == JOB_INDEX_WIDTH'(job) &&
            soft_verdict.attempt == job_attempt[job] && soft_verdict.zero;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tainted <= '0;
        flag_held <= '0;
      end else begin
        for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
          if (fresh[job]) begin
            tainted[job] <= 1'b0;
            flag_held[job] <= 1'b0;
          end else begin
            if (hit_real[job] || ((flag_held[job] || hit_spec[job]) && verdict_bad[job])) begin
              tainted[job] <= 1'b1;
            end
            if (verdict_bad[job] || verdict_good[job]) begin
              flag_held[job] <= 1'b0;
            end else if (hit_spec[job]) begin
              flag_held[job] <= 1'b1;
            end
          end
        end
      end
    end

    // Restart limit latched at dispatch, and the restarts each job made
    logic [FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] latched;
    logic [FLIGHT_COUNT-1:0][  COUNT_WIDTH-1:0] restarts;

    always_ff @(posedge clk) begin
      if (dispatch_take) begin
        latched[dispatch.job] <= restart_limit;
        restarts[dispatch.job] <= '0;
      end
      if (restart_pick) begin
        restarts[restart_pick_job] <= restarts[restart_pick_job] + 1'b1;
      end
    end

    // A corrupt attempt never completes OK: an OK record needs an untainted attempt with no
    // report held and no window left open that feeds its result
    done_t                       rec;
    logic  [JOB_INDEX_WIDTH-1:0] rec_job;
    int unsigned                 rec_window;

    assign rec = soft_done.rec;
    assign rec_job = rec.job;
    assign rec_window = window(rec_job, job_attempt[rec_job]);

    a_corrupt_not_ok :
    assert property (@(posedge clk) !rst_n || !(soft_done.valid && rec.status == STATUS_OK) ||
        (!tainted[rec_job] && !flag_held[rec_job] && !real_open[rec_window] &&
         !spec_pending[rec_window] && !bit_window_any(
        rec_job, job_attempt[rec_job]
    )));

    // A restart stays within the limit latched at dispatch, and every record reports the
    // restarts made
    a_restart_limit :
    assert property (@(posedge clk) !rst_n || !restart_pick ||
        (flag_held[restart_pick_job] == 1'b0 && restarts[restart_pick_job] <
         COUNT_WIDTH'(latched[restart_pick_job]) && g_soft.entered[restart_pick_job] &&
         !held_handed[restart_pick_job]));
    a_restart_count :
    assert property (@(posedge clk) !rst_n || !soft_done.valid ||
        COUNT_WIDTH'(rec.restarts) == restarts[rec_job]);
    a_hard_restarts :
    assert property (@(posedge clk) !rst_n || !hard_done.valid || hard_done.rec.restarts == '0);

    // STATE_ERROR only for a tainted attempt of a job out of restarts, and with no result
    a_state_error_record :
    assert property (@(posedge clk) !rst_n || !(soft_done.valid &&
        rec.status == STATUS_STATE_ERROR) || (tainted[rec_job] &&
        restarts[rec_job] >= COUNT_WIDTH'(latched[rec_job]) && rec.stage == STAGE_NONE &&
        rec.iterations == '0 && rec.corrected == '0 && !rec.retry));

    // A new attempt never takes a number whose windows are still open, so no late report of an
    // older attempt can be taken for one of the new attempt
    logic [FLIGHT_COUNT-1:0] number_free;

    always_comb begin
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        logic [ATTEMPT_WIDTH-1:0] next;
        int unsigned              next_window;
        next = job_attempt[job] + 1'b1;
        next_window = window(JOB_INDEX_WIDTH'(job), next);
        number_free[job] = !real_open[next_window] && !spec_open[next_window] &&
            !bit_window_any(JOB_INDEX_WIDTH'(job), next);
      end
    end

    a_attempt_fresh :
    assert property (@(posedge clk) !rst_n || (fresh & ~number_free) == '0);

    // A report that names an older attempt, or that arrives after a restart has started a new
    // one, never makes the current attempt corrupt. The unit matches reports and takes verdicts
    // a cycle after they arrive.
    logic [FLIGHT_COUNT-1:0] cause_previous;
    logic [FLIGHT_COUNT-1:0] held_bad_previous;

    always_ff @(posedge clk) begin
      cause_previous <= rst_n ? hit_any & ~fresh : '0;
      held_bad_previous <= rst_n ? (flag_held | hit_spec) & verdict_bad & ~fresh : '0;
    end

    a_flags_registered :
    assert property (@(posedge clk) !rst_n || u_jobq.u_soft.u_flags.flags == flags_previous);
    a_stale_dropped :
    assert property (@(posedge clk) !rst_n ||
        (u_jobq.u_soft.job_corrupt_now & ~cause_previous & ~held_bad_previous) == '0);

    // Invariants for the induction: the unit's restart counts and latched limits equal the
    // shadows, the unit sees each taint a cycle after the shadow, the windows agree with the
    // phases in flight and the drain counts, and the line phase before a bit phase that waits
    // for its verdict has drained for as long as that bit phase has waited, and two cycles more
    logic counts_kept;

    always_comb begin
      counts_kept = 1'b1;
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        counts_kept = counts_kept &&
            u_jobq.u_soft.u_restart.drain[job] <= DRAIN_WIDTH'(DRAIN_START);
        if (held[job]) begin
          counts_kept = counts_kept && u_jobq.job_limit[job] == latched[job] &&
              COUNT_WIDTH'(u_jobq.job_restarts[job]) == restarts[job] &&
              restarts[job] <= COUNT_WIDTH'(latched[job]);
          if (!g_soft.entered[job]) begin
            counts_kept = counts_kept && restarts[job] == '0;
          end
        end
      end
    end

    a_parity_counts :
    assert property (@(posedge clk) !rst_n || counts_kept);

    logic taint_kept;

    always_comb begin
      taint_kept = 1'b1;
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        if (held[job]) begin
          taint_kept = taint_kept &&
              (!tainted[job] || u_jobq.job_corrupt[job] || u_jobq.u_soft.job_corrupt_now[job]) &&
              (!u_jobq.job_held[job] || flag_held[job] || g_soft.verdict_queued[job]) &&
              (!flag_held[job] || u_jobq.job_held[job] || u_jobq.u_soft.u_restart.line_spec[job] ||
               u_jobq.job_corrupt[job] || u_jobq.u_soft.job_corrupt_now[job]) &&
              (!flag_held[job] || (g_soft.verdict_due[job] &&
               spec_pending[window(JOB_INDEX_WIDTH'(job), job_attempt[job])]));
        end
      end
    end

    a_parity_taint :
    assert property (@(posedge clk) !rst_n || taint_kept);

    localparam int unsigned WINDOW_CLAUSES = 7;

    logic [WINDOW_CLAUSES-1:0] windows_kept;

    always_comb begin
      windows_kept = '1;
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        int unsigned current;
        current = window(JOB_INDEX_WIDTH'(job), job_attempt[job]);
        if (held[job] && !g_soft.loaded[job]) begin
          windows_kept[4] = windows_kept[4] && !real_open[current] && !spec_open[current] &&
              !bit_window_any(JOB_INDEX_WIDTH'(job), job_attempt[job]);
          for (int unsigned source = 0; source < 3; source++) begin
            windows_kept[4] = windows_kept[4] && !(flags_previous[source].valid &&
                flags_previous[source].job == JOB_INDEX_WIDTH'(job) &&
                flags_previous[source].attempt == job_attempt[job]);
          end
        end
      end
      // A job that ended without an abort has no window of its attempt left that feeds a result
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        int unsigned current;
        current = window(JOB_INDEX_WIDTH'(job), job_attempt[job]);
        if ((!held[job] || (g_soft.soft_state[job] == SOFT_DONE &&
             !g_soft.restarting[job])) && !g_soft.aborted[job]) begin
          windows_kept[4] = windows_kept[4] && !real_open[current] && !spec_pending[current] &&
              !bit_window_any(JOB_INDEX_WIDTH'(job), job_attempt[job]);
        end
      end
      // Registered reports keep the store and phase of their source
      windows_kept[5] = windows_kept[5] && (!flags_previous[0].valid ||
          (!flags_previous[0].bit_phase && (flags_previous[0].store == STORE_CHAN ||
           flags_previous[0].store == STORE_LLR))) && (!flags_previous[1].valid ||
          (!flags_previous[1].bit_phase && flags_previous[1].store == STORE_BUNDLE)) &&
          (!flags_previous[2].valid || (flags_previous[2].bit_phase &&
           (flags_previous[2].store == STORE_MSG || flags_previous[2].store == STORE_BUNDLE)));
      // A registered bit report names a bit phase that waited for its verdict a cycle before
      if (flags_previous[2].valid) begin
        windows_kept[5] = windows_kept[5] && (bit_window_any(
            flags_previous[2].job, flags_previous[2].attempt) || (g_soft.verdict_previous &&
            g_soft.verdict_previous_job == flags_previous[2].job &&
            g_soft.verdict_previous_attempt == flags_previous[2].attempt));
      end
      // A registered line or accumulator report names a window that was open a cycle before
      for (int unsigned source = 0; source < 2; source++) begin
        int unsigned flagged;
        flagged = window(flags_previous[source].job, flags_previous[source].attempt);
        if (flags_previous[source].valid) begin
          windows_kept[5] = windows_kept[5] &&
              (real_age[flagged] <= WINDOW_AGE_WIDTH'(PARITY_DRAIN + 1) ||
               spec_age[flagged] <= WINDOW_AGE_WIDTH'(PARITY_DRAIN + 1)) &&
              window_context[flagged] == flags_previous[source].context_id;
        end
      end
      for (int unsigned index = 0; index < WINDOW_COUNT; index++) begin
        windows_kept[0] = windows_kept[0] && (32'(window_context[index]) < CONTEXT_COUNT ||
            (real_age[index] > WINDOW_AGE_WIDTH'(PARITY_DRAIN + 1) &&
             spec_age[index] > WINDOW_AGE_WIDTH'(PARITY_DRAIN + 1)));
      end
      // A running window belongs to the line phase in flight on its context
      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        if (line_flight[index]) begin
          windows_kept[0] = windows_kept[0] &&
              window_context[window(flight_job[index], flight_attempt[index])] ==
              CONTEXT_WIDTH'(index);
        end
        for (int unsigned other = index + 1; other < CONTEXT_COUNT; other++) begin
          windows_kept[0] = windows_kept[0] && !(line_flight[index] && line_flight[other] &&
              flight_job[index] == flight_job[other] &&
              flight_attempt[index] == flight_attempt[other]);
        end
      end
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        for (int unsigned attempt = 0; attempt < ATTEMPT_COUNT; attempt++) begin
          int unsigned index;
          index = job * ATTEMPT_COUNT + attempt;
          windows_kept[1] = windows_kept[1] && (!spec_pending[index] || (spec_open[index] &&
              held[job] && g_soft.verdict_due[job] &&
              job_attempt[job] == ATTEMPT_WIDTH'(attempt)));
          windows_kept[2] = windows_kept[2] && real_age[index] <= WINDOW_CLOSED &&
              spec_age[index] <= WINDOW_CLOSED && (real_age[index] != '0 || flying[index]) &&
              (spec_age[index] != '0 || flying[index]) &&
              (!flying[index] || real_age[index] == '0 || spec_age[index] == '0) &&
              !(real_age[index] == '0 && spec_age[index] == '0);
          if (held[job] && job_attempt[job] == ATTEMPT_WIDTH'(attempt) &&
              real_age[index] <= WINDOW_AGE_WIDTH'(PARITY_DRAIN + 1) && real_age[index] != '0 &&
              !g_soft.verdict_queued[job]) begin
            windows_kept[3] = windows_kept[3] && 32'(u_jobq.u_soft.u_restart.drain[job]) +
                32'(real_age[index]) >= PARITY_DRAIN + 2;
          end
        end
      end
      // The real window of a bit phase's own line phase ages at least as fast as that bit
      // phase waits for its verdict
      for (int unsigned index = 0; index < FLIGHT_COUNT; index++) begin
        if (JOB_INDEX_WIDTH'(index - u_bit.read_index) < u_bit.count) begin
          int unsigned own;
          own = window(u_bit.entries[index], u_bit_tag.entries[index][CONTEXT_WIDTH+:ATTEMPT_WIDTH]);
          windows_kept[6] = windows_kept[6] && !running[own] && (real_age[own] == WINDOW_CLOSED ||
              32'(real_age[own]) >= 32'(u_bit.age[index]) + 2);
        end
      end
      if (bit_phase.start) begin
        windows_kept[6] = windows_kept[6] &&
            !running[window(bit_phase.job, bit_phase.attempt)] &&
            real_age[window(bit_phase.job, bit_phase.attempt)] >= WINDOW_AGE_WIDTH'(2);
      end
    end

    for (genvar clause = 0; clause < WINDOW_CLAUSES; clause++) begin : g_windows
      a_parity_windows :
      assert property (@(posedge clk) !rst_n || windows_kept[clause]);
    end

    // Reachability
    if (!DEEP_COVER) begin : g_shallow
      c_error_event :
      cover property (@(posedge clk) rst_n && state_error.valid);
    end else begin : g_deep
      c_restart :
      cover property (@(posedge clk) rst_n && restart_pick);
      c_state_error :
      cover property (@(posedge clk) rst_n && soft_done.valid &&
          rec.status == STATUS_STATE_ERROR);
      c_spec_held :
      cover property (@(posedge clk) rst_n && flag_held != '0);
    end
  end

  // Without flags nothing turns corrupt, restarts or counts an error
  if (!FLAGS) begin : g_quiet
    logic quiet;

    always_comb begin
      quiet = u_jobq.job_corrupt == '0 && u_jobq.job_held == '0 && u_jobq.job_counted == '0 &&
          u_jobq.u_soft.event_pending == '0 && u_jobq.u_soft.u_restart.tail_pending == '0 &&
          u_jobq.u_soft.u_restart.station == '0 &&
          !u_jobq.u_soft.load_from_restart && !state_error.valid &&
          !u_jobq.u_soft.u_flags.flags[0].valid && !u_jobq.u_soft.u_flags.flags[1].valid &&
          !u_jobq.u_soft.u_flags.flags[2].valid;
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        quiet = quiet && u_jobq.soft_state[job] != SOFT_RESTART &&
            (!held[job] || !u_jobq.u_soft.outcome[job].state_error) &&
            u_jobq.job_restarts[job] == '0;
      end
    end

    a_parity_quiet :
    assert property (@(posedge clk) !rst_n || quiet);
  end

  // Soft progress. The loader takes a request and gives a load verdict, each ring controller
  // reports done and the remainder engine gives a due verdict, each within FAIR_LIMIT idle cycles.
  if (SOFT && PROGRESS) begin : g_soft_progress
    localparam int unsigned STAGE_BOUND = 1;
    localparam int unsigned LOAD_BOUND = 1 + FAIR_LIMIT;
    localparam int unsigned SOFT_RECORD_BOUND = OFFER_BOUND;
    localparam int unsigned SOFT_OFFER_BOUND = SOFT_OFFER_LIMIT;
    localparam int unsigned COUNT_WIDTH = ITER_WIDTH + 1;

    logic [FAIR_WIDTH-1:0] load_wait;
    logic [FAIR_WIDTH-1:0] load_verdict_wait;
    logic [FAIR_WIDTH-1:0] line_done_wait;
    logic [FAIR_WIDTH-1:0] bit_done_wait;
    logic [FAIR_WIDTH-1:0] soft_wait;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        load_wait <= '0;
        load_verdict_wait <= '0;
        line_done_wait <= '0;
        bit_done_wait <= '0;
        soft_wait <= '0;
      end else begin
        load_wait <= load.valid && !load_go ? load_wait + 1'b1 : '0;
        load_verdict_wait <= !load_empty && !load_verdict_go ? load_verdict_wait + 1'b1 : '0;
        line_done_wait <= u_line_ring.head_ready && !line_done_go ? line_done_wait + 1'b1 : '0;
        bit_done_wait <= u_bit_ring.head_ready && !bit_done_go ? bit_done_wait + 1'b1 : '0;
        soft_wait <= bit_verdict_ready && !soft_go ? soft_wait + 1'b1 : '0;
      end
    end

    always_comb begin
      if (rst_n) begin
        assume (load_wait < FAIR_LIMIT || load_go);
        assume (load_verdict_wait < FAIR_LIMIT || load_verdict_go);
        assume (line_done_wait < FAIR_LIMIT || line_done_go);
        assume (bit_done_wait < FAIR_LIMIT || bit_done_go);
        assume (soft_wait < FAIR_LIMIT || soft_go);
      end
    end

    // Each soft station answers within a bound: the stage start of a closed job, the load
    // request of a ready job while the channel ring is free, a phase for every bound context
    // whose job has one to run, the binding of a waiting job while a context may be taken, the
    // record of a finished head and the hand-over of that record
    logic                      stage_due;
    logic                      load_due;
    logic [ CONTEXT_COUNT-1:0] runnable;
    logic [ CONTEXT_COUNT-1:0] served;
    logic                      bind_due;
    logic                      record_due;
    logic [SOFT_AGE_WIDTH-1:0] stage_age;
    logic [SOFT_AGE_WIDTH-1:0] load_age;
    logic [SOFT_AGE_WIDTH-1:0] phase_age        [CONTEXT_COUNT];
    logic [SOFT_AGE_WIDTH-1:0] bind_age;
    logic [SOFT_AGE_WIDTH-1:0] soft_record_age;
    logic [SOFT_AGE_WIDTH-1:0] soft_offer_age;
    logic [ CONTEXTS_WIDTH:0]  occupied;

    assign stage_due = u_jobq.u_soft.start_valid &&
        job_closed[u_jobq.u_soft.start_job] &&
        u_jobq.soft_state[u_jobq.u_soft.start_job] == SOFT_START;
    assign load_due = u_jobq.u_soft.load_entry &&
        u_jobq.soft_state[u_jobq.u_soft.order_job] == SOFT_READY &&
        !job_result[u_jobq.u_soft.order_job].aborted && g_soft.ring_state == RING_FREE;
    assign record_due = u_jobq.u_soft.u_done.head_ready;

    always_comb begin
      occupied = '0;
      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        logic [JOB_INDEX_WIDTH-1:0] job;
        job = g_soft.context_job[index];
        runnable[index] = g_soft.context_bound[index] && !line_flight[index] &&
            !bit_flight[index] && held[job] && !g_soft.aborted[job] &&
            !g_soft.job_corrupt[job] && !g_soft.soft_zero_seen[job] &&
            ((g_soft.lines[job] == g_soft.bits[job] &&
              g_soft.bits[job] < COUNT_WIDTH'(g_soft.kmax[job])) ||
             (g_soft.lines[job] == g_soft.bits[job] + 1'b1 && !g_soft.verdict_due[job]));
        served[index] = (line_phase.start && line_phase.context_id == CONTEXT_WIDTH'(index)) ||
            (bit_phase.start && bit_phase.context_id == CONTEXT_WIDTH'(index));
        occupied = occupied + (CONTEXTS_WIDTH + 1)'(g_soft.context_bound[index] ||
            g_soft.context_busy[index]);
      end
    end

    assign bind_due = g_soft.ring_state == RING_WAITING && !g_soft.aborted[g_soft.ring_job] &&
        occupied < {1'b0, admit.contexts};

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_age <= '0;
        load_age <= '0;
        phase_age <= '{default: '0};
        bind_age <= '0;
        soft_record_age <= '0;
        soft_offer_age <= '0;
      end else begin
        stage_age <= stage_due && !u_jobq.u_soft.start_advance ? stage_age + 1'b1 : '0;
        load_age  <= load_due && !load_take ? load_age + 1'b1 : '0;
        for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
          phase_age[index] <= runnable[index] && !served[index] ? phase_age[index] + 1'b1 : '0;
        end
        bind_age <= bind_due && !g_soft.line_bind ? bind_age + 1'b1 : '0;
        soft_record_age <= record_due && !u_jobq.u_soft.head_advance ? soft_record_age + 1'b1 : '0;
        soft_offer_age  <= soft_done.valid && !soft_done.ready ? soft_offer_age + 1'b1 : '0;
      end
    end

    a_stage_progress :
    assert property (@(posedge clk) !rst_n || stage_age <= SOFT_AGE_WIDTH'(STAGE_BOUND));
    a_load_progress :
    assert property (@(posedge clk) !rst_n || load_age <= SOFT_AGE_WIDTH'(LOAD_BOUND));
    for (genvar index = 0; index < CONTEXT_COUNT; index++) begin : g_phase
      a_phase_progress :
      assert property (@(posedge clk) !rst_n ||
          phase_age[index] <= SOFT_AGE_WIDTH'(SOFT_PHASE_BOUND));
    end
    a_bind_progress :
    assert property (@(posedge clk) !rst_n || bind_age <= SOFT_AGE_WIDTH'(SOFT_BIND_BOUND));
    a_soft_record_progress :
    assert property (@(posedge clk) !rst_n ||
        soft_record_age <= SOFT_AGE_WIDTH'(SOFT_RECORD_BOUND));
    a_soft_offer_progress :
    assert property (@(posedge clk) !rst_n || soft_offer_age <= SOFT_AGE_WIDTH'(SOFT_OFFER_BOUND));
  end

  // Restart progress. A corrupt job that is not aborted has the load request of its next attempt
  // taken, or ends as STATE_ERROR or PROFILE_ERROR, within SOFT_RESTART_BOUND cycles. Cycles with
  // the channel ring taken are not counted, as for a_load_progress.
  if (SOFT && FLAGS && PROGRESS) begin : g_restart_progress
    logic [FLIGHT_COUNT-1:0]                     waiting;
    logic [FLIGHT_COUNT-1:0][SOFT_AGE_WIDTH-1:0] restart_age;

    always_comb begin
      for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
        waiting[job] = held[job] && !job_result[job].aborted &&
            (u_jobq.job_corrupt[job] || u_jobq.soft_state[job] == SOFT_RESTART ||
             u_jobq.u_soft.restart_owned[job]) &&
            !(u_jobq.soft_state[job] == SOFT_DONE && (u_jobq.u_soft.outcome[job].profile_error ||
              u_jobq.u_soft.outcome[job].state_error)) &&
            !(load_take && u_jobq.u_soft.load_from_restart &&
              u_jobq.load_job == JOB_INDEX_WIDTH'(job));
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        restart_age <= '0;
      end else begin
        for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
          if (!waiting[job]) begin
            restart_age[job] <= '0;
          end else if (g_soft.ring_state == RING_FREE) begin
            restart_age[job] <= restart_age[job] + 1'b1;
          end
        end
      end
    end

    for (genvar job = 0; job < FLIGHT_COUNT; job++) begin : g_job
      a_restart_progress :
      assert property (@(posedge clk) !rst_n ||
          restart_age[job] <= SOFT_AGE_WIDTH'(SOFT_RESTART_BOUND));
    end
  end

  // Reachability of the cases above, hard path
  if (!SOFT) begin : g_hard_cover
    c_hard_ok :
    cover property (@(posedge clk) rst_n && watch_complete &&
        hard_done.complete_rec.source == SOURCE_HARD_STAGING);
    c_encode_ok :
    cover property (@(posedge clk) rst_n && watch_complete &&
        hard_done.complete_rec.source == SOURCE_ENC_STAGING);
    c_aborted :
    cover property (@(posedge clk) rst_n && watch_handover && offered.status == STATUS_ABORTED);
    c_order :
    cover property (@(posedge clk) rst_n && watch_complete && later_behind_complete);
    c_all_busy :
    cover property (@(posedge clk) rst_n && held == '1);
    c_queues_full :
    cover property (@(posedge clk) rst_n && held == '1 && u_jobq.pending_full &&
        pending_entries[0].invalid == 1'b0 && pending_entries[15].invalid == 1'b0);
    c_invalid_record :
    cover property (@(posedge clk) rst_n && handover && !handover_rec.bound);
  end

endmodule

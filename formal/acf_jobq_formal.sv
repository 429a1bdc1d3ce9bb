// Formal harness of job tracking
//
// The unit runs against small models of its neighbours: an ingress that closes the passes of
// dispatched jobs in dispatch order, hard and encoder verdict sources that answer in pass 0 order,
// and an output unit that holds one record at a time, as acf_out does. Every free choice of these
// models is a port of this module. We watch two host tags through admission, hand-over and
// completion, and keep a shadow of each job index. With PROGRESS set, every model answers within
// FAIR_LIMIT idle cycles, and each stage of the unit must answer within a bound.
// The proof covers the hard path only. The profile never enables a soft stage, so no job enters
// the soft path, and the loader, the ring controller and the soft verdict sources stay idle. The
// soft scheduler's own rules are checked in simulation by the unit bench and the bound checker.
module acf_jobq_formal
  import acf_pkg::*;
  import acf_jobq_pkg::*;
#(
    parameter bit          PROGRESS         = 1'b0,
    parameter int unsigned FAIR_LIMIT       = 1,
    parameter int unsigned TAG_SPAN         = 5,
    parameter int unsigned COMPLETION_BOUND = 14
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
    input logic                       enc_go,
    input logic                       accept_go,
    input logic                       complete_go,
    input logic                       complete_aborted,

    // Watched tags, held constant
    input logic [TAG_SPAN-1:0] watch_tag_low,
    input logic [TAG_SPAN-1:0] later_tag_low
);

  localparam int unsigned DISPATCH_BOUND = 2 + FAIR_LIMIT;
  localparam int unsigned OFFER_BOUND = 2 * FAIR_LIMIT;
  localparam int unsigned RECORD_BOUND = OFFER_BOUND;
  localparam int unsigned AGE_WIDTH = $clog2(DISPATCH_BOUND + OFFER_BOUND + 1) + 1;
  localparam int unsigned QUIET_WIDTH = 6;
  localparam int unsigned FAIR_WIDTH = $clog2(FAIR_LIMIT + 1) + 1;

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
  acf_phase_if phase ();
  acf_done_if hard_done ();
  acf_done_if soft_done ();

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
      .phase       (phase),
      .hard_done   (hard_done),
      .soft_done   (soft_done)
  );

  // Register file: free admission banks and holds, profile answer one cycle after the request
  logic [WORD_WIDTH-1:0] profile_word;

  assign admit.admission_bank = admission_bank;
  assign admit.slot_hold = slot_hold;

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
      .count    ()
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
      .count    ()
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
      .count    ()
  );

  assign hard_verdict.valid = rst_n && !hard_empty && hard_go;
  assign hard_verdict.job = hard_job;
  assign hard_verdict.zero = hard_zero;
  assign hard_verdict.corrected = hard_corrected;
  assign enc_verdict.valid = rst_n && !enc_empty && enc_go;
  assign enc_verdict.job = enc_job;
  assign enc_verdict.zero = 1'b1;
  assign enc_verdict.corrected = '0;

  // Output unit: takes a record when idle or in its completion handshake
  logic  out_busy;
  done_t out_rec;
  logic  complete_now;
  logic  handover;

  assign complete_now = rst_n && out_busy && complete_go;
  assign hard_done.ready = rst_n && accept_go && (!out_busy || complete_now);
  assign handover = hard_done.valid && hard_done.ready;
  assign hard_done.complete_valid = complete_now;
  assign hard_done.complete_rec = complete_aborted && out_rec.owner ? aborted_record(
      out_rec
  ) : out_rec;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_busy <= 1'b0;
    end else if (handover) begin
      out_busy <= 1'b1;
    end else if (complete_now) begin
      out_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (handover) begin
      out_rec <= hard_done.rec;
    end
  end

  // Soft path idle: no soft stage is enabled, see the assumption on the policy below
  assign soft_done.ready = rst_n && accept_go;
  assign soft_done.complete_valid = 1'b0;
  assign soft_done.complete_rec = '0;
  assign load.ready = 1'b0;
  assign load_verdict.valid = 1'b0;
  assign load_verdict.job = '0;
  assign load_verdict.zero = 1'b0;
  assign load_verdict.corrected = '0;
  assign soft_verdict.valid = 1'b0;
  assign soft_verdict.job = '0;
  assign soft_verdict.zero = 1'b0;
  assign soft_verdict.corrected = '0;
  assign phase.done = 1'b0;

  // Job index shadow
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      held_handed <= '0;
    end else begin
      if (hard_done.complete_valid && hard_done.complete_rec.bound) begin
        held[hard_done.complete_rec.job] <= 1'b0;
      end
      if (handover && hard_done.rec.bound) begin
        held_handed[hard_done.rec.job] <= 1'b1;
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
  assign watch_handover = handover && hard_done.rec.owner && hard_done.rec.tag == watch_tag;
  assign watch_complete = hard_done.complete_valid && hard_done.complete_rec.owner &&
      hard_done.complete_rec.tag == watch_tag;
  assign later_admit = admit.admit_valid && cmd_tag == later_tag;
  assign later_handover = handover && hard_done.rec.owner && hard_done.rec.tag == later_tag;
  assign later_complete = hard_done.complete_valid && hard_done.complete_rec.owner &&
      hard_done.complete_rec.tag == later_tag;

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
    record_previous <= hard_done.rec;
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
    assume (!profile_cfg[CFG_POLICY_LSB+POLICY_SOFT1] && !profile_cfg[CFG_POLICY_LSB+POLICY_SOFT3]);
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
        if (order_valid[index] && order_entries[index].bound &&
            order_entries[index].job == JOB_INDEX_WIDTH'(job)) begin
          index_places[job] = index_places[job] + 1'b1;
        end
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

  // Soft side empty, and the hard order never drops an entry
  logic soft_empty;

  always_comb begin
    soft_empty = u_jobq.soft_count == '0 && !u_jobq.soft_done_valid &&
        !u_jobq.u_soft.read_pending && !u_jobq.load_valid && !u_jobq.u_soft.slot_active &&
        !u_jobq.phase_start && u_jobq.u_soft.current_valid == '0 &&
        u_jobq.u_soft.queued_valid == '0 && u_jobq.u_order.dropped == '0 &&
        u_jobq.u_soft.u_order.start_pointer == u_jobq.u_soft.u_order.write_pointer &&
        u_jobq.u_soft.u_order.load_pointer == u_jobq.u_soft.u_order.write_pointer;
    soft_empty = soft_empty && (!u_jobq.u_dispatch.stage_valid ||
        (!u_jobq.u_dispatch.stage_plan.soft_next && u_jobq.u_dispatch.stage_plan.route != ROUTE_SOFT));
    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      soft_empty = soft_empty && (!held[job] ||
          (!job_result[job].soft_path && !job_info[job].plan.soft_next &&
           job_info[job].plan.route != ROUTE_SOFT));
    end
  end

  a_soft_empty :
  assert property (@(posedge clk) !rst_n || soft_empty);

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

  // Dispatch stage
  logic stage_matches;

  assign stage_matches = plan_matches(head_entry.encode, u_jobq.u_dispatch.stage_plan);

  a_stage_head :
  assert property (@(posedge clk) !rst_n || !u_jobq.u_dispatch.stage_valid ||
      (head_valid && !head_entry.invalid && stage_matches));
  a_response_head :
  assert property (@(posedge clk) !rst_n || !profile.rsp_valid ||
      (head_valid && !head_entry.invalid));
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
          order_entries[ORDER_INDEX_WIDTH'(order_read + place)].bound;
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
        if (out_busy && out_rec.bound) begin
          order_kept = order_kept && held_older[out_rec.job][order_queue_job[behind]];
        end
      end
    end
    if (out_busy && out_rec.bound && done_valid && done_rec.bound) begin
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
  assert property (@(posedge clk) !rst_n ||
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
  assert property (@(posedge clk) !rst_n || !later_handover || !later_behind_handover);
  a_order_complete :
  assert property (@(posedge clk) !rst_n || !later_complete || !later_behind_complete);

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

  // Offers hold still until taken, except that an abort may turn a waiting record into ABORTED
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
        accept_wait <= hard_done.valid && (!out_busy || complete_now) && !accept_go ?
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
        record_age <= u_jobq.u_order.head_ready && !u_jobq.u_order.load ? record_age + 1'b1 : '0;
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
        quiet_age <= outstanding && !hard_done.complete_valid ? quiet_age + 1'b1 : '0;
      end
    end

    a_completion_progress :
    assert property (@(posedge clk) !rst_n || quiet_age <= QUIET_WIDTH'(COMPLETION_BOUND));
  end

  // Reachability of the cases above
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
  cover property (@(posedge clk) rst_n && handover && !hard_done.rec.bound);

endmodule

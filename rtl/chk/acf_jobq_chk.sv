// Assertions for acf_jobq: admission, dispatch, the hard path and the completion records
module acf_jobq_chk
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Commands and admission
    input logic                   cmd_valid,
    input logic                   cmd_ready,
    input logic [  TAG_WIDTH-1:0] cmd_tag,
    input logic [ SLOT_WIDTH-1:0] cmd_slot,
    input logic [READS_WIDTH-1:0] cmd_reads,
    input logic [   OP_WIDTH-1:0] cmd_op,
    input logic [ SLOT_COUNT-1:0] admission_bank,
    input logic [ SLOT_COUNT-1:0] slot_hold,
    input logic                   admit_valid,
    input logic [ SLOT_WIDTH-1:0] admit_slot,
    input logic                   release_valid,
    input logic [ SLOT_WIDTH-1:0] release_slot,
    input logic                   release_bank,
    input logic [  TAG_COUNT-1:0] tag_live,
    input logic [ SLOT_COUNT-1:0] slot_mark,

    // Queues
    input logic                              push_valid,
    input logic                              pop,
    input logic                              head_valid,
    // verilator lint_off UNUSEDSIGNAL
    input pending_t                          head_entry,
    // verilator lint_on UNUSEDSIGNAL
    input logic                              pending_full,
    input logic      [PENDING_INDEX_WIDTH:0] pending_count,
    input logic      [    JOB_INDEX_WIDTH:0] flight_count,
    input logic                              order_push,
    input logic                              order_full,
    input logic      [     FLIGHT_COUNT-1:0] job_busy,
    // verilator lint_off UNUSEDSIGNAL
    input job_info_t [     FLIGHT_COUNT-1:0] job_info,
    // verilator lint_on UNUSEDSIGNAL

    input logic                 abort_valid,
    input logic [TAG_WIDTH-1:0] abort_tag,

    input logic                                     profile_req_valid,
    input logic                                     profile_rsp_valid,
    input logic                                     dispatch_rsp_valid,
    input logic [PROFILE_WORDS-1:0][WORD_WIDTH-1:0] profile_rsp_words,

    // Ingress
    input logic                                         dispatch_valid,
    input logic                                         dispatch_ready,
    input logic   [JOB_INDEX_WIDTH-1:0]                 dispatch_job,
    input logic   [      TAG_WIDTH-1:0]                 dispatch_tag,
    input logic   [     PASS_WIDTH-1:0]                 dispatch_pass_count,
    input op_e                                          dispatch_op,
    input route_e                                       dispatch_route,
    input code_e                                        dispatch_code,
    input logic   [      POS_WIDTH-1:0]                 dispatch_shortening,
    input logic   [  PENDING_DEPTH-1:0]                 waiting_valid,
    input logic   [  PENDING_DEPTH-1:0][ TAG_WIDTH-1:0] waiting_tag,
    input logic   [  PENDING_DEPTH-1:0][PASS_WIDTH-1:0] waiting_last_pass,
    input logic                                         close_valid,
    input logic   [JOB_INDEX_WIDTH-1:0]                 close_job,
    input logic   [     PASS_WIDTH-1:0]                 close_pass,
    input logic                                         close_last,
    input logic                                         close_framing_error,

    // Verdicts
    input logic                       hard_verdict_valid,
    input logic [JOB_INDEX_WIDTH-1:0] hard_verdict_job,
    input logic                       hard_verdict_zero,
    input logic [BIT_COUNT_WIDTH-1:0] hard_verdict_corrected,
    input logic [BIT_COUNT_WIDTH-1:0] hard_verdict_up,
    input logic                       enc_verdict_valid,
    input logic [JOB_INDEX_WIDTH-1:0] enc_verdict_job,

    // Output unit
    input logic  done_valid,
    input logic  done_ready,
    input done_t done_rec,
    input logic  soft_done_valid,
    input logic  soft_done_ready,
    input done_t soft_done_rec,
    input logic  hard_complete_valid,
    input done_t hard_complete_rec,
    input logic  soft_complete_valid,
    input done_t soft_complete_rec
);

  // Failures, counted for the testbench summary
  int unsigned failures = 0;

  function automatic void failed(string name);
    failures++;
    $error("acf_jobq_chk: %s failed at %0t", name, $time);
  endfunction

  // Shadow of owners and jobs in flight
  logic   [    TAG_COUNT-1:0]                 owner;
  logic   [    TAG_COUNT-1:0]                 bank_of_tag;
  logic   [ FLIGHT_COUNT-1:0]                 verdict_seen;
  logic   [ FLIGHT_COUNT-1:0]                 verdict_zero;
  logic                                       complete_valid;
  // verilator lint_off UNUSEDSIGNAL
  done_t                                      complete_rec;
  // verilator lint_on UNUSEDSIGNAL
  logic                                       done_hold;
  logic                                       done_hit;
  done_t                                      done_previous;

  logic   [JOB_INDEX_WIDTH:0]                 busy_count;

  // Shadow of each job index
  logic   [ FLIGHT_COUNT-1:0]                 busy;
  logic   [ FLIGHT_COUNT-1:0]                 handed;
  logic   [ FLIGHT_COUNT-1:0][ TAG_WIDTH-1:0] job_tag;
  route_e                                     job_route      [FLIGHT_COUNT];
  logic   [ FLIGHT_COUNT-1:0][PASS_WIDTH-1:0] job_passes;
  logic   [ FLIGHT_COUNT-1:0][PASS_WIDTH-1:0] next_pass;
  logic   [ FLIGHT_COUNT-1:0]                 framing_seen;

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

  assign busy_count = (JOB_INDEX_WIDTH + 1)'(unsigned'($countones(busy)));
  assign complete_valid = hard_complete_valid || soft_complete_valid;
  assign complete_rec = hard_complete_valid ? hard_complete_rec : soft_complete_rec;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner <= '0;
      verdict_seen <= '0;
      done_hold <= 1'b0;
    end else begin
      if (complete_valid && complete_rec.owner) begin
        owner[complete_rec.tag] <= 1'b0;
      end
      if (admit_valid) begin
        owner[cmd_tag] <= 1'b1;
        bank_of_tag[cmd_tag] <= admission_bank[cmd_slot];
      end

      if (hard_verdict_valid) begin
        verdict_seen[hard_verdict_job] <= 1'b1;
        verdict_zero[hard_verdict_job] <= hard_verdict_zero;
      end
      if (enc_verdict_valid) begin
        verdict_seen[enc_verdict_job] <= 1'b1;
        verdict_zero[enc_verdict_job] <= 1'b1;
      end
      if (dispatch_valid && dispatch_ready) begin
        verdict_seen[dispatch_job] <= 1'b0;
      end

      done_hold <= done_valid && !done_ready;
    end
    done_hit <= abort_valid && done_rec.owner && done_rec.tag == abort_tag;
    done_previous <= stale_marked(done_rec, slot_mark);
  end

  // Waiting list against the offer and the jobs in flight
  logic offer_waiting;
  logic waiting_clash;

  always_comb begin
    offer_waiting = 1'b0;
    waiting_clash = 1'b0;
    for (int unsigned index = 0; index < PENDING_DEPTH; index++) begin
      if (waiting_valid[index]) begin
        offer_waiting = offer_waiting || (waiting_tag[index] == dispatch_tag &&
            waiting_last_pass[index] == dispatch_pass_count - 1'b1);
        for (int unsigned other = index + 1; other < PENDING_DEPTH; other++) begin
          waiting_clash = waiting_clash ||
              (waiting_valid[other] && waiting_tag[other] == waiting_tag[index]);
        end
        for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
          waiting_clash = waiting_clash || (busy[job] && next_pass[job] != job_passes[job] &&
              job_tag[job] == waiting_tag[index]);
        end
      end
    end
  end

  // Command port
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      {cmd_tag, cmd_slot, cmd_reads, cmd_op}
  ))
  else failed("a_cmd_stable");
  a_cmd_full :
  assert property (@(posedge clk) disable iff (!rst_n) pending_full |-> !cmd_ready)
  else failed("a_cmd_full");
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) slot_hold[cmd_slot] |-> !cmd_ready)
  else failed("a_cmd_hold");
  a_admit_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
    admit_valid |-> cmd_valid && cmd_ready && admit_slot == cmd_slot)
  else failed("a_admit_handshake");
  a_admit_live :
  assert property (@(posedge clk) disable iff (!rst_n) tag_live[cmd_tag] |-> !admit_valid)
  else failed("a_admit_live");
  a_live_owners :
  assert property (@(posedge clk) disable iff (!rst_n) tag_live == owner)
  else failed("a_live_owners");

  // Queues
  a_pending_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !pending_full)
  else failed("a_pending_overflow");
  a_pending_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else failed("a_pending_underflow");
  a_pending_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending_count <= (PENDING_INDEX_WIDTH + 1)'(PENDING_DEPTH))
  else failed("a_pending_count");
  a_order_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> !order_full)
  else failed("a_order_overflow");
  a_flight_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_busy == busy && flight_count == busy_count)
  else failed("a_flight_count");

  // Profile read
  a_profile_latency :
  assert property (@(posedge clk) disable iff (!rst_n) profile_req_valid |=> profile_rsp_valid)
  else failed("a_profile_latency");

  // Dispatch
  a_dispatch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dispatch_valid && !dispatch_ready |=> dispatch_valid && $stable(
      {dispatch_job, dispatch_tag, dispatch_pass_count, dispatch_op, dispatch_route,
       dispatch_code, dispatch_shortening}
  ))
  else failed("a_dispatch_stable");
  a_dispatch_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    dispatch_valid && dispatch_ready |-> !busy[dispatch_job])
  else failed("a_dispatch_free");
  a_dispatch_owner :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_valid |-> tag_live[dispatch_tag])
  else failed("a_dispatch_owner");
  a_dispatch_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
    dispatch_valid |-> dispatch_pass_count == PASSES_ONE ||
        (dispatch_pass_count == PASSES_THREE && dispatch_op == OP_DECODE))
  else failed("a_dispatch_passes");
  // The offer is a register, loaded a cycle ahead from the job indices and the completion order
  a_dispatch_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    dispatch_valid |-> head_valid && !head_entry.invalid && !job_busy[dispatch_job] && !order_full)
  else failed("a_dispatch_room");
  // The ingress holds a first beat of the offered job only while the job is in the waiting list
  a_dispatch_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_valid |-> offer_waiting)
  else failed("a_dispatch_waiting");

  // The ingress names a job by its tag alone, among the waiting jobs and the dispatched ones with
  // passes left
  a_waiting_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !waiting_clash)
  else failed("a_waiting_unique");

  for (genvar index = 0; index < PENDING_DEPTH; index++) begin : g_waiting
    a_waiting_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      waiting_valid[index] |-> owner[waiting_tag[index]])
    else failed("a_waiting_owner");
  end

  // Pass close events in pass order
  a_close_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    close_valid |-> busy[close_job] && close_pass == next_pass[close_job] &&
        close_last == (close_pass == job_passes[close_job] - 1'b1))
  else failed("a_close_busy");

  // Verdicts
  a_hard_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    hard_verdict_valid |-> busy[hard_verdict_job] && job_route[hard_verdict_job] == ROUTE_HARD &&
        !verdict_seen[hard_verdict_job])
  else failed("a_hard_verdict");
  a_enc_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_verdict_valid |-> busy[enc_verdict_job] && job_route[enc_verdict_job] == ROUTE_ENC &&
        !verdict_seen[enc_verdict_job])
  else failed("a_enc_verdict");

  // Records. A waiting record changes only by an offset write of its slot and an abort.
  a_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_hold |-> done_valid &&
        (done_rec == done_previous || (done_hit && done_rec == aborted_record(
      done_previous
  ))))
  else failed("a_done_stable");
  a_done_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && done_rec.bound |-> busy[done_rec.job] && !handed[done_rec.job] &&
        done_rec.owner && job_tag[done_rec.job] == done_rec.tag)
  else failed("a_done_job");
  a_done_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && done_rec.bound |-> next_pass[done_rec.job] == job_passes[done_rec.job])
  else failed("a_done_closed");
  a_done_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && done_rec.bound |-> done_rec.bank == bank_of_tag[done_rec.tag])
  else failed("a_done_bank");
  a_done_unbound :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && !done_rec.bound |-> !done_rec.owner && !done_rec.bank &&
        done_rec.status == STATUS_INVALID)
  else failed("a_done_unbound");
  a_done_ok_hard :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && done_rec.status == STATUS_OK && done_rec.stage == STAGE_HARD |->
        job_route[done_rec.job] == ROUTE_HARD && verdict_seen[done_rec.job] &&
        verdict_zero[done_rec.job])
  else failed("a_done_ok_hard");
  a_done_ok_route :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && done_rec.status == STATUS_OK |->
        (job_route[done_rec.job] == ROUTE_HARD && done_rec.stage == STAGE_HARD) ||
        (job_route[done_rec.job] == ROUTE_ENC && verdict_seen[done_rec.job]))
  else failed("a_done_ok_route");

  // Completion handshakes
  a_complete_one_path :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(hard_complete_valid && soft_complete_valid))
  else failed("a_complete_one_path");
  a_complete_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    complete_valid && complete_rec.bound |-> busy[complete_rec.job] &&
        job_tag[complete_rec.job] == complete_rec.tag)
  else failed("a_complete_once");
  a_complete_handed :
  assert property (@(posedge clk) disable iff (!rst_n)
    complete_valid && complete_rec.bound |-> handed[complete_rec.job])
  else failed("a_complete_handed");
  a_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid == (complete_valid && complete_rec.bound) &&
        (!release_valid || (release_slot == complete_rec.slot &&
        release_bank == bank_of_tag[complete_rec.tag])))
  else failed("a_release");

  // Hard-path order, verdict details and stage progress
  int unsigned                                         admitted;
  int unsigned                                         handed_last;
  int unsigned                                         admit_rank        [TAG_COUNT];
  logic        [FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] verdict_corrected;
  logic        [FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] verdict_up;
  logic                                                dispatch_due;
  logic                                                dispatch_unique;

  assign dispatch_due = head_valid && !head_entry.invalid && busy != '1 && !order_full;

  always_comb begin
    dispatch_unique = 1'b1;
    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      if (busy[job] && job_tag[job] == dispatch_tag) begin
        dispatch_unique = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admitted <= 0;
      handed_last <= 0;
    end else begin
      if (push_valid) begin
        admitted <= admitted + 1;
      end
      if (admit_valid) begin
        admit_rank[cmd_tag] <= admitted + 1;
      end
      if (done_valid && done_ready && done_rec.owner) begin
        handed_last <= admit_rank[done_rec.tag];
      end
    end
    if (hard_verdict_valid) begin
      verdict_corrected[hard_verdict_job] <= hard_verdict_corrected;
      verdict_up[hard_verdict_job] <= hard_verdict_up;
    end
  end

  a_dispatch_unique :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_valid |-> dispatch_unique)
  else failed("a_dispatch_unique");
  a_hard_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && done_ready && done_rec.owner |-> admit_rank[done_rec.tag] > handed_last)
  else failed("a_hard_order");
  a_done_ok_detail :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && done_rec.status == STATUS_OK |-> !framing_seen[done_rec.job] &&
        (done_rec.stage != STAGE_HARD || (done_rec.corrected == verdict_corrected[done_rec.job] &&
        done_rec.up == verdict_up[done_rec.job])))
  else failed("a_done_ok_detail");
  a_skip_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && head_entry.invalid && !order_full |-> pop)
  else failed("a_skip_invalid");
  // A soft stage start may take the profile port from dispatch, which costs up to two cycles
  a_dispatch_offer :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_due |-> ##[0:4] dispatch_valid)
  else failed("a_dispatch_offer");

  // Tracking fields. A bound job carries the limit of the profile read that gave its stage
  // decision, and INVALID records leave in admission order with a limit of zero. Every job is
  // marked stale by an accepted offset write of its slot in any cycle from its command handshake
  // on, the cycle of the handshake included, and the mark never clears while the job is live.
  localparam int unsigned INVALID_DEPTH = 32;
  localparam int unsigned INVALID_INDEX_WIDTH = $clog2(INVALID_DEPTH);

  logic [          TAG_COUNT-1:0]                  stale_of_tag;
  logic [          TAG_COUNT-1:0][ SLOT_WIDTH-1:0] slot_of_tag;
  logic [        LIMIT_WIDTH-1:0]                  offer_limit;
  logic [       FLIGHT_COUNT-1:0][LIMIT_WIDTH-1:0] limit_of_job;
  logic [      INVALID_DEPTH-1:0]                  invalid_stale;
  logic [      INVALID_DEPTH-1:0][ SLOT_WIDTH-1:0] invalid_slot;
  logic [INVALID_INDEX_WIDTH-1:0]                  invalid_write;
  logic [INVALID_INDEX_WIDTH-1:0]                  invalid_read;

  // Entries outside the INVALID queue are marked too, and a push overwrites them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      invalid_write <= '0;
      invalid_read  <= '0;
    end else begin
      for (int unsigned index = 0; index < INVALID_DEPTH; index++) begin
        if (slot_mark[invalid_slot[index]]) invalid_stale[index] <= 1'b1;
      end
      if (push_valid && !admit_valid) begin
        invalid_stale[invalid_write] <= slot_mark[cmd_slot];
        invalid_slot[invalid_write] <= cmd_slot;
        invalid_write <= invalid_write + 1'b1;
      end
      if (done_valid && done_ready && !done_rec.bound) begin
        invalid_read <= invalid_read + 1'b1;
      end
    end
    for (int unsigned tag = 0; tag < TAG_COUNT; tag++) begin
      if (owner[tag] && slot_mark[slot_of_tag[tag]]) stale_of_tag[tag] <= 1'b1;
    end
    if (admit_valid) begin
      stale_of_tag[cmd_tag] <= slot_mark[cmd_slot];
      slot_of_tag[cmd_tag]  <= cmd_slot;
    end
    if (dispatch_rsp_valid && !dispatch_valid) begin
      offer_limit <= profile_unpack(profile_rsp_words).limit;
    end
    if (dispatch_valid && dispatch_ready) begin
      limit_of_job[dispatch_job] <= offer_limit;
    end
  end

  a_done_tracking :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid |-> done_rec.bound ? done_rec.stale == stale_of_tag[done_rec.tag] &&
        done_rec.limit == limit_of_job[done_rec.job] :
        done_rec.stale == invalid_stale[invalid_read] && done_rec.limit == '0)
  else failed("a_done_tracking");
  a_soft_tracking :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_done_valid |-> soft_done_rec.stale == stale_of_tag[soft_done_rec.tag] &&
        soft_done_rec.limit == limit_of_job[soft_done_rec.job])
  else failed("a_soft_tracking");
  a_head_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && !head_entry.invalid |-> head_entry.stale == stale_of_tag[head_entry.tag])
  else failed("a_head_stale");

  a_done_stale_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && !done_ready && done_rec.stale |=> done_rec.stale)
  else failed("a_done_stale_kept");
  a_soft_stale_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_done_valid && !soft_done_ready && soft_done_rec.stale |=> soft_done_rec.stale)
  else failed("a_soft_stale_kept");

  for (genvar job = 0; job < FLIGHT_COUNT; job++) begin : g_job_stale
    logic freed;

    assign freed = (hard_complete_valid && hard_complete_rec.bound &&
                    hard_complete_rec.job == JOB_INDEX_WIDTH'(job)) ||
        (soft_complete_valid && soft_complete_rec.bound &&
         soft_complete_rec.job == JOB_INDEX_WIDTH'(job));

    a_table_stale :
    assert property (@(posedge clk) disable iff (!rst_n)
      job_busy[job] |-> job_info[job].stale == stale_of_tag[job_info[job].tag])
    else failed($sformatf("a_table_stale job %0d", job));
    a_table_stale_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      job_busy[job] && job_info[job].stale && !freed |=> job_info[job].stale)
    else failed($sformatf("a_table_stale_kept job %0d", job));
  end

  // Up counts are part of the corrected count, and only an OK decode has one
  a_done_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid |-> done_rec.up <= done_rec.corrected &&
        (done_rec.up == '0 || (done_rec.status == STATUS_OK && done_rec.stage != STAGE_NONE)))
  else failed("a_done_up");
  a_soft_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_done_valid |-> soft_done_rec.up <= soft_done_rec.corrected &&
        (soft_done_rec.up == '0 ||
         (soft_done_rec.status == STATUS_OK && soft_done_rec.stage != STAGE_NONE)))
  else failed("a_soft_up");

endmodule

bind acf_jobq acf_jobq_chk u_chk (.*);

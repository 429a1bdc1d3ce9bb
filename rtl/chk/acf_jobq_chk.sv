// Assertions for acf_jobq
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

    // Queues
    input logic                         push_valid,
    input logic                         pop,
    input logic                         head_valid,
    input logic                         pending_full,
    input logic [PENDING_INDEX_WIDTH:0] pending_count,
    input logic [    JOB_INDEX_WIDTH:0] flight_count,
    input logic                         order_push,
    input logic                         order_full,
    input logic [     FLIGHT_COUNT-1:0] job_busy,

    input logic                 abort_valid,
    input logic [TAG_WIDTH-1:0] abort_tag,

    input logic profile_req_valid,
    input logic profile_rsp_valid,

    // Ingress
    input logic                         dispatch_valid,
    input logic                         dispatch_ready,
    input logic   [JOB_INDEX_WIDTH-1:0] dispatch_job,
    input logic   [      TAG_WIDTH-1:0] dispatch_tag,
    input logic   [     PASS_WIDTH-1:0] dispatch_pass_count,
    input op_e                          dispatch_op,
    input route_e                       dispatch_route,
    input code_e                        dispatch_code,
    input logic   [      POS_WIDTH-1:0] dispatch_shortening,
    input logic                         upcoming_valid,
    input logic   [      TAG_WIDTH-1:0] upcoming_tag,
    input logic                         close_valid,
    input logic   [JOB_INDEX_WIDTH-1:0] close_job,
    input logic   [     PASS_WIDTH-1:0] close_pass,
    input logic                         close_last,

    // Verdicts
    input logic                       hard_verdict_valid,
    input logic [JOB_INDEX_WIDTH-1:0] hard_verdict_job,
    input logic                       hard_verdict_zero,
    input logic                       enc_verdict_valid,
    input logic [JOB_INDEX_WIDTH-1:0] enc_verdict_job,

    // Output unit
    input logic  done_valid,
    input logic  done_ready,
    input done_t done_rec,
    input logic  hard_complete_valid,
    input done_t hard_complete_rec,
    input logic  soft_complete_valid,
    input done_t soft_complete_rec,

    // Pending head and pass and verdict details
    // verilator lint_off UNUSEDSIGNAL
    input pending_t                       head_entry,
    // verilator lint_on UNUSEDSIGNAL
    input logic                           close_framing_error,
    input logic     [BIT_COUNT_WIDTH-1:0] hard_verdict_corrected,

    // Soft entry and scheduler state
    input logic                                              verdict_enter,
    input logic        [JOB_INDEX_WIDTH-1:0]                 verdict_enter_job,
    input logic                                              dispatch_enter,
    input logic        [   FLIGHT_COUNT-1:0]                 job_closed,
    input soft_state_e [   FLIGHT_COUNT-1:0]                 soft_state,
    input logic        [   FLIGHT_COUNT-1:0]                 verdict_due,
    input logic        [   FLIGHT_COUNT-1:0][ITER_WIDTH-1:0] iteration,

    // Loader and soft verdicts
    input logic                       load_valid,
    input logic                       load_ready,
    input logic [JOB_INDEX_WIDTH-1:0] load_job,
    input logic                       load_verdict_valid,
    input logic [JOB_INDEX_WIDTH-1:0] load_verdict_job,
    input logic                       load_verdict_zero,
    input logic [BIT_COUNT_WIDTH-1:0] load_verdict_corrected,
    input logic                       soft_verdict_valid,
    input logic [JOB_INDEX_WIDTH-1:0] soft_verdict_job,
    input logic                       soft_verdict_zero,
    input logic [BIT_COUNT_WIDTH-1:0] soft_verdict_corrected,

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
    input job_result_t [   FLIGHT_COUNT-1:0]                      job_result,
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

    // Soft records
    input logic  soft_done_valid,
    input logic  soft_done_ready,
    input done_t soft_done_rec,

    // State parity and restarts
    input parity_flag_t                                        line_flag,
    input parity_flag_t                                        acc_flag,
    input parity_flag_t                                        bit_flag,
    input logic         [RESTART_WIDTH-1:0]                    restart_limit,
    input logic         [ATTEMPT_WIDTH-1:0]                    soft_verdict_attempt,
    input logic         [ FLIGHT_COUNT-1:0][ATTEMPT_WIDTH-1:0] job_attempt,
    input logic         [ FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] job_restarts,
    input logic         [ FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] job_limit,
    input logic         [ FLIGHT_COUNT-1:0]                    job_corrupt,
    input logic         [ FLIGHT_COUNT-1:0]                    job_held,
    input logic         [ FLIGHT_COUNT-1:0]                    job_counted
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
  logic   [ FLIGHT_COUNT-1:0]                 busy;
  logic   [ FLIGHT_COUNT-1:0]                 handed;
  logic   [ FLIGHT_COUNT-1:0]                 verdict_seen;
  logic   [ FLIGHT_COUNT-1:0]                 verdict_zero;
  logic   [ FLIGHT_COUNT-1:0][ TAG_WIDTH-1:0] job_tag;
  route_e                                     job_route      [FLIGHT_COUNT];
  logic   [ FLIGHT_COUNT-1:0][PASS_WIDTH-1:0] job_passes;
  logic   [ FLIGHT_COUNT-1:0][PASS_WIDTH-1:0] next_pass;
  logic                                       complete_valid;
  // verilator lint_off UNUSEDSIGNAL
  done_t                                      complete_rec;
  // verilator lint_on UNUSEDSIGNAL
  logic                                       done_hold;
  logic                                       done_hit;
  done_t                                      done_previous;

  logic   [JOB_INDEX_WIDTH:0]                 busy_count;

  assign busy_count = (JOB_INDEX_WIDTH + 1)'(unsigned'($countones(busy)));
  assign complete_valid = hard_complete_valid || soft_complete_valid;
  assign complete_rec = hard_complete_valid ? hard_complete_rec : soft_complete_rec;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner <= '0;
      busy <= '0;
      handed <= '0;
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
      if (close_valid) begin
        next_pass[close_job] <= next_pass[close_job] + 1'b1;
      end
      if (done_valid && done_ready && done_rec.bound) begin
        handed[done_rec.job] <= 1'b1;
      end
      if (soft_done_valid && soft_done_ready) begin
        handed[soft_done_rec.job] <= 1'b1;
      end
      if (complete_valid && complete_rec.bound) begin
        busy[complete_rec.job] <= 1'b0;
      end
      if (dispatch_valid && dispatch_ready) begin
        busy[dispatch_job] <= 1'b1;
        handed[dispatch_job] <= 1'b0;
        verdict_seen[dispatch_job] <= 1'b0;
        job_tag[dispatch_job] <= dispatch_tag;
        job_route[dispatch_job] <= dispatch_route;
        job_passes[dispatch_job] <= dispatch_pass_count;
        next_pass[dispatch_job] <= '0;
      end

      done_hold <= done_valid && !done_ready;
    end
    done_hit <= abort_valid && done_rec.owner && done_rec.tag == abort_tag;
    done_previous <= done_rec;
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
  // The ingress takes the offered job as the next one only through the upcoming tag
  a_dispatch_upcoming :
  assert property (@(posedge clk) disable iff (!rst_n)
    dispatch_valid |-> upcoming_valid && upcoming_tag == dispatch_tag)
  else failed("a_dispatch_upcoming");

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

  // Records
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
  logic        [FLIGHT_COUNT-1:0]                      framing_seen;
  logic        [FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] verdict_corrected;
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
    if (close_valid && close_framing_error) begin
      framing_seen[close_job] <= 1'b1;
    end
    if (hard_verdict_valid) begin
      verdict_corrected[hard_verdict_job] <= hard_verdict_corrected;
    end
    if (dispatch_valid && dispatch_ready) begin
      framing_seen[dispatch_job] <= 1'b0;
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
        (done_rec.stage != STAGE_HARD || done_rec.corrected == verdict_corrected[done_rec.job]))
  else failed("a_done_ok_detail");
  a_skip_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && head_entry.invalid && !order_full |-> pop)
  else failed("a_skip_invalid");
  // A soft stage start may take the profile port from dispatch, which costs up to two cycles
  a_dispatch_offer :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_due |-> ##[0:4] dispatch_valid)
  else failed("a_dispatch_offer");

  // Soft path shadow: entry order, load, phases and verdicts per job index
  localparam int unsigned COUNT_WIDTH = ITER_WIDTH + 1;

  logic        [ FLIGHT_COUNT-1:0]                      soft_entered;
  int unsigned                                          soft_rank        [FLIGHT_COUNT];
  int unsigned                                          soft_entries;
  int unsigned                                          soft_handed_rank;
  logic        [ FLIGHT_COUNT-1:0]                      loaded;
  logic        [ FLIGHT_COUNT-1:0]                      bound_seen;
  logic        [ FLIGHT_COUNT-1:0][  CONTEXT_WIDTH-1:0] bound_context;
  logic        [ FLIGHT_COUNT-1:0]                      load_seen;
  logic        [ FLIGHT_COUNT-1:0]                      load_zero;
  logic        [ FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] load_corrected;
  logic        [ FLIGHT_COUNT-1:0][    COUNT_WIDTH-1:0] bit_phases;
  logic        [ FLIGHT_COUNT-1:0][    COUNT_WIDTH-1:0] soft_verdicts;
  logic        [ FLIGHT_COUNT-1:0]                      soft_zero;
  logic        [ FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] soft_corrected;
  logic                                                 load_take;
  logic                                                 soft_hold;
  logic                                                 soft_hit;
  done_t                                                soft_previous;
  logic        [ FLIGHT_COUNT-1:0]                      aborted;

  // Phases in flight per context, from the start to the done of each unit, and the kind of the
  // last phase that ended there
  logic        [CONTEXT_COUNT-1:0]                      line_flight;
  logic        [CONTEXT_COUNT-1:0]                      bit_flight;
  logic        [CONTEXT_COUNT-1:0]                      last_line;
  logic        [CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] flight_job;
  logic        [CONTEXT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] flight_attempt;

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
      line_flight <= '0;
      bit_flight <= '0;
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

      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        if (line_done && line_done_context == CONTEXT_WIDTH'(index)) begin
          line_flight[index] <= 1'b0;
          last_line[index]   <= 1'b1;
        end
        if (bit_done && bit_done_context == CONTEXT_WIDTH'(index)) begin
          bit_flight[index] <= 1'b0;
          last_line[index]  <= 1'b0;
        end
        if (line_start && line_start_context == CONTEXT_WIDTH'(index)) begin
          line_flight[index] <= 1'b1;
          flight_job[index] <= line_start_job;
          flight_attempt[index] <= line_start_attempt;
        end
        if (bit_start && bit_start_context == CONTEXT_WIDTH'(index)) begin
          bit_flight[index] <= 1'b1;
          flight_job[index] <= bit_start_job;
        end
      end
    end
    soft_hit <= abort_valid && soft_done_rec.owner && soft_done_rec.tag == abort_tag;
    soft_previous <= soft_done_rec;
  end

  // Restarts made when each job was last loaded
  logic [FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] load_restarts;
  logic                                       load_again;

  assign load_again = load_take && loaded[load_job] &&
      job_restarts[load_job] != load_restarts[load_job];

  always_ff @(posedge clk) begin
    if (load_take) begin
      loaded[load_job] <= 1'b1;
      bound_seen[load_job] <= 1'b0;
      load_restarts[load_job] <= job_restarts[load_job];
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
    end
    if (bit_start) begin
      bit_phases[bit_start_job] <= bit_phases[bit_start_job] + 1'b1;
    end
    if (soft_verdict_valid) begin
      soft_verdicts[soft_verdict_job] <= soft_verdicts[soft_verdict_job] + 1'b1;
      if (soft_verdict_zero) begin
        soft_zero[soft_verdict_job] <= 1'b1;
        soft_corrected[soft_verdict_job] <= soft_verdict_corrected;
      end
    end
    if (dispatch_valid && dispatch_ready) begin
      loaded[dispatch_job] <= 1'b0;
      bound_seen[dispatch_job] <= 1'b0;
      load_seen[dispatch_job] <= 1'b0;
      load_zero[dispatch_job] <= 1'b0;
      bit_phases[dispatch_job] <= '0;
      soft_verdicts[dispatch_job] <= '0;
      soft_zero[dispatch_job] <= 1'b0;
    end
  end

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
          soft_done_rec.corrected == load_corrected[soft_done_rec.job]) ||
         (soft_zero[soft_done_rec.job] &&
          COUNT_WIDTH'(soft_done_rec.iterations) == bit_phases[soft_done_rec.job] &&
          soft_done_rec.corrected == soft_corrected[soft_done_rec.job])))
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
  a_soft_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_hold |-> soft_done_valid &&
        (soft_done_rec == soft_previous || (soft_hit && soft_done_rec == aborted_record(
      soft_previous
  ))))
  else failed("a_soft_stable");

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
  localparam int unsigned CoverCount = 19;

  int unsigned                     cover_hits         [CoverCount];
  logic        [   CoverCount-1:0] cover_event;
  logic                            soft_handshake;
  logic                            rst_n_before;
  logic                            iterate_load;
  logic                            bind_blocked;
  logic                            contexts_lowered;
  logic                            contexts_raised;
  logic        [CONTEXT_COUNT-1:0] parked_before;
  logic        [CONTEXT_COUNT-1:0] speculative_before;

  initial cover_hits = '{default: 0};

  function automatic string cover_name(int unsigned index);
    case (index)
      0: return "reset_iterate_load";
      1: return "restart_taken";
      2: return "state_error_done";
      3: return "spec_error_dropped";
      4: return "stale_flag_dropped";
      5: return "abort_meets_error";
      6: return "restart_profile_error";
      7: return "restart_limit_lowered";
      8: return "line_pick_plain";
      9: return "line_pick_speculative";
      10: return "bind_freed_context";
      11: return "three_iterating";
      12: return "line_start_draining";
      13: return "bit_start_draining";
      14: return "release_parked";
      15: return "bind_contexts_lowered";
      16: return "bind_contexts_raised";
      17: return "line_start_no_gap";
      default: return "bit_start_no_gap";
    endcase
  endfunction

  assign soft_handshake = soft_done_valid && soft_done_ready;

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
  end

  always_comb begin
    iterate_load = ring_state == RING_LOADING;
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      if (!context_bound[index] || bit_phases[context_job[index]] == '0) iterate_load = 1'b0;
    end

    cover_event = '0;
    cover_event[0] = !rst_n && rst_n_before && iterate_load;
    cover_event[1] = load_again;
    cover_event[2] = soft_handshake && soft_done_rec.status == STATUS_STATE_ERROR;
    cover_event[3] = soft_handshake && soft_done_rec.status == STATUS_OK &&
        job_counted[soft_done_rec.job];
    cover_event[4] = stale_flag;
    cover_event[5] = soft_handshake && soft_done_rec.status == STATUS_ABORTED &&
        job_counted[soft_done_rec.job];
    cover_event[6] = soft_handshake && soft_done_rec.status == STATUS_PROFILE_ERROR &&
        soft_done_rec.restarts != '0;
    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      if (soft_state[job] == SOFT_RESTART && job_limit[job] > restart_limit) cover_event[7] = 1'b1;
    end
    cover_event[8] = line_start && !line_start_from_channel &&
        !speculative_before[line_start_context];
    cover_event[9] = line_start && speculative_before[line_start_context];
    cover_event[10] = line_start && line_start_from_channel && bind_blocked;
    cover_event[11] = context_bound == '1;
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      if (context_bound[index] && bit_phases[context_job[index]] == '0) cover_event[11] = 1'b0;
      if (line_start && line_flight[index] && line_start_context != CONTEXT_WIDTH'(index)) begin
        cover_event[12] = 1'b1;
      end
      if (bit_start && bit_flight[index] && bit_start_context != CONTEXT_WIDTH'(index)) begin
        cover_event[13] = 1'b1;
      end
      if (context_release[index] && parked_before[index] &&
          (aborted[context_job[index]] || job_corrupt[context_job[index]])) begin
        cover_event[14] = 1'b1;
      end
    end
    cover_event[15] = line_start && line_start_from_channel && contexts_lowered;
    cover_event[16] = line_start && line_start_from_channel && contexts_raised;
    cover_event[17] = line_start && line_issue_last;
    cover_event[18] = bit_start && bit_issue_last;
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
        $error("acf_jobq_chk: cover point %s was demanded and never reached", cover_name(index));
      end
    end
  end

endmodule

bind acf_jobq acf_jobq_chk u_chk (.*);

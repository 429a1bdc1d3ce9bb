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
    input logic [  CONTEXT_WIDTH-1:0] load_context,
    input logic                       load_verdict_valid,
    input logic [JOB_INDEX_WIDTH-1:0] load_verdict_job,
    input logic                       load_verdict_zero,
    input logic [BIT_COUNT_WIDTH-1:0] load_verdict_corrected,
    input logic                       soft_verdict_valid,
    input logic [JOB_INDEX_WIDTH-1:0] soft_verdict_job,
    input logic                       soft_verdict_zero,
    input logic [BIT_COUNT_WIDTH-1:0] soft_verdict_corrected,

    // Phase slots
    input logic                       phase_start,
    input logic                       phase_line_active,
    input logic [  CONTEXT_WIDTH-1:0] phase_line_context,
    input logic                       phase_line_first,
    input logic                       phase_bit_active,
    input logic [  CONTEXT_WIDTH-1:0] phase_bit_context,
    input logic [JOB_INDEX_WIDTH-1:0] phase_bit_job,
    input logic                       phase_done,

    // Soft records
    input logic  soft_done_valid,
    input logic  soft_done_ready,
    input done_t soft_done_rec,

    // State parity and restarts
    input parity_flag_t                                        line_flag,
    input parity_flag_t                                        acc_flag,
    input parity_flag_t                                        bit_flag,
    input logic         [  RESTART_WIDTH-1:0]                  restart_limit,
    input logic         [JOB_INDEX_WIDTH-1:0]                  phase_line_job,
    input logic         [  ATTEMPT_WIDTH-1:0]                  phase_line_attempt,
    input logic         [  ATTEMPT_WIDTH-1:0]                  soft_verdict_attempt,
    input logic         [   FLIGHT_COUNT-1:0][ATTEMPT_WIDTH-1:0] job_attempt,
    input logic         [   FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] job_restarts,
    input logic         [   FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] job_limit,
    input logic         [   FLIGHT_COUNT-1:0]                  job_corrupt,
    input logic         [   FLIGHT_COUNT-1:0]                  job_held,
    input logic         [   FLIGHT_COUNT-1:0]                  job_counted
);

  // Failures, counted for the testbench summary
  int unsigned failures = 0;

  function automatic void failed(string name);
    failures++;
    $error("acf_jobq_chk: %s failed", name);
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

  // Soft path shadow: entry order, load, bit phases and verdicts per job index
  localparam int unsigned COUNT_WIDTH = ITER_WIDTH + 1;

  logic        [ FLIGHT_COUNT-1:0]                      soft_entered;
  int unsigned                                          soft_rank        [FLIGHT_COUNT];
  int unsigned                                          soft_entries;
  int unsigned                                          soft_handed_rank;
  logic        [ FLIGHT_COUNT-1:0]                      loaded;
  logic        [ FLIGHT_COUNT-1:0][  CONTEXT_WIDTH-1:0] loaded_context;
  logic        [ FLIGHT_COUNT-1:0]                      load_seen;
  logic        [ FLIGHT_COUNT-1:0]                      load_zero;
  logic        [ FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] load_corrected;
  logic        [ FLIGHT_COUNT-1:0][    COUNT_WIDTH-1:0] bit_phases;
  logic        [ FLIGHT_COUNT-1:0][    COUNT_WIDTH-1:0] soft_verdicts;
  logic        [ FLIGHT_COUNT-1:0]                      soft_zero;
  logic        [ FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] soft_corrected;
  logic        [CONTEXT_COUNT-1:0]                      ring_loading;
  logic        [CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] ring_loading_job;
  logic                                                 slot_running;
  logic                                                 slot_on;
  logic                                                 load_take;
  logic                                                 soft_hold;
  logic                                                 soft_hit;
  done_t                                                soft_previous;

  assign load_take = load_valid && load_ready;
  assign slot_on   = phase_start || slot_running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_entered <= '0;
      soft_entries <= 0;
      soft_handed_rank <= 0;
      ring_loading <= '0;
      slot_running <= 1'b0;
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

      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        if (load_verdict_valid && ring_loading_job[index] == load_verdict_job) begin
          ring_loading[index] <= 1'b0;
        end
      end
      if (load_take) begin
        ring_loading[load_context] <= 1'b1;
        ring_loading_job[load_context] <= load_job;
      end

      if (phase_start) begin
        slot_running <= 1'b1;
      end else if (phase_done) begin
        slot_running <= 1'b0;
      end

      soft_hold <= soft_done_valid && !soft_done_ready;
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
      loaded_context[load_job] <= load_context;
      load_restarts[load_job] <= job_restarts[load_job];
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
    if (phase_start && phase_bit_active) begin
      bit_phases[phase_bit_job] <= bit_phases[phase_bit_job] + 1'b1;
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
      load_seen[dispatch_job] <= 1'b0;
      load_zero[dispatch_job] <= 1'b0;
      bit_phases[dispatch_job] <= '0;
      soft_verdicts[dispatch_job] <= '0;
      soft_zero[dispatch_job] <= 1'b0;
    end
  end

  // Jobs that sit in each context, and how many of them iterate
  logic [CONTEXT_COUNT-1:0][2:0] context_jobs;
  logic [CONTEXT_COUNT-1:0][2:0] context_iterating;

  always_comb begin
    context_jobs = '0;
    context_iterating = '0;
    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      if (busy[job] && loaded[job] && soft_state[job] inside {SOFT_LOAD, SOFT_HELD}) begin
        context_jobs[loaded_context[job]] = context_jobs[loaded_context[job]] + 1'b1;
        if (bit_phases[job] != '0) begin
          context_iterating[loaded_context[job]] = context_iterating[loaded_context[job]] + 1'b1;
        end
      end
    end
  end

  // Cover point reset_iterate_load: a reset lands while every context has a job that iterates
  // and a load runs. At the edge that first samples the reset the registers still hold that
  // state. A test demands the point with +CHECKER_COVER=reset_iterate_load (a comma-separated
  // list), and the run then fails at its end when the point was never reached.
  int unsigned reset_iterate_load_hits;
  logic        iterate_load;
  logic        rst_n_before;

  initial reset_iterate_load_hits = 0;

  always_comb begin
    iterate_load = ring_loading != '0;
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      if (context_iterating[index] == '0) iterate_load = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n && rst_n_before && iterate_load) begin
      reset_iterate_load_hits <= reset_iterate_load_hits + 1;
    end
    rst_n_before <= rst_n;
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

  final begin
    string demand;
    $display("CHECKER_COVER reset_iterate_load=%0d", reset_iterate_load_hits);
    if ($value$plusargs("CHECKER_COVER=%s", demand) && demanded(demand, "reset_iterate_load") &&
        reset_iterate_load_hits == 0) begin
      failures++;
      $error("acf_jobq_chk: cover point reset_iterate_load was demanded and never reached");
    end
  end

  // Soft entry
  a_soft_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    verdict_enter |-> hard_verdict_valid && hard_verdict_job == verdict_enter_job &&
        !hard_verdict_zero && busy[verdict_enter_job] &&
        job_route[verdict_enter_job] == ROUTE_HARD && !soft_entered[verdict_enter_job])
  else failed("a_soft_entry");

  // Load requests: once per job, after its last pass, into a ring that nothing else uses
  a_load_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_valid && !load_ready |=> load_valid && $stable(
      {load_job, load_context}
  ))
  else failed("a_load_stable");
  a_load_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_take |-> busy[load_job] && soft_entered[load_job] && (!loaded[load_job] || load_again) &&
        job_closed[load_job] && soft_state[load_job] == SOFT_READY &&
        !ring_loading[load_context] &&
        !(slot_on && phase_line_active && phase_line_first && phase_line_context == load_context))
  else failed("a_load_request");
  a_ring_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_on && phase_line_active && phase_line_first |-> !ring_loading[phase_line_context])
  else failed("a_ring_load");

  // Contexts: one iterating job and one loaded job at most, and the two phases of a slot on
  // different contexts
  for (genvar index = 0; index < CONTEXT_COUNT; index++) begin : g_context
    a_context_jobs :
    assert property (@(posedge clk) disable iff (!rst_n)
      context_jobs[index] <= 3'd2 && context_iterating[index] <= 3'd1)
    else failed("a_context_jobs");
  end
  a_phase_contexts :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_on && phase_line_active && phase_bit_active |-> phase_line_context != phase_bit_context)
  else failed("a_phase_contexts");
  a_bit_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    phase_start && phase_bit_active |-> busy[phase_bit_job] && soft_entered[phase_bit_job] &&
        loaded[phase_bit_job] && loaded_context[phase_bit_job] == phase_bit_context &&
        load_seen[phase_bit_job] && !load_zero[phase_bit_job] &&
        soft_state[phase_bit_job] == SOFT_HELD && !soft_zero[phase_bit_job] &&
        soft_verdicts[phase_bit_job] == bit_phases[phase_bit_job] &&
        COUNT_WIDTH'(iteration[phase_bit_job]) == bit_phases[phase_bit_job] + 1'b1)
  else failed("a_bit_phase");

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
  parity_flag_t [FLAG_SOURCES-1:0] flags;
  logic         [FLIGHT_COUNT-1:0] flag_match;
  logic         [FLIGHT_COUNT-1:0] flagged;
  logic         [FLIGHT_COUNT-1:0] bit_quiet;
  logic         [FLIGHT_COUNT-1:0][ATTEMPT_WIDTH-1:0] quiet_attempt;
  logic         [CONTEXT_COUNT-1:0] line_ended;
  int unsigned                      line_age [CONTEXT_COUNT];
  logic         [CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] line_ended_job;
  logic         [CONTEXT_COUNT-1:0][ATTEMPT_WIDTH-1:0] line_ended_attempt;
  logic                             stale_flag;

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
      if (phase_start && phase_bit_active) bit_quiet[phase_bit_job] <= 1'b0;

      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        line_age[index] <= line_age[index] + 1;
        if (phase_done && slot_running && phase_line_active &&
            phase_line_context == CONTEXT_WIDTH'(index)) begin
          line_ended[index] <= 1'b1;
          line_age[index] <= 0;
          line_ended_job[index] <= phase_line_job;
          line_ended_attempt[index] <= phase_line_attempt;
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
           acc_flag.context_id == index) && line_ended[index] &&
          !(slot_on && phase_line_active && phase_line_context == index) &&
          (line_flag.valid ? line_flag.job : acc_flag.job) == line_ended_job[index] &&
          (line_flag.valid ? line_flag.attempt : acc_flag.attempt) == line_ended_attempt[index] |->
          line_age[index] < PARITY_DRAIN)
    else failed("a_line_flag_drain");
  end

  // Stale flags change nothing: an attempt turns corrupt or holds an error only after a flag
  // that named it, or at the verdict of a held error
  for (genvar job = 0; job < FLIGHT_COUNT; job++) begin : g_flag_effect
    a_corrupt_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
      $rose(job_corrupt[job]) |-> $past(flag_match[job], 2) || $past(job_held[job]))
    else failed("a_corrupt_cause");
    a_held_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
      $rose(job_held[job]) |-> $past(flag_match[job], 2))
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
  // cycles after its done, a bit phase until its verdict and a load until its verdict.
  localparam int unsigned AttemptCount = 2 ** ATTEMPT_WIDTH;

  logic [ FLIGHT_COUNT-1:0][AttemptCount-1:0] line_open;
  logic [ FLIGHT_COUNT-1:0]                   bit_open;
  logic [ FLIGHT_COUNT-1:0]                   load_open;
  logic [ FLIGHT_COUNT-1:0][AttemptCount-1:0] line_open_before;
  logic [ FLIGHT_COUNT-1:0]                   verdict_open_before;

  // A speculative line phase whose job then meets a zero verdict becomes the tail record of its
  // context, and its flags go to that record ahead of the index. Such a window is not held
  // against a new attempt of the index, but no line phase of the same job and attempt may start
  // on that context while it is open.
  logic                                       running_spec;
  logic                                       running_tail;
  logic [CONTEXT_COUNT-1:0]                   ended_spec;
  logic [CONTEXT_COUNT-1:0]                   ended_tail;
  logic                                       zero_take;
  logic                                       running_spec_now;
  logic                                       running_tail_now;

  assign zero_take = soft_verdict_valid && soft_verdict_zero && bit_open[soft_verdict_job] &&
      soft_verdict_attempt == job_attempt[soft_verdict_job];
  assign running_spec_now = phase_start ? bit_open[phase_line_job] : running_spec;
  assign running_tail_now = slot_on && phase_line_active &&
      (!phase_start && running_tail || zero_take && running_spec_now &&
       soft_verdict_job == phase_line_job && soft_verdict_attempt == phase_line_attempt);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_spec <= 1'b0;
      running_tail <= 1'b0;
      ended_spec   <= '0;
      ended_tail   <= '0;
    end else begin
      if (slot_on && phase_line_active) begin
        running_spec <= running_spec_now &&
            !(soft_verdict_valid && soft_verdict_job == phase_line_job);
        running_tail <= running_tail_now;
      end

      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        if (soft_verdict_valid && ended_spec[index] && line_ended_job[index] == soft_verdict_job) begin
          ended_spec[index] <= 1'b0;
          if (zero_take && line_ended_attempt[index] == soft_verdict_attempt) begin
            ended_tail[index] <= 1'b1;
          end
        end
        if (phase_done && slot_running && phase_line_active &&
            phase_line_context == CONTEXT_WIDTH'(index)) begin
          ended_spec[index] <= running_spec_now &&
              !(soft_verdict_valid && soft_verdict_job == phase_line_job);
          ended_tail[index] <= running_tail_now;
        end
      end
    end
  end

  for (genvar index = 0; index < CONTEXT_COUNT; index++) begin : g_tail_reuse
    a_tail_reuse :
    assert property (@(posedge clk) disable iff (!rst_n)
      phase_start && phase_line_active && phase_line_context == index && line_ended[index] &&
          ended_tail[index] && line_age[index] < PARITY_DRAIN |->
          phase_line_job != line_ended_job[index] ||
          phase_line_attempt != line_ended_attempt[index])
    else failed("a_tail_reuse");
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bit_open <= '0;
      load_open <= '0;
      line_open_before <= '0;
      verdict_open_before <= '0;
    end else begin
      if (soft_verdict_valid) bit_open[soft_verdict_job] <= 1'b0;
      if (phase_start && phase_bit_active) bit_open[phase_bit_job] <= 1'b1;
      if (load_verdict_valid) load_open[load_verdict_job] <= 1'b0;
      if (load_take) load_open[load_job] <= 1'b1;
      line_open_before <= line_open;
      verdict_open_before <= bit_open | load_open;
    end
  end

  always_comb begin
    line_open = '0;
    if (slot_on && phase_line_active && !running_tail_now) begin
      line_open[phase_line_job][phase_line_attempt] = 1'b1;
    end
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      if (line_ended[index] && !ended_tail[index] && line_age[index] < PARITY_DRAIN) begin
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

  // Cover points of state parity, reported and demanded like reset_iterate_load
  localparam int unsigned ParityCovers = 7;
  int unsigned parity_hits[ParityCovers];
  logic [ParityCovers-1:0] parity_event;
  logic soft_handshake;

  initial parity_hits = '{default: 0};

  function automatic string parity_cover_name(int unsigned index);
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
    parity_event[0] = load_again;
    parity_event[1] = soft_handshake && soft_done_rec.status == STATUS_STATE_ERROR;
    parity_event[2] = soft_handshake && soft_done_rec.status == STATUS_OK &&
        job_counted[soft_done_rec.job];
    parity_event[3] = stale_flag;
    parity_event[4] = soft_handshake && soft_done_rec.status == STATUS_ABORTED &&
        job_counted[soft_done_rec.job];
    parity_event[5] = soft_handshake && soft_done_rec.status == STATUS_PROFILE_ERROR &&
        soft_done_rec.restarts != '0;
    parity_event[6] = 1'b0;
    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      if (soft_state[job] == SOFT_RESTART && job_limit[job] > restart_limit) parity_event[6] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned index = 0; index < ParityCovers; index++) begin
        if (parity_event[index]) parity_hits[index] <= parity_hits[index] + 1;
      end
    end
  end

  final begin
    string demand;
    for (int unsigned index = 0; index < ParityCovers; index++) begin
      $display("CHECKER_COVER %s=%0d", parity_cover_name(index), parity_hits[index]);
      if ($value$plusargs("CHECKER_COVER=%s", demand) &&
          demanded(demand, parity_cover_name(index)) && parity_hits[index] == 0) begin
        failures++;
        $error("acf_jobq_chk: cover point %s was demanded and never reached",
               parity_cover_name(index));
      end
    end
  end

endmodule

bind acf_jobq acf_jobq_chk u_chk (.*);

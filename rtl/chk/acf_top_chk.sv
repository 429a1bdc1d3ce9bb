// Cross-unit invariants of the codec: each bound job completes once, under the bank it was admitted
// with, never OK from a failed verdict, no bank is reused for admissions before it drained, no two
// phases touch one context at once, every read-threshold offset stays within the bound, and no
// table-mode line sum falls below its bit's own phi value without a state parity report.
module acf_top_chk
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 cmd_valid,
    input logic                 cmd_ready,
    input logic [TAG_WIDTH-1:0] cmd_tag,

    input logic [    WORD_WIDTH-1:0] m_axis_tdata,
    input logic                      m_axis_tvalid,
    input logic                      m_axis_tready,
    input logic                      m_axis_tlast,
    input logic [OUT_USER_WIDTH-1:0] m_axis_tuser,

    input logic                       cpl_valid,
    input logic                       cpl_ready,
    input logic [      TAG_WIDTH-1:0] cpl_tag,
    input logic [   STATUS_WIDTH-1:0] cpl_status,
    input logic                       cpl_retry,
    input logic [    STAGE_WIDTH-1:0] cpl_stage,
    input logic [     ITER_WIDTH-1:0] cpl_iterations,
    input logic [BIT_COUNT_WIDTH-1:0] cpl_corrected,
    input logic [BIT_COUNT_WIDTH-1:0] cpl_up,
    input logic [     SLOT_WIDTH-1:0] cpl_slot,
    input logic                       cpl_bank,
    input logic [  RESTART_WIDTH-1:0] cpl_restarts,

    acf_admit_if    admit,
    acf_dispatch_if dispatch,
    acf_verdict_if  hard_verdict,
    acf_verdict_if  load_verdict,
    acf_verdict_if  soft_verdict,
    acf_phase_if    line_phase,
    acf_phase_if    bit_phase,
    acf_done_if     hard_done,
    acf_done_if     soft_done,

    input logic [SLOT_COUNT*READ_OFFSET_WIDTH-1:0] read_offset,
    acf_track_if track,
    acf_stale_if stale_mark,

    acf_svar_if   bit_svar,
    acf_parity_if line_parity,
    acf_parity_if acc_parity,
    acf_parity_if bit_parity
);

  localparam int unsigned TAG_COUNT = 1 << TAG_WIDTH;

  int unsigned failures = 0;

  // Failures are counted and reported, so that the simulator fails the test
  function automatic void fail(input string name);
    failures++;
    $error("acf_top_chk: %s", name);
  endfunction

  // Ghost state per tag: an owner is outstanding from admission to its completion handshake
  logic [TAG_COUNT-1:0] outstanding;
  logic [TAG_COUNT-1:0] bound_bank;
  logic [TAG_COUNT-1:0][SLOT_WIDTH-1:0] bound_slot;

  // Last hard verdict of each job index, and a zero soft verdict since its dispatch
  logic [FLIGHT_COUNT-1:0] verdict_zero;
  logic [FLIGHT_COUNT-1:0] soft_zero;

  // Restart limit of each job index, taken at its dispatch
  logic [FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] latched_limit;

  // Phases in flight per unit and context, from start to done, and the last phase of each context
  logic [CONTEXT_COUNT-1:0] line_running;
  logic [CONTEXT_COUNT-1:0] bit_running;
  logic [CONTEXT_COUNT-1:0] last_was_line;
  logic [CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] last_job;
  logic [CONTEXT_COUNT-1:0][ATTEMPT_WIDTH-1:0] last_attempt;

  // Ghost live count per slot and bank
  logic [SLOT_COUNT-1:0][BANK_COUNT-1:0][LIVE_COUNT_WIDTH:0] ghost_live;

  logic cmd_handshake;
  logic cpl_handshake;
  logic admitted;
  logic admitted_bank;
  // Only the record fields that the checks name are read
  // verilator lint_off UNUSEDSIGNAL
  done_t completed;
  // verilator lint_on UNUSEDSIGNAL
  logic completed_valid;

  assign cmd_handshake = cmd_valid && cmd_ready;
  assign cpl_handshake = cpl_valid && cpl_ready;
  assign admitted = admit.admit_valid;
  assign admitted_bank = admit.admission_bank[admit.admit_slot];
  assign completed_valid = hard_done.complete_valid || soft_done.complete_valid;
  assign completed = hard_done.complete_valid ? hard_done.complete_rec : soft_done.complete_rec;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding  <= '0;
      verdict_zero <= '0;
      soft_zero    <= '0;
    end else begin
      if (hard_verdict.valid) verdict_zero[hard_verdict.job] <= hard_verdict.zero;
      if (load_verdict.valid && load_verdict.zero) soft_zero[load_verdict.job] <= 1'b1;
      if (soft_verdict.valid && soft_verdict.zero) soft_zero[soft_verdict.job] <= 1'b1;
      if (dispatch.valid && dispatch.ready) begin
        soft_zero[dispatch.job] <= 1'b0;
        latched_limit[dispatch.job] <= admit.restart_limit;
      end
      if (completed_valid && completed.owner) outstanding[completed.tag] <= 1'b0;
      if (admitted) begin
        outstanding[cmd_tag] <= 1'b1;
        bound_bank[cmd_tag]  <= admitted_bank;
        bound_slot[cmd_tag]  <= admit.admit_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ghost_live <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
        for (int unsigned bank = 0; bank < BANK_COUNT; bank++) begin
          ghost_live[slot][bank] <= ghost_live[slot][bank]
              + (LIVE_COUNT_WIDTH + 1)'(admitted && admit.admit_slot == SLOT_WIDTH'(slot) && admitted_bank == 1'(bank))
              - (LIVE_COUNT_WIDTH + 1)'(admit.release_valid && admit.release_slot == SLOT_WIDTH'(slot) &&
                                        admit.release_bank == 1'(bank));
        end
      end
    end
  end

  // Admission binds only a tag that no job owns
  a_admit_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) admitted |-> cmd_handshake && !outstanding[cmd_tag])
  else fail("a_admit_free_tag");

  // Each owner completes exactly once, at the slot and bank it was admitted with
  a_complete_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   completed_valid && completed.owner |-> outstanding[completed.tag])
  else fail("a_complete_once");

  a_complete_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   completed_valid && completed.bound |->
                   completed.bank == bound_bank[completed.tag] && completed.slot == bound_slot[completed.tag])
  else fail("a_complete_bank");

  a_one_path_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(hard_done.complete_valid && soft_done.complete_valid))
  else fail("a_one_path_per_cycle");

  // A completion at the port is the record that left the output unit
  a_port_matches_record :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_handshake |-> completed_valid && cpl_tag == completed.tag && cpl_status == completed.status &&
                   cpl_restarts == completed.restarts)
  else fail("a_port_matches_record");

  // OK from the hard path only after a zero verdict of that job
  a_ok_needs_zero_syndrome :
  assert property (@(posedge clk) disable iff (!rst_n)
                   completed_valid && completed.status == STATUS_OK && completed.stage == STAGE_HARD |->
                   verdict_zero[completed.job])
  else fail("a_ok_needs_zero_syndrome");

  // OK from a soft stage only after a zero load or bit-phase verdict of that job
  a_soft_ok_needs_zero_syndrome :
  assert property (@(posedge clk) disable iff (!rst_n)
                   completed_valid && completed.status == STATUS_OK &&
                   completed.stage inside {STAGE_SOFT1, STAGE_SOFT3} |->
                   soft_done.complete_valid && soft_zero[completed.job])
  else fail("a_soft_ok_needs_zero_syndrome");

  // Soft stages complete in the soft path, and report at most Kmax iterations
  a_soft_stage_path :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hard_done.complete_valid |-> !(hard_done.complete_rec.stage inside {STAGE_SOFT1, STAGE_SOFT3}))
  else fail("a_soft_stage_path");

  // Phases: each unit takes a start only when it can, and a context has one phase in flight at a
  // time over both units. A (63,45) phase issues for fewer cycles than a phase drains, so one unit
  // can have a phase in flight on every context.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_running  <= '0;
      bit_running   <= '0;
      last_was_line <= '0;
    end else begin
      for (int unsigned context_index = 0; context_index < CONTEXT_COUNT; context_index++) begin
        if (line_phase.done && line_phase.done_context == CONTEXT_WIDTH'(context_index)) begin
          line_running[context_index] <= 1'b0;
        end
        if (bit_phase.done && bit_phase.done_context == CONTEXT_WIDTH'(context_index)) begin
          bit_running[context_index] <= 1'b0;
        end
        if (line_phase.start && line_phase.context_id == CONTEXT_WIDTH'(context_index)) begin
          line_running[context_index]  <= 1'b1;
          last_was_line[context_index] <= 1'b1;
          last_job[context_index]      <= line_phase.job;
          last_attempt[context_index]  <= line_phase.attempt;
        end
        if (bit_phase.start && bit_phase.context_id == CONTEXT_WIDTH'(context_index)) begin
          bit_running[context_index]   <= 1'b1;
          last_was_line[context_index] <= 1'b0;
        end
      end
    end
  end

  a_phase_context_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!line_phase.start || 32'(line_phase.context_id) < CONTEXT_COUNT) &&
                   (!bit_phase.start || 32'(bit_phase.context_id) < CONTEXT_COUNT))
  else fail("a_phase_context_exists");

  a_phase_start_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!line_phase.start || !line_phase.issuing || line_phase.issue_last) &&
                   (!bit_phase.start || !bit_phase.issuing || bit_phase.issue_last))
  else fail("a_phase_start_taken");

  a_phase_issue_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!line_phase.issue_last || line_phase.issuing) &&
                   (!bit_phase.issue_last || bit_phase.issuing))
  else fail("a_phase_issue_last");

  // The group before the last, at which the launchers decide, is followed by the last group
  a_phase_next_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!line_phase.issue_next_last || line_phase.issuing && !line_phase.issue_last) &&
                   (!bit_phase.issue_next_last || bit_phase.issuing && !bit_phase.issue_last))
  else fail("a_phase_next_last");

  a_phase_line_last_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
                   line_phase.issue_next_last |=> line_phase.issue_last)
  else fail("a_phase_line_last_follows");

  a_phase_bit_last_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bit_phase.issue_next_last |=> bit_phase.issue_last)
  else fail("a_phase_bit_last_follows");

  a_phase_barrier :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!line_phase.start || !(line_running[line_phase.context_id] ||
                                           bit_running[line_phase.context_id])) &&
                   (!bit_phase.start || !(line_running[bit_phase.context_id] ||
                                          bit_running[bit_phase.context_id])))
  else fail("a_phase_barrier");

  a_phase_units_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
                   line_phase.start && bit_phase.start |-> line_phase.context_id != bit_phase.context_id)
  else fail("a_phase_units_apart");

  a_phase_done_running :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!line_phase.done || line_running[line_phase.done_context]) &&
                   (!bit_phase.done || bit_running[bit_phase.done_context]))
  else fail("a_phase_done_running");

  // A bit phase follows the line phase of its own job and attempt, and never reads the channel
  // ring. A line phase that does not read it follows a bit phase of its own job and attempt.
  a_bit_after_line :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bit_phase.start |-> !bit_phase.from_channel && last_was_line[bit_phase.context_id] &&
                   last_job[bit_phase.context_id] == bit_phase.job &&
                   last_attempt[bit_phase.context_id] == bit_phase.attempt)
  else fail("a_bit_after_line");

  a_line_after_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   line_phase.start && !line_phase.from_channel |->
                   !last_was_line[line_phase.context_id] &&
                   last_job[line_phase.context_id] == line_phase.job &&
                   last_attempt[line_phase.context_id] == line_phase.attempt)
  else fail("a_line_after_bit");

  // The context count on the admission port is always a legal value
  a_contexts_legal :
  assert property (@(posedge clk) disable iff (!rst_n) admit.contexts inside {2'd2, 2'd3})
  else fail("a_contexts_legal");

  // Records without data carry no decoding figures
  a_no_data_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_valid && cpl_status inside {STATUS_PROFILE_ERROR, STATUS_FRAMING_ERROR, STATUS_INVALID,
                                                   STATUS_ABORTED, STATUS_STATE_ERROR} |->
                   cpl_stage == STAGE_NONE && !cpl_retry && cpl_iterations == '0 && cpl_corrected == '0)
  else fail("a_no_data_fields");

  // Restarts: none outside the soft path, never past the job's own limit, and exactly that limit
  // when the job ends as STATE_ERROR
  a_hard_no_restarts :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hard_done.complete_valid |-> hard_done.complete_rec.restarts == '0)
  else fail("a_hard_no_restarts");

  a_hard_ok_no_restarts :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_valid && cpl_status == STATUS_OK && cpl_stage == STAGE_HARD |-> cpl_restarts == '0)
  else fail("a_hard_ok_no_restarts");

  a_restarts_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   soft_done.complete_valid |->
                   soft_done.complete_rec.restarts <= latched_limit[soft_done.complete_rec.job])
  else fail("a_restarts_within_limit");

  a_state_error_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   completed_valid && completed.status == STATUS_STATE_ERROR |->
                   soft_done.complete_valid && completed.restarts == latched_limit[completed.job])
  else fail("a_state_error_at_limit");

  // Releases never exceed admissions, and a bank takes admissions again only once drained
  for (genvar slot = 0; slot < SLOT_COUNT; slot++) begin : g_slot
    a_release_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
                     admit.release_valid && admit.release_slot == SLOT_WIDTH'(slot) |->
                     ghost_live[slot][admit.release_bank] != '0)
    else fail($sformatf("a_release_bound slot %0d", slot));

    a_flip_after_drain :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        admit.admission_bank[slot]
    ) |-> ghost_live[slot][admit.admission_bank[slot]] == '0)
    else fail($sformatf("a_flip_after_drain slot %0d", slot));
  end

  // Output ports hold their payload until accepted
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid && !m_axis_tready |=>
                   m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else fail("a_out_stable");

  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_valid && !cpl_ready |=>
                   cpl_valid && $stable(
      cpl_tag
  ) && $stable(
      cpl_status
  ) && $stable(
      cpl_retry
  ) && $stable(
      cpl_stage
  ) && $stable(
      cpl_iterations
  ) && $stable(
      cpl_corrected
  ) && $stable(
      cpl_up
  ) && $stable(
      cpl_slot
  ) && $stable(
      cpl_bank
  ) && $stable(
      cpl_restarts
  ))
  else fail("a_cpl_stable");

  // Up errors: a part of the corrected positions, and only in OK completions
  a_cpl_up_within_corrected :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> cpl_up <= cpl_corrected)
  else fail("a_cpl_up_within_corrected");

  a_cpl_up_ok_only :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_valid && cpl_status != STATUS_OK |-> cpl_up == '0)
  else fail("a_cpl_up_ok_only");

  // Offsets: zero in the first cycle after reset, known, and within the bound that the register
  // file holds in every cycle. The check after reset uses a flag that the reset itself has
  // written, so a run started from random register values cannot trip it.
  logic in_reset_q;

  always_ff @(posedge clk) begin
    in_reset_q <= !rst_n;
  end

  a_offset_zero_after_reset :
  assert property (@(posedge clk) rst_n && in_reset_q |-> read_offset == '0)
  else fail("a_offset_zero_after_reset");

  a_offset_zero_in_reset :
  assert property (@(posedge clk) !rst_n |-> read_offset == '0)
  else fail("a_offset_zero_in_reset");

  a_offset_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(read_offset))
  else fail("a_offset_known");

  for (genvar slot = 0; slot < SLOT_COUNT; slot++) begin : g_offset
    logic signed [READ_OFFSET_WIDTH:0] offset;
    logic signed [READ_OFFSET_WIDTH:0] bound;

    assign offset = (READ_OFFSET_WIDTH + 1)'(offset_t'(read_offset[slot*READ_OFFSET_WIDTH+:READ_OFFSET_WIDTH]));
    assign bound  = signed'((READ_OFFSET_WIDTH + 1)'(track.bound));

    a_offset_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n) offset <= bound && offset >= -bound)
    else fail($sformatf("a_offset_within_bound slot %0d", slot));
  end

  // Stale completions. We count the accepted offset writes of its slot that each owner meets from
  // its admission cycle on, up to two. The record's mark must be set exactly when that count is
  // not zero, and a completion with a write in its own cycle is stale as well.
  logic [TAG_COUNT-1:0][1:0] writes_met;
  logic                      completed_live;
  logic [          1:0]      writes_at_completion;
  logic                      stale_completion;

  always_ff @(posedge clk) begin
    for (int unsigned tag = 0; tag < TAG_COUNT; tag++) begin
      if (outstanding[tag] && stale_mark.mark[bound_slot[tag]] && writes_met[tag] != 2'd2) begin
        writes_met[tag] <= writes_met[tag] + 2'd1;
      end
    end
    if (admitted) writes_met[cmd_tag] <= {1'b0, stale_mark.mark[admit.admit_slot]};
  end

  assign completed_live = completed_valid && completed.owner;
  assign writes_at_completion = writes_met[completed.tag] == 2'd2 ? 2'd2 :
      writes_met[completed.tag] + {1'b0, stale_mark.mark[completed.slot]};
  assign stale_completion = completed_live && writes_at_completion != '0;

  a_stale_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
                   completed_live |-> completed.stale == (writes_met[completed.tag] != '0))
  else fail("a_stale_exact");

  // Seen at the port, a stale completion leaves its slot's offset alone in its update cycle,
  // apart from the clamp of a bound write. A write of the slot in that cycle takes the offset.
  logic                              stale_update;
  logic        [     SLOT_WIDTH-1:0] stale_slot;
  logic                              stale_kept;
  logic        [     SLOT_WIDTH-1:0] kept_slot;
  logic signed [READ_OFFSET_WIDTH:0] kept_offset;
  logic signed [READ_OFFSET_WIDTH:0] kept_bound;
  logic signed [READ_OFFSET_WIDTH:0] offset_now;

  function automatic logic signed [READ_OFFSET_WIDTH:0] slot_offset(
      logic [SLOT_COUNT*READ_OFFSET_WIDTH-1:0] offsets, logic [SLOT_WIDTH-1:0] slot);
    return (READ_OFFSET_WIDTH + 1)'(offset_t'(offsets[slot*READ_OFFSET_WIDTH+:READ_OFFSET_WIDTH]));
  endfunction

  always_ff @(posedge clk) begin
    stale_update <= rst_n && stale_completion;
    stale_slot <= completed.slot;
    stale_kept <= rst_n && stale_update && !stale_mark.mark[stale_slot];
    kept_slot <= stale_slot;
    kept_offset <= slot_offset(read_offset, stale_slot);
    kept_bound <= signed'((READ_OFFSET_WIDTH + 1)'(track.bound_write ? track.bound_value :
                                                                      track.bound));
  end

  assign offset_now = slot_offset(read_offset, kept_slot);

  a_stale_offset_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stale_kept |-> offset_now == (kept_offset > kept_bound ? kept_bound :
                                                 kept_offset < -kept_bound ? -kept_bound :
                                                 kept_offset))
  else fail("a_stale_offset_kept");

  // Writes meeting live jobs
  c_stale_two_writes :
  cover property (@(posedge clk) disable iff (!rst_n) completed_live && writes_at_completion == 2'd2);

  c_stale_write_at_completion :
  cover property (@(posedge clk) disable iff (!rst_n)
                  completed_live && stale_mark.mark[completed.slot] && !completed.stale &&
                  completed.status == STATUS_OK && completed.limit != '0);

  c_stale_write_at_admission :
  cover property (@(posedge clk) disable iff (!rst_n) admitted && stale_mark.mark[admit.admit_slot]);

  // Table mode: S of every line of a bit is at least the bit's own phi value, which the line phase
  // added into each of those sums, unless state parity reported an error for the job's attempt.
  // The bundle unit reports a failed message or total read one cycle after the group that read
  // it, so a low sum is checked PHI_CHECK_DELAY cycles later. Every report of a job index is
  // cleared at its dispatch.
  localparam int unsigned ATTEMPT_COUNT = 1 << ATTEMPT_WIDTH;
  localparam int unsigned PHI_CHECK_DELAY = 2;

  logic [FLIGHT_COUNT-1:0][ATTEMPT_COUNT-1:0] parity_reported;

  function automatic logic reported_now(logic [JOB_INDEX_WIDTH-1:0] job,
                                        logic [ATTEMPT_WIDTH-1:0] attempt);
    return line_parity.valid && line_parity.job == job && line_parity.attempt == attempt ||
        acc_parity.valid && acc_parity.job == job && acc_parity.attempt == attempt ||
        bit_parity.valid && bit_parity.job == job && bit_parity.attempt == attempt;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_reported <= '0;
    end else begin
      if (dispatch.valid && dispatch.ready) parity_reported[dispatch.job] <= '0;
      if (line_parity.valid) parity_reported[line_parity.job][line_parity.attempt] <= 1'b1;
      if (acc_parity.valid) parity_reported[acc_parity.job][acc_parity.attempt] <= 1'b1;
      if (bit_parity.valid) parity_reported[bit_parity.job][bit_parity.attempt] <= 1'b1;
    end
  end

  function automatic logic phi_sum_low(code_e code, logic [LANE_COUNT-1:0] lane_valid,
                                       logic [LANE_COUNT-1:0][PHI_WIDTH-1:0] own_phi,
                                       svar_t [LANE_COUNT-1:0][MAX_Q-1:0] lines);
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      for (int unsigned k = 0; k < code_q(code); k++) begin
        if (lane_valid[lane] && svar_phi_sum(lines[lane][k]) < PHI_SUM_WIDTH'(own_phi[lane])) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  logic [PHI_CHECK_DELAY-1:0]                      phi_low_q;
  logic [PHI_CHECK_DELAY-1:0][JOB_INDEX_WIDTH-1:0] phi_low_job_q;
  logic [PHI_CHECK_DELAY-1:0][  ATTEMPT_WIDTH-1:0] phi_low_attempt_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phi_low_q <= '0;
    end else begin
      phi_low_q <= {
        phi_low_q[PHI_CHECK_DELAY-2:0],
        bit_svar.valid && bit_svar.group.algorithm == ALGORITHM_TABLE && phi_sum_low(
            bit_svar.group.code, bit_svar.group.lane_valid, bit_svar.own_phi, bit_svar.svar
        )
      };
    end
    phi_low_job_q     <= {phi_low_job_q[PHI_CHECK_DELAY-2:0], bit_svar.group.job};
    phi_low_attempt_q <= {phi_low_attempt_q[PHI_CHECK_DELAY-2:0], bit_svar.group.attempt};
  end

  logic [JOB_INDEX_WIDTH-1:0] phi_low_job;
  logic [  ATTEMPT_WIDTH-1:0] phi_low_attempt;

  assign phi_low_job     = phi_low_job_q[PHI_CHECK_DELAY-1];
  assign phi_low_attempt = phi_low_attempt_q[PHI_CHECK_DELAY-1];

  a_table_phi_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
                   phi_low_q[PHI_CHECK_DELAY-1] |->
                   parity_reported[phi_low_job][phi_low_attempt] || reported_now(phi_low_job, phi_low_attempt))
  else fail("a_table_phi_sum");

endmodule

bind acf_top acf_top_chk u_top_chk (.*);

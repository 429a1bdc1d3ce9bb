// Unit testbench for acf_jobq with stand-ins for its neighbours
module jobq_tb;
  import acf_pkg::*;

  localparam int MaxCommands = 16384;
  localparam int TimeoutCycles = 400000;
  localparam int TagCount = 2 ** TAG_WIDTH;

  // What the stand-ins do with one command
  typedef struct {
    int       pass_gap;
    bit [2:0] framing;
    bit       zero;
    int       corrected;
    int       up;
    int       verdict_delay;
    bit       load_zero;
    int       soft_zero_at;
    int       soft_corrected;
    int       soft_up;
  } script_t;

  typedef struct {
    bit [TAG_WIDTH-1:0]   tag;
    bit [SLOT_WIDTH-1:0]  slot;
    bit [READS_WIDTH-1:0] reads;
    bit [OP_WIDTH-1:0]    op;
    bit                   invalid;
    bit                   bank;
    bit                   stale;
    int                   admit_cycle;
    script_t              script;
    bit [WORD_WIDTH-1:0]  cfg;
    bit                   parity_ok;
    bit                   dispatched;
    int                   dispatch_cycle;
    int                   job;
    route_e               route;
    int                   passes;
    int                   passes_sent;
    int                   next_close_cycle;
    int                   closes;
    int                   last_close_cycle;
    bit                   verdict_seen;
    int                   verdict_cycle;
    bit                   aborted;
    int                   abort_cycle;
    bit                   handed;
    int                   handed_cycle;
    done_t                accepted;
    bit                   completed;
    bit                   soft_path;
    int                   soft_rank;
    bit                   parity_at_close;
    bit                   handed_soft;
    int                   context_id;
    int                   lines_done;
    int                   limit;
    int                   track_limit;
    int                   load_cycle;
    bit                   loaded;
    int                   leave_cycle;
    int                   line_phases;
    int                   bit_phases;
    bit                   verdict_wait;
    bit                   soft_over;
    bit [1:0]             load_attempt;
    bit [1:0]             bit_attempt;
    int                   restarts;
    int                   table_phases;
    int                   table_phases_restarted;
    bit                   corrupt;
    int                   corrupt_cycle;
    bit                   state_error;
  } command_t;

  // Clock and reset
  logic clk;
  logic rst_n;
  int   cycle;
  bit   reset_edge;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Command port
  logic                   cmd_valid;
  logic                   cmd_ready;
  logic [  TAG_WIDTH-1:0] cmd_tag;
  logic [ SLOT_WIDTH-1:0] cmd_slot;
  logic [READS_WIDTH-1:0] cmd_reads;
  logic [   OP_WIDTH-1:0] cmd_op;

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

  acf_jobq dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_valid   (cmd_valid),
      .cmd_ready   (cmd_ready),
      .cmd_tag     (cmd_tag),
      .cmd_slot    (cmd_slot),
      .cmd_reads   (cmd_reads),
      .cmd_op      (cmd_op),
      .admit       (admit.jobq),
      .profile     (profile.jobq),
      .abort       (abort.sink),
      .dispatch    (dispatch.jobq),
      .pass        (pass.jobq),
      .hard_verdict(hard_verdict.sink),
      .enc_verdict (enc_verdict.sink),
      .load_verdict(load_verdict.sink),
      .soft_verdict(soft_verdict.sink),
      .load        (load.scheduler),
      .line_phase  (line_phase.scheduler),
      .bit_phase   (bit_phase.scheduler),
      .hard_done   (hard_done.jobq),
      .soft_done   (soft_done.jobq),
      .line_parity (line_parity.sink),
      .acc_parity  (acc_parity.sink),
      .bit_parity  (bit_parity.sink),
      .state_error (state_error.jobq),
      .stale       (stale.jobq)
  );

  // Parity flags, from the directed cases or from the stand-ins in random traffic
  logic [RESTART_WIDTH-1:0] seq_restart_limit;
  logic [CONTEXTS_WIDTH-1:0] seq_contexts;
  logic                     seq_flag_valid;
  bit   [              1:0] seq_flag_source;
  logic [CONTEXT_WIDTH-1:0] seq_flag_context;
  logic [JOB_INDEX_WIDTH-1:0] seq_flag_job;
  logic [ATTEMPT_WIDTH-1:0] seq_flag_attempt;
  store_e                   seq_flag_store;
  logic                     env_flag_valid;
  logic [CONTEXT_WIDTH-1:0] env_flag_context;
  logic [JOB_INDEX_WIDTH-1:0] env_flag_job;
  logic [ATTEMPT_WIDTH-1:0] env_flag_attempt;
  int                       state_error_count;
  bit   [    TAG_WIDTH-1:0] state_error_last_tag;

  assign admit.restart_limit = seq_restart_limit;
  assign admit.contexts = seq_contexts;
  assign line_parity.valid = seq_flag_valid && seq_flag_source == 2'd0;
  assign acc_parity.valid = seq_flag_valid && seq_flag_source == 2'd1;
  assign bit_parity.valid = (seq_flag_valid && seq_flag_source == 2'd2) || env_flag_valid;
  assign line_parity.context_id = seq_flag_context;
  assign acc_parity.context_id = seq_flag_context;
  assign bit_parity.context_id = env_flag_valid ? env_flag_context : seq_flag_context;
  assign line_parity.job = seq_flag_job;
  assign acc_parity.job = seq_flag_job;
  assign bit_parity.job = env_flag_valid ? env_flag_job : seq_flag_job;
  assign line_parity.attempt = seq_flag_attempt;
  assign acc_parity.attempt = seq_flag_attempt;
  assign bit_parity.attempt = env_flag_valid ? env_flag_attempt : seq_flag_attempt;
  assign line_parity.store = seq_flag_store;
  assign acc_parity.store = STORE_BUNDLE;
  assign bit_parity.store = env_flag_valid ? STORE_MSG : seq_flag_store;
  assign line_parity.bit_phase = 1'b0;
  assign acc_parity.bit_phase = 1'b0;
  assign bit_parity.bit_phase = 1'b1;

  // Knobs
  bit                       random_mode;
  bit                       ingress_pause;
  bit                       verdict_pause;
  int                       dispatch_ready_pct;
  int                       done_ready_pct;
  bit                       dispatch_ready_manual_mode;
  logic                     dispatch_ready_manual;
  bit                       done_ready_manual_mode;
  logic                     done_ready_manual;
  bit                       complete_manual;
  int                       complete_delay_max;
  int                       load_ready_pct;
  int                       load_latency_min;
  int                       load_latency_max;
  int                       verdict_after_min;
  int                       verdict_after_max;
  int                       drain_min                  [2];
  int                       drain_max                  [2];
  int                       step_scale;
  int                       random_flag_pct;
  int                       random_contexts_pct;
  int                       random_kmax;
  int                       random_abort_pct;
  int                       random_bank_pct;
  int                       random_hold_pct;
  int                       tag_pool;
  int                       random_mark_pct;
  bit                       mark_with_command;
  script_t                  next_script;

  // Sequencer drives
  logic                     seq_abort_valid;
  logic    [ TAG_WIDTH-1:0] seq_abort_tag;
  logic    [SLOT_COUNT-1:0] seq_bank;
  logic    [SLOT_COUNT-1:0] seq_hold;
  logic    [SLOT_COUNT-1:0] seq_mark;
  logic                     manual_complete_valid;
  logic                     manual_complete_soft;
  done_t                    manual_complete_rec;

  // Stand-in drives
  logic    [SLOT_COUNT-1:0] env_mark;
  logic                     env_abort_valid;
  logic    [ TAG_WIDTH-1:0] env_abort_tag;
  logic    [SLOT_COUNT-1:0] env_bank;
  logic    [SLOT_COUNT-1:0] env_hold;
  logic                     env_dispatch_ready;
  logic                     env_done_ready;
  logic                     env_soft_ready;
  logic                     env_hard_complete;
  logic                     env_soft_complete;
  done_t                    env_complete_rec;

  assign abort.valid = seq_abort_valid || env_abort_valid;
  assign abort.tag = seq_abort_valid ? seq_abort_tag : env_abort_tag;
  assign admit.admission_bank = random_mode ? env_bank : seq_bank;
  assign admit.slot_hold = random_mode ? env_hold : seq_hold;
  assign dispatch.ready = dispatch_ready_manual_mode ? dispatch_ready_manual : env_dispatch_ready;
  assign hard_done.ready = done_ready_manual_mode ? done_ready_manual : env_done_ready;
  assign soft_done.ready = done_ready_manual_mode ? done_ready_manual : env_soft_ready;
  assign hard_done.complete_valid = complete_manual ?
      (manual_complete_valid && !manual_complete_soft) : env_hard_complete;
  assign soft_done.complete_valid = complete_manual ?
      (manual_complete_valid && manual_complete_soft) : env_soft_complete;
  assign hard_done.complete_rec = complete_manual ? manual_complete_rec : env_complete_rec;
  assign soft_done.complete_rec = complete_manual ? manual_complete_rec : env_complete_rec;
  assign pass.drop = 1'b0;
  assign stale.mark = env_mark | seq_mark |
      (mark_with_command && cmd_valid && cmd_ready ? SLOT_COUNT'(1) << cmd_slot : '0);

  // Profiles of the register file stand-in
  logic     [WORD_WIDTH-1:0] profile_cfg         [  SLOT_COUNT] [BANK_COUNT];
  bit                        profile_parity_ok   [  SLOT_COUNT] [BANK_COUNT];
  int                        profile_limit       [  SLOT_COUNT] [BANK_COUNT];

  // Scoreboard
  command_t                  commands            [ MaxCommands];
  command_t                  blank_command;
  int                        admitted_total;
  int                        completed_total;
  int                        expect_dispatch     [           $];
  int                        expect_done         [           $];
  int                        expect_soft         [           $];
  int                        soft_entered;
  int                        last_load_rank;
  int                        ingress_queue       [           $];
  int                        out_queue           [           $];
  int                        out_due             [           $];
  int                        hard_verdict_ids    [           $];
  int                        hard_verdict_due    [           $];
  int                        enc_verdict_ids     [           $];
  int                        enc_verdict_due     [           $];
  int                        job_owner           [FLIGHT_COUNT];
  bit                        tag_live            [    TagCount];
  int                        tag_owner           [    TagCount];
  int                        live_count          [  SLOT_COUNT] [BANK_COUNT];
  int                        last_complete_cycle;
  int                        last_dispatch_cycle;
  int                        last_abort_cycle;
  int                        status_seen         [           8];
  int                        errors;
  int                        checks;

  // Stand-in state of the soft path
  typedef struct {
    int     id;
    int     due;
    bit     zero;
    bit [1:0] attempt;
  } verdict_t;

  typedef struct {
    int       id;
    int       due;
    int       context_id;
    bit       line;
    bit [1:0] attempt;
  } drain_t;

  typedef struct {
    int       due;
    int       id;
    bit [1:0] attempt;
    int       context_id;
    bit       stale;
  } flag_t;

  int       load_verdict_ids                                           [$];
  int       load_verdict_due                                           [$];
  verdict_t soft_verdicts                                              [$];
  flag_t    env_flags                                                  [$];
  drain_t   drains                                                     [2] [$];
  int       issue_first                                                [2];
  int       issue_end                                                  [2];
  int       last_done                                                  [2];
  int       context_phase                                              [CONTEXT_COUNT];
  int       context_owner                                              [CONTEXT_COUNT];
  int       ring_owner;
  int       phases_started                                             [2];
  int       back_to_back                                               [2];
  int       one_gap                                                    [2];
  int       speculative_lines;
  int       dropped_lines;
  int       soft_completions;
  int       random_flags;
  int       contexts_seen;
  int       bound_now;
  int       bound_most;
  int       algorithm_phases                                           [2];
  int       algorithm_switches;
  algorithm_e last_algorithm                                           [2];

  int       dispatch_soft_id;

  // Expected behaviour, from the interface specification
  function automatic bit [POLICY_WIDTH-1:0] cfg_policy(bit [WORD_WIDTH-1:0] cfg);
    return cfg[CFG_POLICY_LSB+:POLICY_WIDTH];
  endfunction

  function automatic code_e cfg_code(bit [WORD_WIDTH-1:0] cfg);
    return code_e'(cfg[CFG_CODE_LSB+:CODE_WIDTH]);
  endfunction

  function automatic int cfg_shortening(bit [WORD_WIDTH-1:0] cfg);
    return int'(cfg[CFG_SHORTEN_LSB+:POS_WIDTH]);
  endfunction

  function automatic int cfg_kmax(bit [WORD_WIDTH-1:0] cfg);
    return int'(cfg[CFG_KMAX_LSB+:ITER_WIDTH]);
  endfunction

  function automatic bit is_encode(int id);
    return commands[id].op == 2'd1;
  endfunction

  function automatic bit three_reads(int id);
    return commands[id].reads == 2'd3;
  endfunction

  function automatic bit stage_hard(int id);
    return cfg_policy(commands[id].cfg) [0];
  endfunction

  function automatic bit stage_soft1(int id);
    bit [2:0] policy = cfg_policy(commands[id].cfg);
    return policy[1] && !(three_reads(id) && policy[2]);
  endfunction

  function automatic bit stage_soft3(int id);
    return cfg_policy(commands[id].cfg) [2] && three_reads(id);
  endfunction

  function automatic bit no_stage(int id);
    return !is_encode(id) && !stage_hard(id) && !stage_soft1(id) && !stage_soft3(id);
  endfunction

  function automatic route_e expected_route(int id);
    if (!commands[id].parity_ok || no_stage(id)) return ROUTE_SINK;
    if (is_encode(id)) return ROUTE_ENC;
    if (stage_hard(id)) return ROUTE_HARD;
    return ROUTE_SOFT;
  endfunction

  function automatic bit expected_invalid(bit [TAG_WIDTH-1:0] tag, bit [READS_WIDTH-1:0] reads,
                                          bit [OP_WIDTH-1:0] op);
    if (op > 2'd1) return 1'b1;
    if (reads != 2'd1 && reads != 2'd3) return 1'b1;
    if (op == 2'd1 && reads != 2'd1) return 1'b1;
    return tag_live[tag];
  endfunction

  function automatic done_t expected_record(int id);
    done_t rec;
    int    shortening;
    code_e code;
    bit    framing;

    rec = '0;
    rec.tag = commands[id].tag;
    rec.slot = commands[id].slot;
    rec.stale = commands[id].stale;
    rec.status = STATUS_INVALID;
    rec.stage = STAGE_NONE;
    rec.source = SOURCE_NONE;
    if (commands[id].invalid) return rec;

    rec.job = JOB_INDEX_WIDTH'(commands[id].job);
    rec.bound = 1'b1;
    rec.owner = 1'b1;
    rec.bank = commands[id].bank;
    rec.limit = LIMIT_WIDTH'(commands[id].track_limit);
    code = cfg_code(commands[id].cfg);
    shortening = cfg_shortening(commands[id].cfg);
    framing = |(commands[id].script.framing & ((3'b001 << commands[id].passes) - 3'b001));

    if (commands[id].aborted) begin
      rec.status = STATUS_ABORTED;
      if (commands[id].soft_path) rec.restarts = RESTART_WIDTH'(commands[id].restarts);
    end else if (framing) begin
      rec.status = STATUS_FRAMING_ERROR;
    end else if (!commands[id].parity_ok) begin
      rec.status = STATUS_PROFILE_ERROR;
    end else if (no_stage(id)) begin
      rec.status = STATUS_INVALID;
    end else if (is_encode(id)) begin
      rec.status = STATUS_OK;
      rec.source = SOURCE_ENC_STAGING;
      rec.bit_count = BIT_COUNT_WIDTH'(int'(code_n(code)) - shortening);
    end else if (commands[id].soft_path) begin
      // Soft stage: parity again at its start, then the load verdict, then one verdict per
      // iteration up to Kmax
      rec.restarts = RESTART_WIDTH'(commands[id].restarts);
      rec.stage = stage_soft3(id) ? STAGE_SOFT3 : STAGE_SOFT1;
      rec.bit_count = BIT_COUNT_WIDTH'(int'(code_k(code)) - shortening);
      if (!commands[id].parity_at_close) begin
        rec.status = STATUS_PROFILE_ERROR;
        rec.stage = STAGE_NONE;
        rec.bit_count = '0;
      end else if (commands[id].state_error) begin
        rec.status = STATUS_STATE_ERROR;
        rec.stage = STAGE_NONE;
        rec.bit_count = '0;
      end else if (commands[id].script.load_zero) begin
        rec.status = STATUS_OK;
        rec.corrected = BIT_COUNT_WIDTH'(commands[id].script.corrected);
        rec.up = BIT_COUNT_WIDTH'(commands[id].script.up);
        rec.source = SOURCE_SOFT_STAGING;
      end else if (commands[id].script.soft_zero_at >= 1 &&
                   commands[id].script.soft_zero_at <= cfg_kmax(commands[id].cfg)) begin
        rec.status = STATUS_OK;
        rec.iterations = ITER_WIDTH'(commands[id].script.soft_zero_at);
        rec.corrected = BIT_COUNT_WIDTH'(commands[id].script.soft_corrected);
        rec.up = BIT_COUNT_WIDTH'(commands[id].script.soft_up);
        rec.source = SOURCE_SOFT_STAGING;
      end else begin
        rec.status = STATUS_UNCORRECTABLE;
        rec.iterations = ITER_WIDTH'(cfg_kmax(commands[id].cfg));
        rec.retry = cfg_policy(commands[id].cfg) [2] && !three_reads(id);
        rec.source = SOURCE_READ0;
      end
    end else if (stage_hard(id) && commands[id].script.zero) begin
      rec.status = STATUS_OK;
      rec.stage = STAGE_HARD;
      rec.corrected = BIT_COUNT_WIDTH'(commands[id].script.corrected);
      rec.up = BIT_COUNT_WIDTH'(commands[id].script.up);
      rec.source = SOURCE_HARD_STAGING;
      rec.bit_count = BIT_COUNT_WIDTH'(int'(code_k(code)) - shortening);
    end else begin
      rec.status = STATUS_UNCORRECTABLE;
      rec.stage = stage_hard(id) ? STAGE_HARD : STAGE_NONE;
      rec.retry = cfg_policy(commands[id].cfg) [2] && !three_reads(id);
      rec.source = SOURCE_READ0;
      rec.bit_count = BIT_COUNT_WIDTH'(int'(code_k(code)) - shortening);
    end
    return rec;
  endfunction

  // Checks
  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic string show(done_t rec);
    string head;
    string tail;
    head = $sformatf(
        "job %0d bound %0b owner %0b tag %02h status %0d retry %0b stage %0d",
        rec.job,
        rec.bound,
        rec.owner,
        rec.tag,
        rec.status,
        rec.retry,
        rec.stage
    );
    tail = $sformatf(
        "iter %0d corr %0d up %0d slot %0d bank %0b limit %0d stale %0b source %0d bits %0d",
        rec.iterations,
        rec.corrected,
        rec.up,
        rec.slot,
        rec.bank,
        rec.limit,
        rec.stale,
        rec.source,
        rec.bit_count
    );
    return {head, " ", tail};
  endfunction

  // Scoreboard updates, in the order the specification resolves same-cycle requests
  function automatic void clear_model();
    expect_dispatch.delete();
    expect_done.delete();
    expect_soft.delete();
    load_verdict_ids.delete();
    load_verdict_due.delete();
    soft_verdicts.delete();
    env_flags.delete();
    for (int unit = 0; unit < 2; unit++) begin
      drains[unit].delete();
      issue_first[unit] = 0;
      issue_end[unit] = 0;
      last_done[unit] = 0;
    end
    for (int index = 0; index < CONTEXT_COUNT; index++) begin
      context_phase[index] = -1;
      context_owner[index] = -1;
    end
    ring_owner = -1;
    last_load_rank = -1;
    dispatch_soft_id = -1;
    ingress_queue.delete();
    out_queue.delete();
    out_due.delete();
    hard_verdict_ids.delete();
    hard_verdict_due.delete();
    enc_verdict_ids.delete();
    enc_verdict_due.delete();
    for (int index = 0; index < FLIGHT_COUNT; index++) job_owner[index] = -1;
    for (int tag = 0; tag < TagCount; tag++) tag_live[tag] = 1'b0;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      for (int bank = 0; bank < BANK_COUNT; bank++) live_count[slot][bank] = 0;
    end
  endfunction

  function automatic void check_state();
    int in_flight = 0;
    for (int index = 0; index < FLIGHT_COUNT; index++) begin
      if (job_owner[index] >= 0) in_flight++;
    end
    check(admit.flight_count == (JOB_INDEX_WIDTH + 1)'(in_flight), $sformatf(
          "flight_count %0d, expected %0d", admit.flight_count, in_flight));
    check(admit.pending_count >= (PENDING_INDEX_WIDTH + 1)'(expect_dispatch.size()),
          "pending_count below the bound jobs waiting");
    check_waiting();
  endfunction

  function automatic int waiting_count(bit [TAG_WIDTH-1:0] tag);
    int found = 0;
    for (int index = 0; index < PENDING_DEPTH; index++) begin
      if (dispatch.waiting_valid[index] && dispatch.waiting_tag[index] == tag) found++;
    end
    return found;
  endfunction

  // The waiting list holds exactly the bound commands not yet dispatched, each once
  function automatic void check_waiting();
    check($countones(dispatch.waiting_valid) == expect_dispatch.size(), $sformatf(
          "waiting list holds %0d jobs, expected %0d", $countones(dispatch.waiting_valid),
          expect_dispatch.size()));
    foreach (expect_dispatch[i]) begin
      int id = expect_dispatch[i];
      check(waiting_count(commands[id].tag) == 1, $sformatf(
            "tag %02h of command %0d is in the waiting list %0d times", commands[id].tag, id,
            waiting_count(commands[id].tag)));
      for (int index = 0; index < PENDING_DEPTH; index++) begin
        if (dispatch.waiting_valid[index] && dispatch.waiting_tag[index] == commands[id].tag) begin
          check(int'(dispatch.waiting_last_pass[index]) == commands[id].passes - 1, $sformatf(
                "waiting job %02h has last pass %0d, expected %0d", commands[id].tag,
                dispatch.waiting_last_pass[index], commands[id].passes - 1));
        end
      end
    end
  endfunction

  function automatic void on_done(bit via_soft);
    int    id;
    done_t expected;
    done_t actual;
    if (via_soft ? !(soft_done.valid && soft_done.ready) : !(hard_done.valid && hard_done.ready)) return;
    actual = via_soft ? soft_done.rec : hard_done.rec;
    if (via_soft ? expect_soft.size() == 0 : expect_done.size() == 0) begin
      fail($sformatf("%s record with nothing expected: %s", via_soft ? "soft" : "hard", show(actual)));
      return;
    end
    id = via_soft ? expect_soft.pop_front() : expect_done.pop_front();
    expected = expected_record(id);
    if (!expected.bound) expected.job = actual.job;

    // An abort that meets a corrupt attempt with a restart left may land after the restart pick,
    // which counts the restart, and before its load, the only part of it the bench sees
    if (via_soft && expected.status == STATUS_ABORTED && commands[id].corrupt &&
        commands[id].restarts < commands[id].limit &&
        int'(actual.restarts) == commands[id].restarts + 1) begin
      expected.restarts = actual.restarts;
    end
    check(actual === expected, $sformatf(
          "record of command %0d\n  got      %s\n  expected %s", id, show(actual), show(expected)));
    if (!commands[id].invalid) begin
      check(commands[id].closes == commands[id].passes, $sformatf(
            "record of command %0d admitted_before its last pass closed", id));
      if (commands[id].route == ROUTE_HARD || commands[id].route == ROUTE_ENC) begin
        check(commands[id].verdict_seen, $sformatf(
              "record of command %0d admitted_before its verdict", id));
      end
    end
    if (via_soft) check_soft_phases(id, actual);
    status_seen[actual.status]++;
    commands[id].handed_soft = via_soft;
    commands[id].handed = 1'b1;
    commands[id].handed_cycle = cycle;
    commands[id].accepted = actual;
    out_queue.push_back(id);
    out_due.push_back(cycle + $urandom_range(complete_delay_max));
  endfunction

  // An offset write marks every command of its slot that job tracking still holds, from the
  // admission cycle on. A record handed over in this cycle has left, and the output unit marks it.
  int unhanded[$];

  function automatic void on_mark();
    int kept[$];
    foreach (unhanded[index]) begin
      automatic int id = unhanded[index];
      if (commands[id].handed) continue;
      if (stale.mark[commands[id].slot]) commands[id].stale = 1'b1;
      kept.push_back(id);
    end
    unhanded = kept;
  endfunction

  function automatic void on_abort();
    int id;
    if (!abort.valid) return;
    last_abort_cycle = cycle;
    if (!tag_live[abort.tag]) return;
    id = tag_owner[abort.tag];
    if (!commands[id].handed) begin
      commands[id].aborted = 1'b1;
      commands[id].abort_cycle = cycle;
    end
  endfunction

  // Soft path entry, in the order the specification gives: a failed HARD verdict with a soft
  // stage to follow, then a dispatch whose first stage is soft
  function automatic void enter_soft(int id);
    int position[$];
    commands[id].soft_path = 1'b1;
    commands[id].soft_rank = soft_entered++;
    position = expect_done.find_first_index(x) with (x == id);
    if (position.size() == 0) fail($sformatf("command %0d not in the hard order", id));
    else expect_done.delete(position[0]);
    expect_soft.push_back(id);
  endfunction

  // Stand-ins of the loader, the two ring controller issuers and the remainder unit
  function automatic int cfg_tau8(bit [WORD_WIDTH-1:0] cfg);
    return int'(cfg[CFG_TAU_LSB+:SCALE_WIDTH]);
  endfunction

  function automatic int cfg_lambda8(bit [WORD_WIDTH-1:0] cfg);
    return int'(cfg[CFG_LAMBDA_LSB+:SCALE_WIDTH]);
  endfunction

  function automatic algorithm_e cfg_algorithm(bit [WORD_WIDTH-1:0] cfg);
    return algorithm_e'(cfg[CFG_ALGORITHM_BIT]);
  endfunction

  // A job that can no longer hold its context for a new phase
  function automatic bit soft_ended(int id);
    return commands[id].soft_over || commands[id].handed || commands[id].aborted ||
        commands[id].corrupt || commands[id].bit_phases >= cfg_kmax(commands[id].cfg);
  endfunction

  // No phase may start for a job aborted or flagged two cycles before the start or earlier
  function automatic bit stopped_before(int id, int start_cycle);
    return (commands[id].aborted && commands[id].abort_cycle <= start_cycle - 2) ||
        (commands[id].corrupt && commands[id].corrupt_cycle <= start_cycle - 2);
  endfunction

  function automatic void check_soft_phases(int id, done_t rec);
    int kmax = cfg_kmax(commands[id].cfg);
    int lines = commands[id].line_phases;
    int bits = commands[id].bit_phases;
    soft_completions++;
    if (commands[id].load_cycle != 0) begin
      check(commands[id].load_cycle > commands[id].last_close_cycle, $sformatf(
            "command %0d loaded before its last pass closed", id));
    end
    case (rec.status)
      STATUS_OK: begin
        check(bits == int'(rec.iterations) && (lines == bits || (bits > 0 && lines == bits + 1)),
              $sformatf("command %0d OK after %0d iterations ran %0d line and %0d bit phases", id,
                        rec.iterations, lines, bits));
        if (bits > 0 && lines == bits + 1) dropped_lines++;
      end
      STATUS_UNCORRECTABLE: begin
        check(bits == kmax && lines == kmax, $sformatf(
              "command %0d failed at Kmax %0d after %0d line and %0d bit phases", id, kmax, lines,
              bits));
      end
      STATUS_STATE_ERROR: begin
        check(commands[id].corrupt && commands[id].load_cycle != 0, $sformatf(
              "command %0d ended as STATE_ERROR with no flag on its last attempt", id));
      end
      STATUS_ABORTED: begin
        check(bits <= kmax && lines <= bits + 1, $sformatf(
              "aborted command %0d ran %0d line and %0d bit phases", id, lines, bits));
      end
      default: begin
        check(lines == 0 && bits == 0 && commands[id].load_cycle == 0, $sformatf(
              "command %0d with status %0d was loaded or decoded", id, rec.status));
      end
    endcase
  endfunction

  // Groups of a phase: the code's steps, shortened by step_scale to keep the runs short
  function automatic int phase_steps(code_e code);
    int steps = int'(code_steps(code));
    return steps > step_scale ? steps / step_scale : 2;
  endfunction

  // A flag that makes the attempt corrupt: restart if one is left, STATE_ERROR otherwise
  function automatic void mark_corrupt(int id, int flag_cycle);
    if (commands[id].corrupt) return;
    commands[id].corrupt = 1'b1;
    commands[id].corrupt_cycle = flag_cycle;
    commands[id].state_error = commands[id].restarts >= commands[id].limit;
  endfunction

  function automatic void on_start(bit line);
    int       id;
    int       context_index;
    int       steps;
    int       done_cycle;
    int       unit = line ? 0 : 1;
    code_e    code;
    bit       from_channel;
    algorithm_e algorithm;
    verdict_t verdict;
    flag_t    flag;

    if (line ? !line_phase.start : !bit_phase.start) return;
    context_index = int'(line ? line_phase.context_id : bit_phase.context_id);
    id = job_owner[line ? line_phase.job : bit_phase.job];
    code = line ? line_phase.code : bit_phase.code;
    from_channel = line ? line_phase.from_channel : bit_phase.from_channel;
    algorithm = line ? line_phase.algorithm : bit_phase.algorithm;
    phases_started[unit]++;
    if (issue_end[unit] == cycle) begin
      back_to_back[unit]++;
      if (algorithm != last_algorithm[unit]) algorithm_switches++;
    end
    last_algorithm[unit] = algorithm;
    if (issue_end[unit] == cycle - 1) one_gap[unit]++;

    // The ring controller takes a start while its unit issues nothing or with its last group
    check(!(line ? line_phase.issuing && !line_phase.issue_last :
                   bit_phase.issuing && !bit_phase.issue_last), $sformatf(
          "%s phase started while the unit issues a group before its last", line ? "line" : "bit"));
    check(context_index < CONTEXT_COUNT && context_phase[context_index] < 0, $sformatf(
          "%s phase on context %0d, which has a phase in flight", line ? "line" : "bit",
          context_index));

    steps = phase_steps(code);
    issue_first[unit] = cycle + 1;
    issue_end[unit] = cycle + steps;
    done_cycle = cycle + steps + $urandom_range(drain_max[unit], drain_min[unit]);
    if (done_cycle <= last_done[unit]) done_cycle = last_done[unit] + 1;
    last_done[unit] = done_cycle;
    drains[unit].push_back('{id: id, due: done_cycle, context_id: context_index, line: line,
                             attempt: line ? line_phase.attempt : bit_phase.attempt});
    if (context_index < CONTEXT_COUNT) context_phase[context_index] = unit;

    if (id < 0 || !commands[id].soft_path || !commands[id].loaded) begin
      fail($sformatf("%s phase for a job that is not loaded", line ? "line" : "bit"));
      return;
    end
    check(!stopped_before(id, cycle) &&
              !(commands[id].soft_over && commands[id].leave_cycle <= cycle - 3), $sformatf(
          "%s phase of command %0d after it ended", line ? "line" : "bit", id));
    check((line ? line_phase.attempt : bit_phase.attempt) == commands[id].load_attempt,
          $sformatf("phase of command %0d names an old attempt", id));
    check(
        code == cfg_code(commands[id].cfg) &&
            int'(line ? line_phase.shortening : bit_phase.shortening) ==
            cfg_shortening(commands[id].cfg) &&
            int'(line ? line_phase.tau8 : bit_phase.tau8) == cfg_tau8(commands[id].cfg) &&
            int'(line ? line_phase.lambda8 : bit_phase.lambda8) == cfg_lambda8(commands[id].cfg) &&
            algorithm === cfg_algorithm(commands[id].cfg),
        $sformatf("phase fields of command %0d", id));
    algorithm_phases[algorithm == ALGORITHM_TABLE]++;
    if (algorithm == ALGORITHM_TABLE) begin
      commands[id].table_phases++;
      if (commands[id].restarts > 0) commands[id].table_phases_restarted++;
    end

    if (line) begin
      check(
          from_channel == (commands[id].line_phases == 0) &&
              commands[id].line_phases == commands[id].bit_phases &&
              commands[id].bit_phases < cfg_kmax(commands[id].cfg),
          $sformatf(
          "line phase of command %0d after %0d line and %0d bit phases, from channel %0b",
          id,
          commands[id].line_phases,
          commands[id].bit_phases,
          from_channel
          ));
      if (from_channel) begin
        check(ring_owner == id, $sformatf("command %0d binds without the channel ring", id));
        if (context_index < CONTEXT_COUNT) begin
          check(context_owner[context_index] < 0 || soft_ended(context_owner[context_index]),
                $sformatf("command %0d binds context %0d of a live job", id, context_index));
          context_owner[context_index] = id;
        end
        commands[id].context_id = context_index;
      end else begin
        check(commands[id].context_id == context_index, $sformatf(
              "line phase of command %0d on context %0d, bound to %0d", id, context_index,
              commands[id].context_id));
      end
      if (commands[id].verdict_wait) speculative_lines++;
      commands[id].line_phases++;
    end else begin
      check(!from_channel, "bit phase from the channel ring");
      check(
          commands[id].context_id == context_index && !commands[id].verdict_wait &&
              commands[id].line_phases == commands[id].bit_phases + 1 &&
              commands[id].lines_done == commands[id].line_phases &&
              commands[id].bit_phases < cfg_kmax(commands[id].cfg),
          $sformatf(
          "bit phase of command %0d on context %0d after %0d line and %0d bit phases",
          id,
          context_index,
          commands[id].line_phases,
          commands[id].bit_phases
          ));
      commands[id].bit_phases++;
      commands[id].bit_attempt = bit_phase.attempt;
      commands[id].verdict_wait = 1'b1;
      verdict.id = id;
      verdict.due = done_cycle + $urandom_range(verdict_after_max - verdict_after_min) +
          verdict_after_min;
      if (verdict.due <= cycle) verdict.due = cycle + 1;
      verdict.zero = commands[id].bit_phases == commands[id].script.soft_zero_at;
      verdict.attempt = bit_phase.attempt;
      soft_verdicts.push_back(verdict);

      // Random flags: a bit phase flag by its verdict, or a flag naming an earlier attempt
      if (random_flag_pct > 0 && percent(random_flag_pct)) begin
        flag.due = $urandom_range(verdict.due, cycle + 1);
        flag.id = id;
        flag.attempt = bit_phase.attempt;
        flag.context_id = context_index;
        flag.stale = percent(30);
        env_flags.push_back(flag);
      end
    end
  endfunction

  function automatic void on_phase_done(bit line);
    int     unit = line ? 0 : 1;
    drain_t entry;
    if (line ? !line_phase.done : !bit_phase.done) return;
    if (drains[unit].size() == 0) begin
      fail($sformatf("%s done with no phase in flight", line ? "line" : "bit"));
      return;
    end
    entry = drains[unit].pop_front();
    check(entry.due == cycle && int'(line ? line_phase.done_context : bit_phase.done_context) ==
          entry.context_id, "done out of its stand-in's schedule");
    if (entry.context_id < CONTEXT_COUNT) context_phase[entry.context_id] = -1;
    // The tail of an attempt that has since restarted counts for nothing
    if (line && entry.id >= 0 && entry.attempt == commands[entry.id].load_attempt) begin
      commands[entry.id].lines_done++;
      if (ring_owner == entry.id && commands[entry.id].lines_done == 1) ring_owner = -1;
    end
  endfunction

  function automatic void on_soft();
    int id;
    profile_t expected_profile;

    // Load requests, in soft order, into the channel ring once it is free
    if (load.valid && load.ready) begin
      id = job_owner[load.job];
      expected_profile = profile_unpack(
          {PROFILE_RESET_MAP3_HI, PROFILE_RESET_MAP3_LO, PROFILE_RESET_MAP1, WORD_WIDTH'(0)}
      );
      if (id < 0 || !commands[id].soft_path) begin
        fail($sformatf("load request for job %0d outside the soft path", load.job));
      end else begin
        check(ring_owner < 0, $sformatf(
              "command %0d loaded while command %0d holds the channel ring", id, ring_owner));
        ring_owner = id;
        if (commands[id].load_cycle != 0) begin
          // A restart goes ahead of the soft order and starts a fresh attempt
          check(commands[id].corrupt && load.attempt == commands[id].load_attempt + 2'd1,
                $sformatf("command %0d loaded twice without a corrupt attempt", id));
          commands[id].restarts++;
          commands[id].corrupt = 1'b0;
          commands[id].loaded = 1'b0;
          commands[id].soft_over = 1'b0;
          commands[id].verdict_wait = 1'b0;
          commands[id].line_phases = 0;
          commands[id].bit_phases = 0;
          commands[id].lines_done = 0;
          commands[id].context_id = -1;
          commands[id].leave_cycle = 0;
          for (int index = 0; index < CONTEXT_COUNT; index++) begin
            if (context_owner[index] == id) context_owner[index] = -1;
          end
        end else begin
          check(commands[id].soft_rank > last_load_rank, $sformatf(
                "command %0d loaded out of soft order", id));
          last_load_rank = commands[id].soft_rank;
        end
        commands[id].load_attempt = load.attempt;
        check(
            load.code == cfg_code(commands[id].cfg) &&
                int'(load.shortening) == cfg_shortening(commands[id].cfg) &&
                load.three_reads == stage_soft3(id) && load.map1 == expected_profile.map1 &&
                load.map3 == expected_profile.map3,
            $sformatf("load request fields of command %0d", id));
        commands[id].load_cycle = cycle;
        load_verdict_ids.push_back(id);
        load_verdict_due.push_back(cycle + $urandom_range(load_latency_max, load_latency_min));
      end
    end

    // Verdicts driven in the previous cycle
    if (load_verdict.valid) begin
      id = job_owner[load_verdict.job];
      if (commands[id].script.load_zero) begin
        commands[id].soft_over = 1'b1;
        commands[id].leave_cycle = cycle;
        if (ring_owner == id) ring_owner = -1;
      end else if (commands[id].aborted) begin
        commands[id].leave_cycle = cycle;
        if (ring_owner == id) ring_owner = -1;
      end else begin
        commands[id].loaded = 1'b1;
      end
    end
    if (soft_verdict.valid) begin
      id = job_owner[soft_verdict.job];
      if (soft_verdict.attempt == commands[id].load_attempt) begin
        commands[id].verdict_wait = 1'b0;
        if (soft_verdict.zero) begin
          commands[id].soft_over = 1'b1;
          if (commands[id].leave_cycle == 0) commands[id].leave_cycle = cycle;
        end
      end
    end

    on_start(1'b1);
    on_start(1'b0);
    on_phase_done(1'b1);
    on_phase_done(1'b0);

    // A job aborted while it waits gives the channel ring back
    if (ring_owner >= 0 && commands[ring_owner].loaded && commands[ring_owner].line_phases == 0 &&
        commands[ring_owner].aborted && commands[ring_owner].abort_cycle <= cycle - 2) begin
      ring_owner = -1;
    end

    bound_now = 0;
    for (int index = 0; index < CONTEXT_COUNT; index++) begin
      if (context_owner[index] >= 0 && (!soft_ended(context_owner[index]) ||
                                        context_phase[index] >= 0)) begin
        bound_now++;
      end
    end
    if (bound_now > bound_most) bound_most = bound_now;
  endfunction

  function automatic void on_command();
    int id;
    bit invalid;
    if (!(cmd_valid && cmd_ready)) begin
      check(!admit.admit_valid, "admit_valid without a command handshake");
      return;
    end
    id = admitted_total;
    if (id >= MaxCommands) begin
      fail("too many commands for the scoreboard");
      $finish;
    end
    admitted_total++;
    invalid = expected_invalid(cmd_tag, cmd_reads, cmd_op);
    commands[id] = blank_command;
    commands[id].route = ROUTE_SINK;
    commands[id].accepted = '0;
    commands[id].tag = cmd_tag;
    commands[id].slot = cmd_slot;
    commands[id].reads = cmd_reads;
    commands[id].op = cmd_op;
    commands[id].invalid = invalid;
    commands[id].bank = invalid ? 1'b0 : admit.admission_bank[cmd_slot];
    commands[id].stale = stale.mark[cmd_slot];
    commands[id].admit_cycle = cycle;
    commands[id].script = next_script;
    commands[id].job = -1;
    commands[id].passes = is_encode(id) ? 1 : int'(cmd_reads);
    check(admit.admit_valid == !invalid && admit.admit_slot == cmd_slot, $sformatf(
          "admit_valid %0b for command %0d, expected %0b", admit.admit_valid, id, !invalid));
    unhanded.push_back(id);
    if (!invalid) begin
      tag_live[cmd_tag]  = 1'b1;
      tag_owner[cmd_tag] = id;
      live_count[cmd_slot][commands[id].bank]++;
      expect_dispatch.push_back(id);
    end
    expect_done.push_back(id);
  endfunction

  function automatic void on_complete();
    int    id;
    done_t rec;
    bit    via_hard;
    bit    via_soft;
    via_hard = hard_done.complete_valid;
    via_soft = soft_done.complete_valid;
    if (!via_hard && !via_soft) begin
      check(!admit.release_valid, "release_valid without a completion");
      return;
    end
    check(!(via_hard && via_soft), "completions on both paths in one cycle");
    rec = via_hard ? hard_done.complete_rec : soft_done.complete_rec;
    if (out_queue.size() == 0) begin
      fail("completion with no record handed over");
      return;
    end
    id = out_queue.pop_front();
    void'(out_due.pop_front());
    commands[id].completed = 1'b1;
    completed_total++;
    last_complete_cycle = cycle;
    if (rec.bound) begin
      check(
          admit.release_valid && admit.release_slot == commands[id].slot &&
                admit.release_bank == commands[id].bank,
          $sformatf(
          "release %0b slot %0d bank %0b for command %0d",
          admit.release_valid,
          admit.release_slot,
          admit.release_bank,
          id
          ));
      job_owner[commands[id].job] = -1;
      live_count[commands[id].slot][commands[id].bank]--;
      check(live_count[commands[id].slot][commands[id].bank] >= 0, "live count below zero");
    end else begin
      check(!admit.release_valid, "release_valid for an unbound job");
    end
    if (rec.owner) tag_live[rec.tag] = 1'b0;
  endfunction

  function automatic void on_dispatch();
    int id;
    int job;
    if (!(dispatch.valid && dispatch.ready)) return;
    if (expect_dispatch.size() == 0) begin
      fail($sformatf("dispatch of tag %02h with nothing pending", dispatch.tag));
      return;
    end
    id = expect_dispatch.pop_front();
    job = int'(dispatch.job);
    commands[id].cfg = profile_cfg[commands[id].slot][commands[id].bank];
    commands[id].parity_ok = profile_parity_ok[commands[id].slot][commands[id].bank];
    commands[id].route = expected_route(id);
    commands[id].dispatched = 1'b1;
    commands[id].dispatch_cycle = cycle;
    commands[id].limit = int'(seq_restart_limit);
    commands[id].track_limit = profile_limit[commands[id].slot][commands[id].bank];
    commands[id].job = job;
    commands[id].next_close_cycle = cycle + commands[id].script.pass_gap;
    last_dispatch_cycle = cycle;
    check(dispatch.tag == commands[id].tag, $sformatf(
          "dispatch tag %02h, expected %02h", dispatch.tag, commands[id].tag));
    check(dispatch.route == commands[id].route, $sformatf(
          "dispatch route %0d for command %0d, expected %0d", dispatch.route, id, commands[id].route
          ));
    check(int'(dispatch.pass_count) == commands[id].passes && dispatch.op == op_e'(commands[id].op),
          $sformatf(
          "dispatch passes %0d op %0d for command %0d", dispatch.pass_count, dispatch.op, id));
    check(dispatch.code == cfg_code(commands[id].cfg
          ) && int'(dispatch.shortening) == cfg_shortening(commands[id].cfg), $sformatf(
          "dispatch code %0d shortening %0d for command %0d", dispatch.code, dispatch.shortening, id
          ));
    check(job_owner[job] < 0, $sformatf("dispatch to job %0d still in use", job));
    job_owner[job] = id;
    ingress_queue.push_back(id);
    if (commands[id].route == ROUTE_SOFT) dispatch_soft_id = id;
  endfunction

  function automatic void on_events();
    int id;
    if (pass.close_valid) begin
      id = job_owner[pass.close_job];
      if (id >= 0) begin
        commands[id].closes++;
        commands[id].last_close_cycle = cycle;
        if (commands[id].closes == commands[id].passes) begin
          commands[id].parity_at_close = profile_parity_ok[commands[id].slot][commands[id].bank];
        end
      end
    end
    if (hard_verdict.valid) begin
      id = job_owner[hard_verdict.job];
      if (id >= 0) begin
        commands[id].verdict_seen  = 1'b1;
        commands[id].verdict_cycle = cycle;
        if (!hard_verdict.zero && (stage_soft1(id) || stage_soft3(id))) enter_soft(id);
      end
    end
    if (dispatch_soft_id >= 0) enter_soft(dispatch_soft_id);
    dispatch_soft_id = -1;
    if (enc_verdict.valid) begin
      id = job_owner[enc_verdict.job];
      if (id >= 0) begin
        commands[id].verdict_seen  = 1'b1;
        commands[id].verdict_cycle = cycle;
      end
    end
  endfunction

  // Earliest verdict that is due, or -1
  function automatic int take_verdict(ref int ids[$], ref int due[$]);
    int best = -1;
    int id;
    for (int index = 0; index < ids.size(); index++) begin
      if (due[index] <= cycle + 1 && (best < 0 || due[index] < due[best])) best = index;
    end
    if (best < 0) return -1;
    id = ids[best];
    ids.delete(best);
    due.delete(best);
    return id;
  endfunction

  function automatic bit percent(int value);
    return $urandom_range(99) < value;
  endfunction

  // Stand-ins
  always @(posedge clk) begin
    int    id;
    int    pass_index;
    done_t rec;
    cycle = cycle + 1;

    // Registered outputs show the reset only from the edge after the first reset edge, which may
    // already be the first cycle out of a one-cycle reset
    if (reset_edge) begin
      check(load.valid !== 1'b1 && line_phase.start !== 1'b1 && bit_phase.start !== 1'b1 &&
                soft_done.valid !== 1'b1,
            $sformatf("soft path active in reset (load %b, line start %b, bit start %b, done %b)",
                      load.valid, line_phase.start, bit_phase.start, soft_done.valid));
    end
    reset_edge = !rst_n;

    if (!rst_n) begin
      clear_model();
      check(!cmd_ready, "cmd_ready high in reset");
      profile.rsp_valid <= 1'b0;
      env_dispatch_ready <= 1'b0;
      pass.close_valid <= 1'b0;
      hard_verdict.valid <= 1'b0;
      enc_verdict.valid <= 1'b0;
      env_done_ready <= 1'b0;
      env_hard_complete <= 1'b0;
      env_soft_complete <= 1'b0;
      env_abort_valid <= 1'b0;
      env_soft_ready <= 1'b0;
      load.ready <= 1'b0;
      load_verdict.valid <= 1'b0;
      soft_verdict.valid <= 1'b0;
      line_phase.done <= 1'b0;
      line_phase.issuing <= 1'b0;
      line_phase.issue_next_last <= 1'b0;
      line_phase.issue_last <= 1'b0;
      bit_phase.done <= 1'b0;
      bit_phase.issuing <= 1'b0;
      bit_phase.issue_next_last <= 1'b0;
      bit_phase.issue_last <= 1'b0;
      env_flag_valid <= 1'b0;
      env_mark <= '0;
    end else begin
      check_state();
      on_done(1'b0);
      on_done(1'b1);
      on_mark();
      on_abort();
      on_command();
      on_complete();
      on_dispatch();
      on_events();
      on_soft();
      if (state_error.valid) begin
        state_error_count++;
        state_error_last_tag = state_error.tag;
      end

      // Loader, ring controller and remainder unit of the soft path
      load.ready <= percent(load_ready_pct);
      line_phase.issuing <= issue_first[0] <= cycle + 1 && cycle + 1 <= issue_end[0];
      line_phase.issue_next_last <= issue_first[0] <= cycle + 1 && issue_end[0] == cycle + 2;
      line_phase.issue_last <= issue_end[0] == cycle + 1;
      bit_phase.issuing <= issue_first[1] <= cycle + 1 && cycle + 1 <= issue_end[1];
      bit_phase.issue_next_last <= issue_first[1] <= cycle + 1 && issue_end[1] == cycle + 2;
      bit_phase.issue_last <= issue_end[1] == cycle + 1;
      line_phase.done <= drains[0].size() > 0 && drains[0][0].due == cycle + 1;
      if (drains[0].size() > 0) line_phase.done_context <= CONTEXT_WIDTH'(drains[0][0].context_id);
      bit_phase.done <= drains[1].size() > 0 && drains[1][0].due == cycle + 1;
      if (drains[1].size() > 0) bit_phase.done_context <= CONTEXT_WIDTH'(drains[1][0].context_id);
      load_verdict.valid <= 1'b0;
      soft_verdict.valid <= 1'b0;
      if (random_contexts_pct > 0 && percent(random_contexts_pct)) begin
        seq_contexts <= CONTEXTS_WIDTH'($urandom_range(3, 2));
      end

      // Random flags, one a cycle. A flag that names the current attempt makes it corrupt.
      env_flag_valid <= 1'b0;
      for (int index = 0; index < env_flags.size(); index++) begin
        if (env_flags[index].due == cycle + 1) begin
          automatic flag_t flag = env_flags[index];
          env_flags.delete(index);
          env_flag_valid <= 1'b1;
          env_flag_job <= JOB_INDEX_WIDTH'(commands[flag.id].job);
          env_flag_context <= CONTEXT_WIDTH'(flag.context_id);
          env_flag_attempt <= flag.stale ? flag.attempt - 2'd1 : flag.attempt;
          random_flags++;
          if (!flag.stale && flag.attempt == commands[flag.id].load_attempt) begin
            mark_corrupt(flag.id, cycle + 1);
          end
          break;
        end
      end
      for (int index = env_flags.size() - 1; index >= 0; index--) begin
        if (env_flags[index].due <= cycle + 1) env_flags.delete(index);
      end
      id = take_verdict(load_verdict_ids, load_verdict_due);
      if (id >= 0) begin
        load_verdict.valid <= 1'b1;
        load_verdict.job <= JOB_INDEX_WIDTH'(commands[id].job);
        load_verdict.attempt <= commands[id].load_attempt;
        load_verdict.zero <= commands[id].script.load_zero;
        load_verdict.corrected <= BIT_COUNT_WIDTH'(commands[id].script.corrected);
        load_verdict.up <= BIT_COUNT_WIDTH'(commands[id].script.up);
      end
      for (int index = 0; index < soft_verdicts.size(); index++) begin
        if (soft_verdicts[index].due <= cycle + 1) begin
          automatic verdict_t verdict = soft_verdicts[index];
          soft_verdicts.delete(index);
          soft_verdict.valid <= 1'b1;
          soft_verdict.job <= JOB_INDEX_WIDTH'(commands[verdict.id].job);
          soft_verdict.attempt <= verdict.attempt;
          soft_verdict.zero <= verdict.zero;
          soft_verdict.corrected <= BIT_COUNT_WIDTH'(commands[verdict.id].script.soft_corrected);
          soft_verdict.up <= BIT_COUNT_WIDTH'(commands[verdict.id].script.soft_up);
          break;
        end
      end

      // Output unit: an accepted offset write marks its slot for one cycle
      env_mark <= percent(random_mark_pct) ? SLOT_COUNT'(1) << $urandom_range(7) : '0;

      // Register file: profile read, admission banks and holds
      profile.rsp_valid <= profile.req_valid;
      profile.rsp_words[0] <= profile_cfg[profile.req_slot][profile.req_bank];
      profile.rsp_words[1] <= {
        LIMIT_FIELD_WIDTH'(profile_limit[profile.req_slot][profile.req_bank]),
        PROFILE_RESET_MAP1[MAP1_LIMIT_LSB-1:0]
      };
      profile.rsp_words[2] <= PROFILE_RESET_MAP3_LO;
      profile.rsp_words[3] <= PROFILE_RESET_MAP3_HI;
      profile.rsp_parity_ok <= profile_parity_ok[profile.req_slot][profile.req_bank];
      if (percent(random_bank_pct)) env_bank <= env_bank ^ (SLOT_COUNT'(1) << $urandom_range(7));
      if (percent(random_hold_pct)) env_hold <= SLOT_COUNT'(1) << $urandom_range(7);
      else if (percent(20)) env_hold <= '0;
      env_abort_valid <= percent(random_abort_pct);
      env_abort_tag <= TAG_WIDTH'($urandom_range(tag_pool));

      // Ingress: pass close events in dispatch order
      env_dispatch_ready <= percent(dispatch_ready_pct);
      pass.close_valid <= 1'b0;
      if (!ingress_pause && ingress_queue.size() > 0) begin
        id = ingress_queue[0];
        if (cycle >= commands[id].next_close_cycle) begin
          pass_index = commands[id].passes_sent;
          pass.close_valid <= 1'b1;
          pass.close_job <= JOB_INDEX_WIDTH'(commands[id].job);
          pass.close_pass <= PASS_WIDTH'(pass_index);
          pass.close_last <= (pass_index == commands[id].passes - 1);
          pass.close_framing_error <= commands[id].script.framing[pass_index];
          commands[id].passes_sent++;
          commands[id].next_close_cycle = cycle + 1 + commands[id].script.pass_gap;
          if (pass_index == 0 && commands[id].route == ROUTE_HARD) begin
            hard_verdict_ids.push_back(id);
            hard_verdict_due.push_back(cycle + 1 + commands[id].script.verdict_delay);
          end
          if (pass_index == 0 && commands[id].route == ROUTE_ENC) begin
            enc_verdict_ids.push_back(id);
            enc_verdict_due.push_back(cycle + 1 + commands[id].script.verdict_delay);
          end
          if (commands[id].passes_sent == commands[id].passes) void'(ingress_queue.pop_front());
        end
      end

      // Decoder and encoder verdicts, in any order between jobs
      hard_verdict.valid <= 1'b0;
      enc_verdict.valid  <= 1'b0;
      if (!verdict_pause) begin
        id = take_verdict(hard_verdict_ids, hard_verdict_due);
        if (id >= 0) begin
          hard_verdict.valid <= 1'b1;
          hard_verdict.job <= JOB_INDEX_WIDTH'(commands[id].job);
          hard_verdict.zero <= commands[id].script.zero;
          hard_verdict.corrected <= BIT_COUNT_WIDTH'(commands[id].script.corrected);
          hard_verdict.up <= BIT_COUNT_WIDTH'(commands[id].script.up);
          hard_verdict.attempt <= '0;
        end
        id = take_verdict(enc_verdict_ids, enc_verdict_due);
        if (id >= 0) begin
          enc_verdict.valid <= 1'b1;
          enc_verdict.job <= JOB_INDEX_WIDTH'(commands[id].job);
          enc_verdict.zero <= 1'b1;
          enc_verdict.corrected <= '0;
          enc_verdict.up <= '0;
          enc_verdict.attempt <= '0;
        end
      end

      // Output unit: accept records, complete them in order
      env_done_ready <= percent(done_ready_pct);
      env_soft_ready <= percent(done_ready_pct);
      env_hard_complete <= 1'b0;
      env_soft_complete <= 1'b0;
      if (!complete_manual && out_queue.size() > 0 && out_due[0] <= cycle) begin
        rec = commands[out_queue[0]].accepted;
        if (commands[out_queue[0]].handed_soft) env_soft_complete <= 1'b1;
        else env_hard_complete <= 1'b1;
        env_complete_rec <= rec;
        out_due[0] = cycle + 2;
      end
    end
  end

  // Sequencer helpers, each entered and left at a falling edge
  task automatic idle(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic present(bit [TAG_WIDTH-1:0] tag, bit [SLOT_WIDTH-1:0] slot,
                         bit [READS_WIDTH-1:0] reads, bit [OP_WIDTH-1:0] op);
    cmd_valid = 1'b1;
    cmd_tag = tag;
    cmd_slot = slot;
    cmd_reads = reads;
    cmd_op = op;
  endtask

  task automatic send(bit [TAG_WIDTH-1:0] tag, bit [SLOT_WIDTH-1:0] slot,
                      bit [READS_WIDTH-1:0] reads, bit [OP_WIDTH-1:0] op, output int id);
    int admitted_before = admitted_total;
    int waited = 0;
    present(tag, slot, reads, op);
    do begin
      @(negedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        fail("command never accepted");
        $finish;
      end
    end while (admitted_total == admitted_before);
    cmd_valid = 1'b0;
    id = admitted_total - 1;
  endtask

  task automatic decode(bit [TAG_WIDTH-1:0] tag, bit [SLOT_WIDTH-1:0] slot,
                        bit [READS_WIDTH-1:0] reads, output int id);
    send(tag, slot, reads, 2'd0, id);
  endtask

  task automatic abort_now(bit [TAG_WIDTH-1:0] tag);
    seq_abort_valid = 1'b1;
    seq_abort_tag   = tag;
    @(negedge clk);
    seq_abort_valid = 1'b0;
  endtask

  task automatic complete_next();
    while (out_queue.size() == 0) @(negedge clk);
    manual_complete_valid = 1'b1;
    manual_complete_soft  = commands[out_queue[0]].handed_soft;
    manual_complete_rec   = commands[out_queue[0]].accepted;
    @(negedge clk);
    manual_complete_valid = 1'b0;
  endtask

  task automatic wait_handed(int id);
    int waited = 0;
    while (!commands[id].handed) begin
      @(negedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        fail($sformatf("command %0d never handed over", id));
        $finish;
      end
    end
  endtask

  task automatic wait_presented(bit [TAG_WIDTH-1:0] tag);
    int waited = 0;
    while (!(hard_done.valid && hard_done.rec.tag == tag) &&
           !(soft_done.valid && soft_done.rec.tag == tag)) begin
      @(negedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        fail($sformatf("record of tag %02h never presented", tag));
        $finish;
      end
    end
  endtask

  task automatic wait_idle();
    int waited = 0;
    while (expect_done.size() > 0 || expect_soft.size() > 0 || out_queue.size() > 0 || cmd_valid) begin
      @(negedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        fail($sformatf(
             "not idle: %0d records and %0d completions outstanding",
             expect_done.size() + expect_soft.size(),
             out_queue.size()
             ));
        $finish;
      end
    end
    idle(2);
    check(admit.pending_count == 0 && admit.flight_count == 0, "queues not empty when idle");
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      for (int bank = 0; bank < BANK_COUNT; bank++) begin
        check(live_count[slot][bank] == 0, $sformatf(
              "live count of slot %0d bank %0d is %0d", slot, bank, live_count[slot][bank]));
      end
    end
  endtask

  task automatic expect_outcome(int id, status_e status, stage_e stage, bit retry);
    check(
        commands[id].handed && commands[id].accepted.status == status &&
              commands[id].accepted.stage == stage && commands[id].accepted.retry == retry,
        $sformatf(
        "command %0d ended with %s, expected status %0d stage %0d retry %0b",
        id,
        show(
            commands[id].accepted
        ),
        status,
        stage,
        retry
        ));
  endtask

  function automatic bit [WORD_WIDTH-1:0] make_cfg(code_e code, int shortening,
                                                   bit [POLICY_WIDTH-1:0] policy);
    bit [WORD_WIDTH-1:0] cfg = PROFILE_RESET_CFG;
    cfg[CFG_CODE_LSB+:CODE_WIDTH] = code;
    cfg[CFG_SHORTEN_LSB+:POS_WIDTH] = POS_WIDTH'(shortening);
    cfg[CFG_POLICY_LSB+:POLICY_WIDTH] = policy;
    return cfg;
  endfunction

  task automatic set_profile(int slot, int bank, code_e code, int shortening,
                             bit [POLICY_WIDTH-1:0] policy, bit parity_ok);
    profile_cfg[slot][bank] = make_cfg(code, shortening, policy);
    profile_parity_ok[slot][bank] = parity_ok;
  endtask

  task automatic set_soft_fields(int slot, int bank, int kmax, int tau8, int lambda8);
    profile_cfg[slot][bank][CFG_KMAX_LSB+:ITER_WIDTH] = ITER_WIDTH'(kmax);
    profile_cfg[slot][bank][CFG_TAU_LSB+:SCALE_WIDTH] = SCALE_WIDTH'(tau8);
    profile_cfg[slot][bank][CFG_LAMBDA_LSB+:SCALE_WIDTH] = SCALE_WIDTH'(lambda8);
  endtask

  task automatic set_algorithm(int slot, int bank, algorithm_e algorithm);
    profile_cfg[slot][bank][CFG_ALGORITHM_BIT] = algorithm;
  endtask

  // Cycles from a phase's last group to its done, the same for both units
  task automatic set_drain(int low, int high);
    for (int unit = 0; unit < 2; unit++) begin
      drain_min[unit] = low;
      drain_max[unit] = high;
    end
  endtask

  task automatic default_knobs();
    random_mode = 1'b0;
    ingress_pause = 1'b0;
    verdict_pause = 1'b0;
    dispatch_ready_pct = 100;
    done_ready_pct = 100;
    dispatch_ready_manual_mode = 1'b0;
    dispatch_ready_manual = 1'b0;
    done_ready_manual_mode = 1'b0;
    done_ready_manual = 1'b0;
    complete_manual = 1'b0;
    complete_delay_max = 3;
    load_ready_pct = 100;
    load_latency_min = 8;
    load_latency_max = 8;
    verdict_after_min = -2;
    verdict_after_max = 6;
    set_drain(2, 10);
    step_scale = 4;
    random_flag_pct = 0;
    random_contexts_pct = 0;
    seq_contexts = CONTEXTS_RESET;
    random_kmax = 0;
    random_abort_pct = 0;
    random_bank_pct = 0;
    random_hold_pct = 0;
    random_mark_pct = 5;
    mark_with_command = 1'b0;
    seq_bank = '0;
    seq_hold = '0;
    seq_mark = '0;
    next_script = '{
        pass_gap: 2,
        framing: 3'b000,
        zero: 1'b1,
        corrected: 0,
        up: 0,
        verdict_delay: 4,
        load_zero: 1'b0,
        soft_zero_at: 2,
        soft_corrected: 9,
        soft_up: 4
    };
  endtask

  task automatic script(int pass_gap, bit [2:0] framing, bit zero, int corrected,
                        int verdict_delay);
    next_script.pass_gap = pass_gap;
    next_script.framing = framing;
    next_script.zero = zero;
    next_script.corrected = corrected;
    next_script.up = corrected - corrected / 3;
    next_script.verdict_delay = verdict_delay;
  endtask

  task automatic soft_script(bit load_zero, int soft_zero_at, int soft_corrected);
    next_script.load_zero = load_zero;
    next_script.soft_zero_at = soft_zero_at;
    next_script.soft_corrected = soft_corrected;
    next_script.soft_up = soft_corrected / 2;
  endtask

  task automatic default_profiles();
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      for (int bank = 0; bank < BANK_COUNT; bank++) begin
        profile_cfg[slot][bank] = make_cfg(CODE_1023_813, 0, 3'b101);
        profile_parity_ok[slot][bank] = 1'b1;
        profile_limit[slot][bank] = 1 + 37 * slot + 500 * bank;
      end
    end
  endtask

  // Tests
  task automatic test_paths();
    int ids[16];
    $display("[%0d] paths and stage decisions", cycle);
    default_knobs();
    set_profile(0, 0, CODE_1023_813, 0, 3'b001, 1'b1);
    set_profile(1, 0, CODE_255_191, 10, 3'b011, 1'b1);
    set_profile(2, 0, CODE_63_45, 3, 3'b010, 1'b1);
    set_profile(3, 0, CODE_1023_813, 100, 3'b100, 1'b1);
    set_profile(4, 0, CODE_255_191, 0, 3'b000, 1'b1);
    set_profile(5, 0, CODE_1023_813, 812, 3'b101, 1'b1);
    set_profile(6, 0, CODE_63_45, 44, 3'b111, 1'b1);

    script(2, 3'b000, 1'b1, 0, 4);
    decode(8'h10, 0, 2'd1, ids[0]);
    script(2, 3'b000, 1'b1, 7, 4);
    decode(8'h11, 0, 2'd1, ids[1]);
    script(2, 3'b000, 1'b0, 3, 4);
    decode(8'h12, 0, 2'd1, ids[2]);
    decode(8'h13, 1, 2'd1, ids[3]);
    decode(8'h14, 5, 2'd1, ids[4]);
    decode(8'h15, 5, 2'd3, ids[5]);
    decode(8'h16, 2, 2'd1, ids[6]);
    decode(8'h17, 3, 2'd1, ids[7]);
    decode(8'h18, 3, 2'd3, ids[8]);
    decode(8'h19, 4, 2'd1, ids[9]);
    send(8'h1A, 1, 2'd1, 2'd1, ids[10]);
    send(8'h1B, 4, 2'd1, 2'd1, ids[11]);
    script(2, 3'b000, 1'b1, 0, 4);
    decode(8'h1C, 6, 2'd3, ids[12]);
    decode(8'h1D, 6, 2'd1, ids[13]);
    wait_idle();

    expect_outcome(ids[0], STATUS_OK, STAGE_HARD, 1'b0);
    check(commands[ids[1]].accepted.corrected == 7 && commands[ids[1]].accepted.bit_count == 813,
          "corrected count or bit count of an OK decode");
    expect_outcome(ids[2], STATUS_UNCORRECTABLE, STAGE_HARD, 1'b0);
    expect_outcome(ids[3], STATUS_OK, STAGE_SOFT1, 1'b0);
    expect_outcome(ids[4], STATUS_UNCORRECTABLE, STAGE_HARD, 1'b1);
    expect_outcome(ids[5], STATUS_OK, STAGE_SOFT3, 1'b0);
    check(
        commands[ids[5]].accepted.bit_count == 1 && commands[ids[5]].accepted.source ==
          SOURCE_SOFT_STAGING && commands[ids[5]].accepted.iterations == 2,
        "soft result returned for a maximum-shortening decode");
    expect_outcome(ids[6], STATUS_OK, STAGE_SOFT1, 1'b0);
    check(commands[ids[6]].route == ROUTE_SOFT, "soft-only job routed to the soft path");
    expect_outcome(ids[7], STATUS_INVALID, STAGE_NONE, 1'b0);
    check(commands[ids[7]].accepted.bound && commands[ids[7]].accepted.owner,
          "no-stage job stays bound and owns its tag");
    expect_outcome(ids[8], STATUS_OK, STAGE_SOFT3, 1'b0);
    expect_outcome(ids[9], STATUS_INVALID, STAGE_NONE, 1'b0);
    expect_outcome(ids[10], STATUS_OK, STAGE_NONE, 1'b0);
    check(
        commands[ids[10]].accepted.bit_count == 245 && commands[ids[10]].accepted.source ==
          SOURCE_ENC_STAGING,
        "encode returns n - s codeword bits");
    expect_outcome(ids[11], STATUS_OK, STAGE_NONE, 1'b0);
    expect_outcome(ids[12], STATUS_OK, STAGE_HARD, 1'b0);
    check(commands[ids[12]].accepted.bit_count == 1, "45 - 44 information bits");
    expect_outcome(ids[13], STATUS_OK, STAGE_HARD, 1'b0);
  endtask

  task automatic test_verdict_order();
    int ids[6];
    $display("[%0d] in-order completion with verdicts out of order", cycle);
    default_knobs();
    default_profiles();
    set_profile(1, 0, CODE_255_191, 0, 3'b001, 1'b1);
    script(1, 3'b000, 1'b1, 2, 60);
    decode(8'h20, 0, 2'd1, ids[0]);
    script(1, 3'b000, 1'b0, 0, 30);
    send(8'h21, 1, 2'd1, 2'd1, ids[1]);
    script(1, 3'b000, 1'b1, 1, 10);
    decode(8'h22, 1, 2'd1, ids[2]);
    script(1, 3'b000, 1'b0, 0, 0);
    decode(8'h23, 0, 2'd1, ids[3]);
    script(1, 3'b000, 1'b1, 5, 0);
    decode(8'h24, 0, 2'd3, ids[4]);
    wait_idle();
    check(
        commands[ids[3]].verdict_cycle < commands[ids[2]].verdict_cycle &&
              commands[ids[2]].verdict_cycle < commands[ids[0]].verdict_cycle,
        "verdicts did not arrive out of order");
    for (int index = 1; index < 5; index++) begin
      check(commands[ids[index]].handed_cycle > commands[ids[index-1]].handed_cycle,
            "records out of admission order");
    end
    expect_outcome(ids[0], STATUS_OK, STAGE_HARD, 1'b0);
    expect_outcome(ids[3], STATUS_UNCORRECTABLE, STAGE_HARD, 1'b1);
  endtask

  task automatic test_invalid();
    int ids[10];
    $display("[%0d] INVALID at admission", cycle);
    default_knobs();
    default_profiles();
    seq_bank = 8'hFF;
    ingress_pause = 1'b1;
    decode(8'h30, 2, 2'd1, ids[0]);
    send(8'h31, 2, 2'd1, 2'd2, ids[1]);
    send(8'h32, 2, 2'd1, 2'd3, ids[2]);
    decode(8'h33, 2, 2'd0, ids[3]);
    decode(8'h34, 2, 2'd2, ids[4]);
    send(8'h35, 2, 2'd3, 2'd1, ids[5]);
    send(8'h36, 2, 2'd2, 2'd1, ids[6]);
    decode(8'h30, 3, 2'd3, ids[7]);
    send(8'h30, 3, 2'd1, 2'd1, ids[8]);
    decode(8'h37, 2, 2'd3, ids[9]);
    idle(4);
    check(waiting_count(8'h37) == 1 && $countones(dispatch.waiting_valid) == 1,
          "waiting list leaves out INVALID commands");
    abort_now(8'h30);
    ingress_pause = 1'b0;
    wait_idle();
    for (int index = 1; index < 9; index++) begin
      expect_outcome(ids[index], STATUS_INVALID, STAGE_NONE, 1'b0);
      check(
          !commands[ids[index]].accepted.bound && !commands[ids[index]].accepted.owner &&
                !commands[ids[index]].accepted.bank,
          "INVALID command bound or owning its tag");
    end
    expect_outcome(ids[0], STATUS_ABORTED, STAGE_NONE, 1'b0);
    check(commands[ids[0]].accepted.bank, "bound job carries admission bank 1");
    expect_outcome(ids[9], STATUS_OK, STAGE_HARD, 1'b0);
  endtask

  task automatic test_tag_reuse();
    int ids[4];
    int accepted_before;
    $display("[%0d] tag reuse in and after the completion cycle", cycle);
    default_knobs();
    default_profiles();
    complete_manual = 1'b1;
    decode(8'h40, 0, 2'd1, ids[0]);
    wait_handed(ids[0]);
    idle(1);

    // Command in the completion handshake cycle, then one in the next cycle
    accepted_before = admitted_total;
    present(8'h40, 1, 2'd1, 2'd0);
    manual_complete_valid = 1'b1;
    manual_complete_soft  = 1'b0;
    manual_complete_rec   = commands[out_queue[0]].accepted;
    @(negedge clk);
    manual_complete_valid = 1'b0;
    check(admitted_total == accepted_before + 1 && last_complete_cycle == cycle,
          "command not accepted in the completion cycle");
    ids[1] = admitted_total - 1;
    present(8'h40, 2, 2'd1, 2'd0);
    @(negedge clk);
    cmd_valid = 1'b0;
    check(admitted_total == accepted_before + 2, "command not accepted after the completion");
    ids[2] = admitted_total - 1;
    check(commands[ids[1]].invalid && !commands[ids[2]].invalid,
          "tag reuse decided against the completion cycle");
    complete_next();
    wait_handed(ids[2]);
    complete_next();
    complete_manual = 1'b0;
    wait_idle();
    expect_outcome(ids[1], STATUS_INVALID, STAGE_NONE, 1'b0);
    expect_outcome(ids[2], STATUS_OK, STAGE_HARD, 1'b0);

    // Soft-path completion frees the tag the same way
    set_profile(3, 0, CODE_63_45, 0, 3'b010, 1'b1);
    complete_manual = 1'b1;
    decode(8'h41, 3, 2'd1, ids[3]);
    wait_handed(ids[3]);
    complete_next();
    complete_manual = 1'b0;
    decode(8'h41, 0, 2'd1, ids[0]);
    wait_idle();
    check(commands[ids[3]].handed_soft, "soft-only job not completed in the soft path");
    check(!commands[ids[0]].invalid, "tag not freed by a soft-path completion");
  endtask

  task automatic test_duplicate();
    int ids[3];
    $display("[%0d] duplicate tag and abort of its owner", cycle);
    default_knobs();
    default_profiles();
    ingress_pause = 1'b1;
    decode(8'h50, 0, 2'd1, ids[0]);
    decode(8'h50, 1, 2'd1, ids[1]);
    decode(8'h51, 1, 2'd1, ids[2]);
    idle(6);
    abort_now(8'h50);
    ingress_pause = 1'b0;
    wait_idle();
    expect_outcome(ids[0], STATUS_ABORTED, STAGE_NONE, 1'b0);
    expect_outcome(ids[1], STATUS_INVALID, STAGE_NONE, 1'b0);
    expect_outcome(ids[2], STATUS_OK, STAGE_HARD, 1'b0);
  endtask

  task automatic test_profile_error();
    int ids[10];
    $display("[%0d] PROFILE_ERROR on bad parity", cycle);
    default_knobs();
    default_profiles();
    set_profile(6, 0, CODE_63_45, 0, 3'b001, 1'b0);
    decode(8'h60, 6, 2'd1, ids[0]);
    decode(8'h61, 6, 2'd3, ids[1]);
    send(8'h62, 6, 2'd1, 2'd1, ids[2]);
    wait_idle();
    for (int index = 0; index < 3; index++) begin
      expect_outcome(ids[index], STATUS_PROFILE_ERROR, STAGE_NONE, 1'b0);
      check(
          commands[ids[index]].route == ROUTE_SINK &&
                commands[ids[index]].closes == commands[ids[index]].passes,
          "PROFILE_ERROR job still consumes its passes");
    end

    // Parity flips while the job waits for an index
    ingress_pause = 1'b1;
    set_profile(7, 1, CODE_255_191, 0, 3'b001, 1'b1);
    set_profile(5, 1, CODE_255_191, 0, 3'b001, 1'b0);
    seq_bank = 8'hA0;
    for (int index = 0; index < 4; index++) decode(8'h63 + 8'(index), 0, 2'd1, ids[3+index]);
    decode(8'h67, 7, 2'd1, ids[7]);
    decode(8'h68, 5, 2'd1, ids[8]);
    idle(10);
    profile_parity_ok[7][1] = 1'b0;
    profile_parity_ok[5][1] = 1'b1;
    idle(10);
    ingress_pause = 1'b0;
    wait_idle();
    expect_outcome(ids[7], STATUS_PROFILE_ERROR, STAGE_NONE, 1'b0);
    expect_outcome(ids[8], STATUS_OK, STAGE_HARD, 1'b0);
    profile_parity_ok[7][1] = 1'b1;
  endtask

  task automatic test_three_reads();
    int ids[3];
    $display("[%0d] three-read job with an early HARD verdict", cycle);
    default_knobs();
    default_profiles();
    script(25, 3'b000, 1'b1, 4, 1);
    decode(8'h70, 0, 2'd3, ids[0]);
    script(3, 3'b000, 1'b0, 0, 0);
    decode(8'h71, 0, 2'd3, ids[1]);
    wait_idle();
    check(commands[ids[0]].verdict_cycle < commands[ids[0]].last_close_cycle,
          "verdict did not arrive admitted_before pass 2 closed");
    check(commands[ids[0]].handed_cycle > commands[ids[0]].last_close_cycle,
          "record presented admitted_before pass 2 closed");
    expect_outcome(ids[0], STATUS_OK, STAGE_HARD, 1'b0);
    expect_outcome(ids[1], STATUS_OK, STAGE_SOFT3, 1'b0);
  endtask

  task automatic test_framing();
    int ids[8];
    $display("[%0d] framing error precedence", cycle);
    default_knobs();
    default_profiles();
    set_profile(1, 0, CODE_63_45, 0, 3'b001, 1'b0);
    set_profile(2, 0, CODE_63_45, 0, 3'b000, 1'b1);
    script(2, 3'b001, 1'b1, 0, 3);
    decode(8'h80, 0, 2'd1, ids[0]);
    script(2, 3'b100, 1'b1, 0, 1);
    decode(8'h81, 0, 2'd3, ids[1]);
    script(2, 3'b010, 1'b1, 0, 1);
    decode(8'h82, 1, 2'd3, ids[2]);
    script(2, 3'b001, 1'b1, 0, 1);
    decode(8'h83, 2, 2'd1, ids[3]);
    script(2, 3'b001, 1'b1, 0, 1);
    send(8'h84, 0, 2'd1, 2'd1, ids[4]);
    script(2, 3'b001, 1'b1, 0, 40);
    decode(8'h85, 0, 2'd1, ids[5]);
    idle(8);
    abort_now(8'h85);
    wait_idle();
    for (int index = 0; index < 5; index++) begin
      expect_outcome(ids[index], STATUS_FRAMING_ERROR, STAGE_NONE, 1'b0);
    end
    expect_outcome(ids[5], STATUS_ABORTED, STAGE_NONE, 1'b0);
  endtask

  task automatic test_abort_states();
    int ids[12];
    $display("[%0d] abort at each job state", cycle);
    default_knobs();
    default_profiles();

    // Pending, and dispatched with its passes still to come
    ingress_pause = 1'b1;
    for (int index = 0; index < 4; index++) decode(8'h90 + 8'(index), 0, 2'd1, ids[index]);
    decode(8'h94, 0, 2'd1, ids[4]);
    idle(4);
    abort_now(8'h94);
    abort_now(8'h90);
    ingress_pause = 1'b0;
    wait_idle();
    expect_outcome(ids[0], STATUS_ABORTED, STAGE_NONE, 1'b0);
    expect_outcome(ids[1], STATUS_OK, STAGE_HARD, 1'b0);
    expect_outcome(ids[4], STATUS_ABORTED, STAGE_NONE, 1'b0);

    // Offered to the ingress and not yet taken
    dispatch_ready_pct = 0;
    decode(8'h95, 0, 2'd1, ids[5]);
    idle(10);
    check(dispatch.valid && dispatch.tag == 8'h95, "offer not held");
    abort_now(8'h95);
    idle(2);
    dispatch_ready_pct = 100;
    wait_idle();
    expect_outcome(ids[5], STATUS_ABORTED, STAGE_NONE, 1'b0);

    // Taken by the ingress in the abort cycle
    dispatch_ready_manual_mode = 1'b1;
    decode(8'h96, 0, 2'd1, ids[6]);
    while (!(dispatch.valid && dispatch.tag == 8'h96)) @(negedge clk);
    dispatch_ready_manual = 1'b1;
    abort_now(8'h96);
    dispatch_ready_manual = 1'b0;
    dispatch_ready_manual_mode = 1'b0;
    check(commands[ids[6]].dispatched && commands[ids[6]].dispatch_cycle == last_abort_cycle,
          "job not dispatched in the abort cycle");
    wait_idle();
    expect_outcome(ids[6], STATUS_ABORTED, STAGE_NONE, 1'b0);

    // An abort in the admission cycle finds no live owner
    present(8'h97, 0, 2'd1, 2'd0);
    abort_now(8'h97);
    cmd_valid = 1'b0;
    ids[7] = admitted_total - 1;
    check(commands[ids[7]].tag == 8'h97 && commands[ids[7]].admit_cycle == last_abort_cycle,
          "command not admitted in the abort cycle");
    wait_idle();
    expect_outcome(ids[7], STATUS_OK, STAGE_HARD, 1'b0);

    // Decoding, and in the cycle of a failed verdict with a via_soft stage to follow
    verdict_pause = 1'b1;
    script(1, 3'b000, 1'b1, 0, 0);
    decode(8'hA0, 0, 2'd1, ids[0]);
    script(1, 3'b000, 1'b0, 0, 0);
    decode(8'hA1, 0, 2'd1, ids[1]);
    idle(12);
    abort_now(8'hA0);
    verdict_pause = 1'b0;
    while (!(hard_verdict.valid && int'(hard_verdict.job) == commands[ids[1]].job)) begin
      @(negedge clk);
    end
    abort_now(8'hA1);
    wait_idle();
    check(commands[ids[1]].verdict_cycle == commands[ids[1]].abort_cycle,
          "abort not in the verdict cycle");
    expect_outcome(ids[0], STATUS_ABORTED, STAGE_NONE, 1'b0);
    expect_outcome(ids[1], STATUS_ABORTED, STAGE_NONE, 1'b0);

    // Finished behind a slow predecessor
    script(1, 3'b000, 1'b1, 0, 50);
    decode(8'hA2, 0, 2'd1, ids[2]);
    script(1, 3'b000, 1'b1, 0, 0);
    decode(8'hA3, 0, 2'd1, ids[3]);
    idle(20);
    check(!commands[ids[2]].verdict_seen && commands[ids[3]].verdict_seen,
          "second job not finished ahead of the first");
    abort_now(8'hA3);
    wait_idle();
    expect_outcome(ids[2], STATUS_OK, STAGE_HARD, 1'b0);
    expect_outcome(ids[3], STATUS_ABORTED, STAGE_NONE, 1'b0);

    // Presented and waiting, taken in the abort cycle, and taken admitted_before the abort
    done_ready_manual_mode = 1'b1;
    done_ready_manual = 1'b0;
    script(1, 3'b000, 1'b1, 6, 0);
    decode(8'hB0, 0, 2'd1, ids[0]);
    decode(8'hB1, 0, 2'd1, ids[1]);
    decode(8'hB2, 0, 2'd1, ids[2]);
    wait_presented(8'hB0);
    idle(3);
    abort_now(8'hB0);
    idle(2);
    done_ready_manual = 1'b1;
    @(negedge clk);
    done_ready_manual = 1'b0;
    wait_presented(8'hB1);
    done_ready_manual = 1'b1;
    abort_now(8'hB1);
    done_ready_manual = 1'b0;
    check(commands[ids[1]].handed && commands[ids[1]].handed_cycle == last_abort_cycle,
          "record not taken in the abort cycle");
    wait_presented(8'hB2);
    done_ready_manual = 1'b1;
    @(negedge clk);
    abort_now(8'hB2);
    done_ready_manual_mode = 1'b0;
    wait_idle();
    expect_outcome(ids[0], STATUS_ABORTED, STAGE_NONE, 1'b0);
    expect_outcome(ids[1], STATUS_OK, STAGE_HARD, 1'b0);
    expect_outcome(ids[2], STATUS_OK, STAGE_HARD, 1'b0);
    check(commands[ids[0]].accepted.up == 0 && commands[ids[1]].accepted.up == 4,
          "up count of a record aborted while presented, or of one taken in the abort cycle");

    // A tag that is not live
    decode(8'hB3, 0, 2'd1, ids[3]);
    abort_now(8'hEE);
    wait_idle();
    expect_outcome(ids[3], STATUS_OK, STAGE_HARD, 1'b0);
  endtask

  task automatic test_queue_full();
    int ids[22];
    int admitted_before;
    $display("[%0d] pending queue full", cycle);
    default_knobs();
    default_profiles();
    ingress_pause = 1'b1;
    for (int index = 0; index < 20; index++) decode(8'hC0 + 8'(index), 0, 2'd1, ids[index]);
    idle(4);
    check(admit.pending_count == 16 && admit.flight_count == 4, $sformatf(
          "pending %0d in flight %0d with a full queue", admit.pending_count, admit.flight_count));
    admitted_before = admitted_total;
    present(8'hD4, 1, 2'd1, 2'd0);
    repeat (10) begin
      @(negedge clk);
      check(!cmd_ready, "cmd_ready high with 16 pending");
    end
    check(admitted_total == admitted_before, "command accepted into a full queue");
    ingress_pause = 1'b0;
    while (admitted_total == admitted_before) @(negedge clk);
    cmd_valid = 1'b0;
    wait_idle();
  endtask

  task automatic test_slot_hold();
    int ids[4];
    int admitted_before;
    $display("[%0d] slot hold and admission bank", cycle);
    default_knobs();
    default_profiles();
    seq_hold = 8'h04;
    seq_bank = 8'h02;
    admitted_before = admitted_total;
    present(8'hD0, 2, 2'd1, 2'd0);
    repeat (8) begin
      @(negedge clk);
      check(!cmd_ready, "cmd_ready high for a held slot");
    end
    check(admitted_total == admitted_before, "command of a held slot accepted");
    seq_hold = 8'h00;
    @(negedge clk);
    check(admitted_total == admitted_before + 1, "command not accepted once the hold ended");
    cmd_valid = 1'b0;
    seq_hold = 8'h04;
    admitted_before = admitted_total;
    present(8'hD1, 1, 2'd1, 2'd0);
    @(negedge clk);
    cmd_valid = 1'b0;
    check(admitted_total == admitted_before + 1, "command of another slot held");
    ids[1]   = admitted_total - 1;
    seq_hold = 8'h00;
    wait_idle();
    check(commands[ids[1]].accepted.bank, "job bound to admission bank 1");
  endtask

  task automatic test_reuse_timing();
    int ids[6];
    $display("[%0d] index reuse in the cycle after release", cycle);
    default_knobs();
    default_profiles();
    complete_manual = 1'b1;
    script(1, 3'b000, 1'b1, 0, 2);
    for (int index = 0; index < 6; index++) decode(8'hE0 + 8'(index), 0, 2'd1, ids[index]);
    for (int index = 0; index < 4; index++) wait_handed(ids[index]);
    $display("record taken %0d cycles after the verdict, job dispatched %0d cycles after admission",
             commands[ids[0]].handed_cycle - commands[ids[0]].verdict_cycle,
             commands[ids[0]].dispatch_cycle - commands[ids[0]].admit_cycle);
    idle(6);
    check(!commands[ids[4]].dispatched, "fifth job dispatched with every index busy");
    complete_next();
    idle(1);
    check(commands[ids[4]].dispatched && commands[ids[4]].dispatch_cycle == last_complete_cycle + 1,
          $sformatf(
          "dispatch %0d cycles after the release",
          commands[ids[4]].dispatch_cycle - last_complete_cycle
          ));
    while (out_queue.size() > 0 || expect_done.size() > 0) complete_next();
    complete_manual = 1'b0;
    wait_idle();
  endtask

  task automatic test_reset();
    int ids[12];
    int admitted_before;
    $display("[%0d] reset under traffic", cycle);
    default_knobs();
    default_profiles();
    done_ready_pct = 30;
    complete_delay_max = 20;
    script(3, 3'b000, 1'b1, 0, 20);
    for (int index = 0; index < 10; index++) decode(8'hF0 + 8'(index), 0, 2'd1, ids[index]);
    idle(30);
    check(admit.flight_count != 0 && admit.pending_count != 0,
          "no traffic admitted_before the reset");
    present(8'hFA, 0, 2'd1, 2'd0);
    rst_n = 1'b0;
    idle(3);
    admitted_before = admitted_total;
    rst_n = 1'b1;
    @(negedge clk);
    check(admitted_total == admitted_before + 1,
          "command not accepted in the first cycle after reset");
    cmd_valid = 1'b0;
    check(admit.pending_count == 1 && admit.flight_count == 0, "queues not cleared by reset");
    wait_idle();
    done_ready_pct = 100;
    complete_delay_max = 3;
    decode(8'hF0, 0, 2'd1, ids[0]);
    wait_idle();
    expect_outcome(ids[0], STATUS_OK, STAGE_HARD, 1'b0);
  endtask

  // Tracking fields: the stale mark of the offset writes that a job meets from its admission
  // cycle on, the limit of the bound bank and the up count of the verdict that gives the
  // corrected count. Each group ends idle, so no other job of its slots is live.
  task automatic test_tracking();
    int ids[11];
    $display("[%0d] stale mark, limit and up count", cycle);
    default_knobs();
    default_profiles();
    random_mark_pct = 0;
    set_profile(1, 0, CODE_255_191, 0, 3'b001, 1'b1);
    set_profile(1, 1, CODE_255_191, 0, 3'b010, 1'b1);
    set_profile(2, 0, CODE_63_45, 0, 3'b011, 1'b1);
    profile_limit[1][0] = 1023;
    profile_limit[1][1] = 0;
    profile_limit[2][0] = 517;

    // A write of slot 1 in the admission cycle marks the job
    script(2, 3'b000, 1'b1, 12, 4);
    mark_with_command = 1'b1;
    decode(8'h60, 1, 2'd1, ids[0]);
    mark_with_command = 1'b0;
    wait_idle();

    // A write of slot 1 in the cycle before the admission does not
    seq_hold = 8'h02;
    present(8'h61, 1, 2'd1, 2'd0);
    seq_mark = 8'h02;
    @(negedge clk);
    seq_mark = '0;
    seq_hold = '0;
    @(negedge clk);
    cmd_valid = 1'b0;
    ids[1] = admitted_total - 1;
    check(commands[ids[1]].tag == 8'h61, "held command not admitted after the hold");
    wait_idle();

    // Bank 1 has tracking off. An INVALID command admitted with a write of its slot is marked,
    // and so is the soft job of that slot that is live then.
    seq_bank = 8'h02;
    script(2, 3'b000, 1'b1, 0, 4);
    soft_script(1'b0, 3, 21);
    decode(8'h62, 1, 2'd1, ids[2]);
    mark_with_command = 1'b1;
    send(8'h63, 1, 2'd3, 2'd1, ids[3]);
    mark_with_command = 1'b0;
    seq_bank = '0;
    wait_idle();

    // Up counts of a failed HARD verdict are dropped, those of the soft verdict kept
    script(2, 3'b000, 1'b0, 30, 4);
    soft_script(1'b0, 1, 18);
    decode(8'h64, 2, 2'd1, ids[4]);
    script(2, 3'b000, 1'b0, 9, 4);
    decode(8'h65, 1, 2'd1, ids[5]);
    wait_idle();

    // Two writes of slot 3 while its record waits in the completion register, with a job of
    // slot 4 waiting behind it
    done_ready_manual_mode = 1'b1;
    done_ready_manual = 1'b0;
    script(1, 3'b000, 1'b1, 6, 0);
    decode(8'h66, 3, 2'd1, ids[6]);
    decode(8'h67, 4, 2'd1, ids[7]);
    wait_presented(8'h66);
    seq_mark = 8'h08;
    @(negedge clk);
    seq_mark = '0;
    idle(2);
    seq_mark = 8'h08;
    @(negedge clk);
    seq_mark = '0;
    check(!commands[ids[6]].handed, "record of slot 3 handed over before the writes");
    done_ready_manual_mode = 1'b0;
    wait_idle();

    // A write of slot 5 while its job waits at the head of the pending queue, and a job of slot 5
    // admitted after the write
    dispatch_ready_manual_mode = 1'b1;
    dispatch_ready_manual = 1'b0;
    decode(8'h68, 5, 2'd1, ids[8]);
    idle(3);
    seq_mark = 8'h20;
    @(negedge clk);
    seq_mark = '0;
    decode(8'h69, 5, 2'd1, ids[9]);
    check(!commands[ids[8]].dispatched, "job of slot 5 dispatched before the write");
    dispatch_ready_manual_mode = 1'b0;
    wait_idle();

    // A write of slot 1 while a soft record waits in the soft path's completion register
    done_ready_manual_mode = 1'b1;
    done_ready_manual = 1'b0;
    seq_bank = 8'h02;
    script(2, 3'b000, 1'b1, 0, 4);
    soft_script(1'b0, 3, 21);
    decode(8'h6A, 1, 2'd1, ids[10]);
    seq_bank = '0;
    wait_presented(8'h6A);
    seq_mark = 8'h02;
    @(negedge clk);
    seq_mark = '0;
    check(!commands[ids[10]].handed, "soft record of slot 1 handed over before the write");
    done_ready_manual_mode = 1'b0;
    wait_idle();

    check(commands[ids[0]].accepted.stale && commands[ids[0]].accepted.limit == 1023 &&
          commands[ids[0]].accepted.corrected == 12 && commands[ids[0]].accepted.up == 8,
          $sformatf("write in the admission cycle: %s", show(commands[ids[0]].accepted)));
    check(!commands[ids[1]].accepted.stale && commands[ids[1]].accepted.limit == 1023,
          $sformatf("write before the admission: %s", show(commands[ids[1]].accepted)));
    check(commands[ids[2]].accepted.stale && commands[ids[2]].accepted.limit == 0 &&
          commands[ids[2]].accepted.stage == STAGE_SOFT1 &&
          commands[ids[2]].accepted.corrected == 21 && commands[ids[2]].accepted.up == 10,
          $sformatf("limit 0, soft up count and a write while live: %s",
                    show(commands[ids[2]].accepted)));
    expect_outcome(ids[3], STATUS_INVALID, STAGE_NONE, 1'b0);
    check(commands[ids[3]].accepted.stale && commands[ids[3]].accepted.limit == 0,
          $sformatf("INVALID record: %s", show(commands[ids[3]].accepted)));
    check(!commands[ids[4]].accepted.stale && commands[ids[4]].accepted.limit == 517 &&
          commands[ids[4]].accepted.corrected == 18 && commands[ids[4]].accepted.up == 9,
          $sformatf("escalated job: %s", show(commands[ids[4]].accepted)));
    expect_outcome(ids[5], STATUS_UNCORRECTABLE, STAGE_HARD, 1'b0);
    check(!commands[ids[5]].accepted.stale && commands[ids[5]].accepted.up == 0 &&
          commands[ids[5]].accepted.limit == 1023,
          $sformatf("UNCORRECTABLE record: %s", show(commands[ids[5]].accepted)));
    check(commands[ids[6]].accepted.stale, $sformatf(
          "two writes while in the completion register: %s", show(commands[ids[6]].accepted)));
    check(!commands[ids[7]].accepted.stale,
          $sformatf("job of another slot: %s", show(commands[ids[7]].accepted)));
    check(commands[ids[8]].accepted.stale,
          $sformatf("write while pending: %s", show(commands[ids[8]].accepted)));
    check(!commands[ids[9]].accepted.stale,
          $sformatf("admitted after the write: %s", show(commands[ids[9]].accepted)));
    check(commands[ids[10]].accepted.stale && commands[ids[10]].accepted.stage == STAGE_SOFT1,
          $sformatf("write while in the soft completion register: %s",
                    show(commands[ids[10]].accepted)));
  endtask

  // Soft path
  function automatic int soft_iterations(int id);
    return int'(commands[id].accepted.iterations);
  endfunction

  task automatic test_soft_paths();
    int ids[12];
    $display("[%0d] soft stages, entry order and records", cycle);
    default_knobs();
    default_profiles();
    set_profile(1, 0, CODE_255_191, 7, 3'b010, 1'b1);
    set_profile(2, 0, CODE_1023_813, 0, 3'b011, 1'b1);
    set_profile(3, 0, CODE_63_45, 3, 3'b110, 1'b1);
    set_profile(4, 0, CODE_1023_813, 20, 3'b111, 1'b1);
    set_soft_fields(1, 0, 4, 3, 5);
    set_soft_fields(3, 0, 6, 8, 1);
    soft_script(1'b1, 0, 0);
    script(2, 3'b000, 1'b1, 5, 4);
    decode(8'h01, 1, 2'd1, ids[0]);
    soft_script(1'b0, 1, 17);
    decode(8'h02, 1, 2'd1, ids[1]);
    soft_script(1'b0, 0, 0);
    decode(8'h03, 1, 2'd1, ids[2]);
    script(2, 3'b000, 1'b0, 2, 30);
    soft_script(1'b0, 3, 21);
    decode(8'h04, 2, 2'd1, ids[3]);
    script(2, 3'b000, 1'b1, 0, 4);
    soft_script(1'b0, 2, 6);
    decode(8'h05, 3, 2'd3, ids[4]);
    soft_script(1'b0, 0, 0);
    decode(8'h06, 3, 2'd1, ids[5]);
    script(2, 3'b000, 1'b0, 0, 60);
    decode(8'h07, 4, 2'd1, ids[6]);
    soft_script(1'b0, 5, 2);
    decode(8'h08, 4, 2'd3, ids[7]);
    script(2, 3'b000, 1'b1, 0, 4);
    decode(8'h09, 0, 2'd1, ids[8]);
    wait_idle();
    expect_outcome(ids[0], STATUS_OK, STAGE_SOFT1, 1'b0);
    check(soft_iterations(ids[0]) == 0 && commands[ids[0]].accepted.corrected == 5,
          "zero load verdict ends after 0 iterations with its corrected count");
    expect_outcome(ids[1], STATUS_OK, STAGE_SOFT1, 1'b0);
    check(soft_iterations(ids[1]) == 1 && commands[ids[1]].accepted.corrected == 17,
          "zero verdict after the first iteration");
    expect_outcome(ids[2], STATUS_UNCORRECTABLE, STAGE_SOFT1, 1'b0);
    check(soft_iterations(ids[2]) == 4, "failed soft stage reports Kmax iterations");
    expect_outcome(ids[3], STATUS_OK, STAGE_SOFT1, 1'b0);
    check(commands[ids[3]].route == ROUTE_HARD && commands[ids[3]].handed_soft,
          "failed HARD moves the job to the soft path");
    expect_outcome(ids[4], STATUS_OK, STAGE_SOFT3, 1'b0);
    expect_outcome(ids[5], STATUS_UNCORRECTABLE, STAGE_SOFT1, 1'b1);
    expect_outcome(ids[6], STATUS_UNCORRECTABLE, STAGE_SOFT1, 1'b1);
    expect_outcome(ids[7], STATUS_OK, STAGE_SOFT3, 1'b0);
    check(soft_iterations(ids[7]) == 5, "zero verdict at Kmax ends OK");
    expect_outcome(ids[8], STATUS_OK, STAGE_HARD, 1'b0);
  endtask

  task automatic test_soft_kmax();
    int ids[8];
    $display("[%0d] Kmax 1 and 8", cycle);
    default_knobs();
    default_profiles();
    set_profile(1, 0, CODE_255_191, 0, 3'b010, 1'b1);
    set_soft_fields(1, 0, 1, 4, 4);
    set_profile(2, 0, CODE_63_45, 0, 3'b010, 1'b1);
    set_soft_fields(2, 0, 8, 4, 4);
    soft_script(1'b0, 0, 0);
    decode(8'h11, 1, 2'd1, ids[0]);
    soft_script(1'b0, 1, 3);
    decode(8'h12, 1, 2'd1, ids[1]);
    soft_script(1'b0, 2, 3);
    decode(8'h13, 1, 2'd1, ids[2]);
    soft_script(1'b0, 0, 0);
    decode(8'h14, 2, 2'd1, ids[3]);
    soft_script(1'b0, 8, 7);
    decode(8'h15, 2, 2'd1, ids[4]);
    soft_script(1'b0, 7, 7);
    decode(8'h16, 2, 2'd1, ids[5]);
    wait_idle();
    expect_outcome(ids[0], STATUS_UNCORRECTABLE, STAGE_SOFT1, 1'b0);
    expect_outcome(ids[1], STATUS_OK, STAGE_SOFT1, 1'b0);
    expect_outcome(ids[2], STATUS_UNCORRECTABLE, STAGE_SOFT1, 1'b0);
    expect_outcome(ids[3], STATUS_UNCORRECTABLE, STAGE_SOFT1, 1'b0);
    expect_outcome(ids[4], STATUS_OK, STAGE_SOFT1, 1'b0);
    expect_outcome(ids[5], STATUS_OK, STAGE_SOFT1, 1'b0);
    check(soft_iterations(ids[0]) == 1 && soft_iterations(ids[2]) == 1 &&
          soft_iterations(ids[3]) == 8 && soft_iterations(ids[4]) == 8 &&
          soft_iterations(ids[5]) == 7, "iteration counts at Kmax 1 and 8");
  endtask

  task automatic test_soft_speculation();
    int ids[4];
    int speculative_before;
    int dropped_before;
    $display("[%0d] speculative line phase and its drop", cycle);
    default_knobs();
    default_profiles();
    set_profile(1, 0, CODE_1023_813, 0, 3'b010, 1'b1);
    step_scale = 1;
    set_drain(8, 8);
    verdict_after_min = 12;
    verdict_after_max = 12;
    speculative_before = speculative_lines;
    dropped_before = dropped_lines;
    soft_script(1'b0, 3, 4);
    decode(8'h21, 1, 2'd1, ids[0]);
    wait_idle();
    expect_outcome(ids[0], STATUS_OK, STAGE_SOFT1, 1'b0);
    check(speculative_lines > speculative_before && dropped_lines == dropped_before + 1,
          $sformatf("lone job: %0d speculative line phases, %0d dropped",
                    speculative_lines - speculative_before, dropped_lines - dropped_before));
    check(commands[ids[0]].line_phases == 4 && commands[ids[0]].bit_phases == 3,
          "speculative line phase after the zero verdict's bit phase");
  endtask

  // State parity flags from the bench: one flag for one cycle on the job's current line phase
  task automatic wait_line_phase(int id);
    int waited = 0;
    while (commands[id].line_phases == 0 || commands[id].context_id < 0 ||
           context_phase[commands[id].context_id] != 0) begin
      @(negedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        fail($sformatf("command %0d never ran a line phase", id));
        $finish;
      end
    end
  endtask

  task automatic send_flag(int id, bit [1:0] source, store_e store, bit stale);
    seq_flag_valid = 1'b1;
    seq_flag_source = source;
    seq_flag_context = CONTEXT_WIDTH'(commands[id].context_id);
    seq_flag_job = JOB_INDEX_WIDTH'(commands[id].job);
    seq_flag_attempt = stale ? commands[id].load_attempt - 2'd1 : commands[id].load_attempt;
    seq_flag_store = store;
    if (!stale) mark_corrupt(id, cycle + 1);
    @(negedge clk);
    seq_flag_valid = 1'b0;
  endtask

  task automatic test_state_parity();
    int ids[3];
    int events_before;
    $display("[%0d] state parity flags: restart, STATE_ERROR and a stale flag", cycle);
    default_knobs();
    default_profiles();
    set_profile(1, 0, CODE_1023_813, 0, 3'b010, 1'b1);
    soft_script(1'b0, 2, 6);

    // A flag on the first line phase restarts the job, which then decodes as usual
    seq_restart_limit = 2'd1;
    events_before = state_error_count;
    decode(8'h60, 1, 2'd1, ids[0]);
    wait_line_phase(ids[0]);
    send_flag(ids[0], 2'd0, STORE_CHAN, 1'b0);
    wait_idle();
    expect_outcome(ids[0], STATUS_OK, STAGE_SOFT1, 1'b0);
    check(commands[ids[0]].accepted.restarts == 2'd1 && commands[ids[0]].accepted.iterations == 2,
          $sformatf("restarted job: %s", show(commands[ids[0]].accepted)));
    check(state_error_count == events_before + 1 && state_error_last_tag == 8'h60,
          $sformatf("%0d state errors counted for one flag", state_error_count - events_before));

    // With no restart allowed the same flag ends the job as STATE_ERROR
    seq_restart_limit = 2'd0;
    events_before = state_error_count;
    decode(8'h61, 1, 2'd1, ids[1]);
    wait_line_phase(ids[1]);
    send_flag(ids[1], 2'd1, STORE_BUNDLE, 1'b0);
    wait_idle();
    expect_outcome(ids[1], STATUS_STATE_ERROR, STAGE_NONE, 1'b0);
    check(commands[ids[1]].accepted.restarts == 2'd0, "STATE_ERROR record with restarts");
    check(state_error_count == events_before + 1 && state_error_last_tag == 8'h61,
          $sformatf("%0d state errors counted at limit 0", state_error_count - events_before));

    // A flag that names an earlier attempt changes nothing
    seq_restart_limit = 2'd1;
    events_before = state_error_count;
    decode(8'h62, 1, 2'd1, ids[2]);
    wait_line_phase(ids[2]);
    send_flag(ids[2], 2'd0, STORE_LLR, 1'b1);
    wait_idle();
    expect_outcome(ids[2], STATUS_OK, STAGE_SOFT1, 1'b0);
    check(commands[ids[2]].accepted.restarts == 2'd0 && state_error_count == events_before,
          "stale flag restarted the job or was counted");
    seq_restart_limit = RESTART_LIMIT_RESET;
  endtask

  task automatic wait_bit_phase(int id);
    int waited = 0;
    while (!(commands[id].context_id >= 0 && context_phase[commands[id].context_id] == 1)) begin
      @(negedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        fail($sformatf("command %0d never ran a bit phase", id));
        $finish;
      end
    end
  endtask

  // A bit phase that starts from now on, so that it takes the verdict delay just set
  task automatic wait_next_bit_phase(int id);
    int bits = commands[id].bit_phases;
    int waited = 0;
    while (commands[id].bit_phases == bits) begin
      @(negedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        fail($sformatf("command %0d never ran another bit phase", id));
        $finish;
      end
    end
  endtask

  // The verdict comes after the slot ends, so the aborted job leaves its context to wait for it
  task automatic test_parity_abort();
    int ids[2];
    int events_before;
    $display("[%0d] state parity errors of aborted jobs", cycle);
    default_knobs();
    default_profiles();
    set_profile(1, 0, CODE_1023_813, 0, 3'b010, 1'b1);
    set_soft_fields(1, 0, 8, 4, 4);
    step_scale = 1;
    set_drain(8, 8);
    verdict_after_min = 12;
    verdict_after_max = 12;
    soft_script(1'b0, 0, 0);
    seq_restart_limit = 2'd1;

    // Flag first, then the abort in the same bit phase
    events_before = state_error_count;
    decode(8'h64, 1, 2'd1, ids[0]);
    wait_bit_phase(ids[0]);
    send_flag(ids[0], 2'd2, STORE_MSG, 1'b0);
    abort_now(8'h64);
    wait_idle();
    expect_outcome(ids[0], STATUS_ABORTED, STAGE_NONE, 1'b0);
    check(commands[ids[0]].accepted.restarts == 2'd0 && state_error_count == events_before + 1,
          $sformatf(
          "flag then abort: %0d state errors, %0d restarts",
          state_error_count - events_before,
          commands[ids[0]].accepted.restarts
          ));

    // Abort first, then the flag
    events_before = state_error_count;
    decode(8'h65, 1, 2'd1, ids[1]);
    wait_bit_phase(ids[1]);
    abort_now(8'h65);
    send_flag(ids[1], 2'd2, STORE_BUNDLE, 1'b0);
    wait_idle();
    expect_outcome(ids[1], STATUS_ABORTED, STAGE_NONE, 1'b0);
    check(commands[ids[1]].accepted.restarts == 2'd0 && state_error_count == events_before + 1,
          $sformatf(
          "abort then flag: %0d state errors, %0d restarts",
          state_error_count - events_before,
          commands[ids[1]].accepted.restarts
          ));
    seq_restart_limit = RESTART_LIMIT_RESET;
  endtask

  // A flag on a speculative line phase before its zero verdict is held and counted at that
  // verdict. The job keeps its result, so the flag does not mark the command corrupt.
  task automatic send_held_flag(int id, store_e store);
    seq_flag_valid = 1'b1;
    seq_flag_source = 2'd0;
    seq_flag_context = CONTEXT_WIDTH'(commands[id].context_id);
    seq_flag_job = JOB_INDEX_WIDTH'(commands[id].job);
    seq_flag_attempt = commands[id].load_attempt;
    seq_flag_store = store;
    @(negedge clk);
    seq_flag_valid = 1'b0;
  endtask

  // Waits for the line phase that starts before the verdict of bit phase bits
  task automatic wait_speculative_line(int id, int bits);
    int waited = 0;
    while (!(commands[id].verdict_wait && commands[id].bit_phases == bits &&
             commands[id].line_phases == bits + 1 && context_phase[commands[id].context_id] == 0))
    begin
      @(negedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        fail($sformatf("command %0d never ran a speculative line phase", id));
        $finish;
      end
    end
  endtask

  // The speculative line phase runs on after the zero verdict, so a second flag of the same
  // attempt reaches the tail record, which must not count it again, and a first one is counted
  // there once
  task automatic test_parity_tail();
    int id;
    int events_before;
    $display("[%0d] held flag of a speculative line phase, then a flag from its tail", cycle);
    default_knobs();
    default_profiles();
    set_profile(1, 0, CODE_1023_813, 0, 3'b010, 1'b1);
    step_scale = 1;
    set_drain(8, 8);
    verdict_after_min = 12;
    verdict_after_max = 12;
    soft_script(1'b0, 3, 4);
    seq_restart_limit = 2'd1;
    events_before = state_error_count;
    decode(8'h66, 1, 2'd1, id);

    wait_speculative_line(id, 3);
    idle(2);
    send_held_flag(id, STORE_LLR);
    check(commands[id].verdict_wait, "verdict came before the held flag");

    while (commands[id].verdict_wait) @(negedge clk);
    idle(2);
    check(context_phase[commands[id].context_id] == 0,
          "speculative line phase ended before its tail flag");
    send_held_flag(id, STORE_MSG);

    wait_idle();
    expect_outcome(id, STATUS_OK, STAGE_SOFT1, 1'b0);
    check(commands[id].accepted.restarts == 2'd0 && state_error_count == events_before + 1 &&
              state_error_last_tag == 8'h66,
          $sformatf("held and tail flags: %0d state errors, %0d restarts",
                    state_error_count - events_before, commands[id].accepted.restarts));

    // A lone tail flag well past the drain window of the verdict. The tail must stay open until
    // the phase is done, or the flag reaches the ended job and restarts it.
    events_before = state_error_count;
    decode(8'h67, 1, 2'd1, id);
    wait_speculative_line(id, 3);
    while (commands[id].verdict_wait) @(negedge clk);
    idle(2 * PARITY_DRAIN + 2);
    check(context_phase[commands[id].context_id] == 0 &&
              cycle + 1 - commands[id].leave_cycle > PARITY_DRAIN + 1,
          "speculative line phase ended before its late tail flag");
    send_held_flag(id, STORE_LLR);

    // The job has ended already, so we wait for the tail's done and its event
    while (context_phase[commands[id].context_id] >= 0) @(negedge clk);
    idle(PARITY_DRAIN + 4);
    wait_idle();
    expect_outcome(id, STATUS_OK, STAGE_SOFT1, 1'b0);
    check(commands[id].accepted.restarts == 2'd0 && commands[id].line_phases == 4 &&
              state_error_count == events_before + 1 && state_error_last_tag == 8'h67,
          $sformatf("late tail flag: %0d state errors, %0d restarts, %0d line phases",
                    state_error_count - events_before, commands[id].accepted.restarts,
                    commands[id].line_phases));
    seq_restart_limit = RESTART_LIMIT_RESET;
  endtask

  // A zero verdict that is taken in the cycle in which the launcher picks the job's next line
  // phase leaves that phase's tail to be written a cycle later. A flag of the phase must still
  // find the tail and be counted once, with the job ending OK and no restart.
  task automatic test_parity_late_tail();
    int id;
    int events_before;
    int waited;
    $display("[%0d] flag from a line phase picked with its job's zero verdict", cycle);
    default_knobs();
    default_profiles();
    set_profile(1, 0, CODE_1023_813, 0, 3'b010, 1'b1);
    step_scale = 1;
    set_drain(8, 8);
    verdict_after_min = 0;
    verdict_after_max = 0;
    soft_script(1'b0, 3, 4);
    seq_restart_limit = 2'd1;
    events_before = state_error_count;
    decode(8'h68, 1, 2'd1, id);

    waited = 0;
    while (!(commands[id].line_phases == 4 && context_phase[commands[id].context_id] == 0)) begin
      @(negedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        fail($sformatf("command %0d never ran its line phase after the zero verdict", id));
        $finish;
      end
    end
    check(!commands[id].verdict_wait && cycle - commands[id].leave_cycle <= 2,
          "line phase after the zero verdict was not picked with that verdict");
    idle(PARITY_DRAIN + 2);
    check(context_phase[commands[id].context_id] == 0,
          "line phase picked with the zero verdict ended before its flag");
    send_held_flag(id, STORE_LLR);

    while (context_phase[commands[id].context_id] >= 0) @(negedge clk);
    idle(PARITY_DRAIN + 4);
    wait_idle();
    expect_outcome(id, STATUS_OK, STAGE_SOFT1, 1'b0);
    check(commands[id].accepted.restarts == 2'd0 && commands[id].line_phases == 4 &&
              state_error_count == events_before + 1 && state_error_last_tag == 8'h68,
          $sformatf("flag after a late tail: %0d state errors, %0d restarts, %0d line phases",
                    state_error_count - events_before, commands[id].accepted.restarts,
                    commands[id].line_phases));
    seq_restart_limit = RESTART_LIMIT_RESET;
  endtask

  // Back-to-back (1023,813) codewords at Kmax 5 with the design's own timing, S = 64 groups a
  // phase. The iterative core bench reports S + 6 cycles from a line phase's start to its done and
  // S + 10 for a bit phase (Iterative core unit test, "Phase length"), counting the start and done
  // cycles both, so the done comes 5 and 9 cycles after the last group. The remainder engine gives
  // its verdict three cycles after the last word, which acf_vnu sends with the last group's LLRs,
  // one cycle before the done, so the bit verdict comes 2 cycles after the done. The loader needs
  // S + 6 cycles from the request to its last group, counted the same way (Acanthus-FEC design,
  // "Iterative path", Loading), and its verdict follows three cycles later, 72 cycles after the
  // take. A top-level run at CONTEXTS = 2 shows these four figures on every phase and load.
  task automatic soft_timing();
    step_scale = 1;
    drain_min[0] = 5;
    drain_max[0] = 5;
    drain_min[1] = 9;
    drain_max[1] = 9;
    verdict_after_min = 2;
    verdict_after_max = 2;
    load_latency_min = 72;
    load_latency_max = 72;
  endtask

  task automatic run_back_to_back(int contexts, int count, real budget);
    int  ids[24];
    int  first_cycle;
    int  started_before[2];
    int  back_before[2];
    int  gap_before[2];
    real per_word;
    seq_contexts = CONTEXTS_WIDTH'(contexts);
    bound_most = 0;
    for (int unit = 0; unit < 2; unit++) begin
      started_before[unit] = phases_started[unit];
      back_before[unit] = back_to_back[unit];
      gap_before[unit] = one_gap[unit];
    end
    for (int index = 0; index < count; index++) decode(8'h40 + 8'(index), 1, 2'd1, ids[index]);
    wait_idle();
    first_cycle = commands[ids[1]].handed_cycle;
    per_word = real'(commands[ids[count-1]].handed_cycle - first_cycle) / real'(count - 2);
    $display("back-to-back (1023,813) codewords at Kmax 5, CONTEXTS %0d: %0.1f cycles a codeword",
             contexts, per_word);
    $display("  %0d line and %0d bit phases, %0d and %0d of them right after the previous one",
             phases_started[0] - started_before[0], phases_started[1] - started_before[1],
             back_to_back[0] - back_before[0], back_to_back[1] - back_before[1]);
    $display("  %0d line and %0d bit phases one idle cycle after the previous one",
             one_gap[0] - gap_before[0], one_gap[1] - gap_before[1]);
    check(per_word <= budget, $sformatf(
          "%0.1f cycles a codeword at CONTEXTS %0d, budget %0.0f", per_word, contexts, budget));
    check(bound_most == contexts, $sformatf(
          "at most %0d contexts held jobs at CONTEXTS %0d", bound_most, contexts));
    for (int index = 0; index < count; index++) begin
      expect_outcome(ids[index], STATUS_UNCORRECTABLE, STAGE_SOFT1, 1'b0);
      check(soft_iterations(ids[index]) == 5, "codeword did not run five iterations");
    end
  endtask

  task automatic test_soft_contexts();
    int id;
    int lone_cycles;
    $display("[%0d] three contexts and the shared channel ring, (1023,813) at Kmax 5", cycle);
    default_knobs();
    default_profiles();
    set_profile(1, 0, CODE_1023_813, 0, 3'b010, 1'b1);
    set_soft_fields(1, 0, 5, 4, 4);
    soft_timing();
    soft_script(1'b0, 0, 0);

    // Lone codeword, from its last pass to its record, decodes in context 0
    decode(8'h31, 1, 2'd1, id);
    wait_idle();
    lone_cycles = commands[id].handed_cycle - commands[id].last_close_cycle;
    $display("lone (1023,813) codeword at Kmax 5: %0d cycles from its last pass to its record",
             lone_cycles);
    check(lone_cycles + 30 <= 1000, "lone codeword over its latency budget");
    check(commands[id].context_id == 0, "lone codeword not in context 0");

    // The plan's figure with three contexts and the requirement with two
    run_back_to_back(3, 16, 340.0);
    run_back_to_back(2, 16, 400.0);
    seq_contexts = CONTEXTS_RESET;
  endtask

  // Waits until three jobs hold contexts and a fourth waits in the channel ring
  task automatic wait_three_and_one(int ids[4]);
    int waited = 0;
    while (!(commands[ids[0]].context_id >= 0 && commands[ids[1]].context_id >= 0 &&
             commands[ids[2]].context_id >= 0 && ring_owner == ids[3] && commands[ids[3]].loaded))
    begin
      @(negedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        fail("three iterating jobs and a loaded fourth never seen");
        $finish;
      end
    end
  endtask

  // Waits until the job's context has no phase in flight and the job goes on: parked
  task automatic wait_parked(int id);
    int waited = 0;
    while (!(commands[id].context_id >= 0 && context_phase[commands[id].context_id] < 0 &&
             commands[id].line_phases >= 1 && !commands[id].soft_over &&
             commands[id].bit_phases < cfg_kmax(commands[id].cfg))) begin
      @(negedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        fail($sformatf("command %0d never parked between phases", id));
        $finish;
      end
    end
  endtask

  task automatic test_soft_abort();
    int ids[8];
    int four[4];
    $display("[%0d] aborts in the soft path", cycle);
    default_knobs();
    default_profiles();
    set_profile(1, 0, CODE_255_191, 0, 3'b010, 1'b1);
    set_soft_fields(1, 0, 8, 4, 4);
    step_scale = 1;
    soft_script(1'b0, 0, 0);

    // One job aborted mid-iteration while the others run on
    decode(8'h51, 1, 2'd1, ids[0]);
    decode(8'h52, 1, 2'd1, ids[1]);
    while (!(commands[ids[0]].bit_phases >= 2 && commands[ids[1]].bit_phases >= 1)) @(negedge clk);
    check(commands[ids[0]].context_id != commands[ids[1]].context_id,
          "two jobs not in two contexts");
    abort_now(8'h51);
    wait_idle();
    expect_outcome(ids[0], STATUS_ABORTED, STAGE_NONE, 1'b0);
    expect_outcome(ids[1], STATUS_UNCORRECTABLE, STAGE_SOFT1, 1'b0);
    check(commands[ids[0]].bit_phases < 8 && commands[ids[1]].bit_phases == 8,
          "aborted job released while the other ran to Kmax");

    // Waiting for its last pass, and waiting for the channel ring
    ingress_pause = 1'b1;
    decode(8'h53, 1, 2'd1, ids[2]);
    idle(6);
    abort_now(8'h53);
    ingress_pause = 1'b0;
    load_ready_pct = 0;
    decode(8'h54, 1, 2'd1, ids[3]);
    decode(8'h55, 1, 2'd1, ids[4]);
    idle(40);
    abort_now(8'h55);
    idle(3);
    load_ready_pct = 100;
    wait_idle();
    expect_outcome(ids[2], STATUS_ABORTED, STAGE_NONE, 1'b0);
    check(commands[ids[2]].load_cycle == 0, "aborted job loaded");
    expect_outcome(ids[3], STATUS_UNCORRECTABLE, STAGE_SOFT1, 1'b0);
    expect_outcome(ids[4], STATUS_ABORTED, STAGE_NONE, 1'b0);

    // Being loaded: ends at its load verdict
    load_latency_min = 60;
    load_latency_max = 60;
    decode(8'h56, 1, 2'd1, ids[5]);
    while (commands[ids[5]].load_cycle == 0) @(negedge clk);
    idle(5);
    abort_now(8'h56);
    wait_idle();
    expect_outcome(ids[5], STATUS_ABORTED, STAGE_NONE, 1'b0);
    check(commands[ids[5]].line_phases == 0, "job aborted while loading ran a phase");

    // Three jobs iterate and a fourth waits loaded: abort the waiting one, then a parked one and
    // an iterating one. The bit phases are short beside long line phases, so a context parks.
    default_knobs();
    set_profile(2, 0, CODE_1023_813, 0, 3'b010, 1'b1);
    set_soft_fields(2, 0, 8, 4, 4);
    step_scale = 1;
    set_drain(2, 30);
    load_latency_min = 10;
    load_latency_max = 10;
    soft_script(1'b0, 0, 0);
    for (int index = 0; index < 4; index++) decode(8'h58 + 8'(index), 2, 2'd1, four[index]);
    wait_three_and_one(four);
    abort_now(8'h5B);
    wait_parked(four[1]);
    abort_now(8'h59);
    while (!(commands[four[2]].context_id >= 0 &&
             context_phase[commands[four[2]].context_id] >= 0)) begin
      @(negedge clk);
    end
    abort_now(8'h5A);
    wait_idle();
    expect_outcome(four[0], STATUS_UNCORRECTABLE, STAGE_SOFT1, 1'b0);
    expect_outcome(four[1], STATUS_ABORTED, STAGE_NONE, 1'b0);
    expect_outcome(four[2], STATUS_ABORTED, STAGE_NONE, 1'b0);
    expect_outcome(four[3], STATUS_ABORTED, STAGE_NONE, 1'b0);
    check(commands[four[3]].line_phases == 0, "aborted waiting job ran a phase");
  endtask

  // A flag on a job parked between phases while two others iterate and a fourth waits: its
  // context must be released at once and the job restarts behind the waiting one
  task automatic test_parity_parked();
    int four[4];
    int events_before;
    $display("[%0d] state parity error on a parked job beside three others", cycle);
    default_knobs();
    default_profiles();
    set_profile(2, 0, CODE_1023_813, 0, 3'b010, 1'b1);
    set_soft_fields(2, 0, 6, 4, 4);
    step_scale = 1;
    set_drain(2, 30);
    load_latency_min = 10;
    load_latency_max = 10;
    seq_restart_limit = 2'd1;
    soft_script(1'b0, 0, 0);
    events_before = state_error_count;
    for (int index = 0; index < 4; index++) decode(8'h5C + 8'(index), 2, 2'd1, four[index]);
    verdict_after_min = 8;
    verdict_after_max = 12;
    wait_three_and_one(four);
    wait_parked(four[1]);
    while (!(commands[four[1]].verdict_wait && context_phase[commands[four[1]].context_id] < 0 &&
             commands[four[1]].line_phases == commands[four[1]].bit_phases)) begin
      @(negedge clk);
    end
    send_flag(four[1], 2'd2, STORE_MSG, 1'b0);
    wait_idle();
    for (int index = 0; index < 4; index++) begin
      expect_outcome(four[index], STATUS_UNCORRECTABLE, STAGE_SOFT1, 1'b0);
    end
    check(commands[four[1]].accepted.restarts == 2'd1 && state_error_count == events_before + 1,
          $sformatf("parked job: %0d restarts, %0d state errors",
                    commands[four[1]].accepted.restarts, state_error_count - events_before));
    check(commands[four[1]].load_cycle > commands[four[3]].load_cycle,
          "restart not loaded behind the job that waited in the channel ring");
    seq_restart_limit = RESTART_LIMIT_RESET;
  endtask

  // An aborted job gets no verdict after its last line phase, so an accumulator flag that comes
  // PARITY_DRAIN cycles after that phase's done must still be counted ahead of the ABORTED record
  task automatic test_parity_abort_late();
    int id;
    int events_before;
    int events_at_record;
    int lines;
    $display("[%0d] late accumulator flag of an aborted job's last line phase", cycle);
    default_knobs();
    default_profiles();
    set_profile(1, 0, CODE_1023_813, 0, 3'b010, 1'b1);
    set_soft_fields(1, 0, 8, 4, 4);
    step_scale = 1;
    set_drain(2, 2);
    complete_delay_max = 0;
    soft_script(1'b0, 0, 0);
    seq_restart_limit = 2'd1;

    for (int phase = 1; phase <= 2; phase++) begin
      events_before = state_error_count;
      decode(8'h6A + 8'(phase), 1, 2'd1, id);
      while (!(commands[id].line_phases == phase && commands[id].context_id >= 0 &&
               context_phase[commands[id].context_id] == 0)) begin
        @(negedge clk);
      end
      abort_now(8'h6A + 8'(phase));
      lines = commands[id].lines_done;
      while (commands[id].lines_done == lines) @(negedge clk);
      idle(PARITY_DRAIN - 1);
      send_flag(id, 2'd1, STORE_BUNDLE, 1'b0);
      while (commands[id].handed_cycle == 0) @(negedge clk);
      events_at_record = state_error_count;
      wait_idle();
      expect_outcome(id, STATUS_ABORTED, STAGE_NONE, 1'b0);
      check(events_at_record == events_before + 1 && state_error_count == events_before + 1 &&
                state_error_last_tag == 8'h6A + 8'(phase),
            $sformatf("late flag after line phase %0d: %0d state errors by the record, %0d after",
                      phase, events_at_record - events_before, state_error_count - events_before));
    end
    seq_restart_limit = RESTART_LIMIT_RESET;
  endtask

  // A restart picked while its station reads the profile again, with the channel ring freed and a
  // job of the soft order ready to load. We sweep the verdict delay of the flagged job so that the
  // waiting job's first line phase ends at the station's read, and the restart must load first.
  bit restart_overlap;
  int overlap_job;

  always @(negedge clk) begin
    if (overlap_job >= 0 && dut.u_soft.u_restart.station inside {2'd1, 2'd2} &&
        dut.u_soft.ring_state == acf_jobq_pkg::RING_FREE && !dut.u_soft.load_valid &&
        dut.u_soft.soft_state[overlap_job] == acf_jobq_pkg::SOFT_READY) begin
      restart_overlap = 1'b1;
    end
  end

  task automatic test_restart_first();
    int four[4];
    int overlaps = 0;
    $display("[%0d] restart station read beside a free channel ring and a ready job", cycle);
    for (int delay = 0; delay <= 40 && overlaps < 3; delay++) begin
      default_knobs();
      default_profiles();
      set_profile(2, 0, CODE_255_191, 0, 3'b010, 1'b1);
      set_soft_fields(2, 0, 4, 4, 4);
      set_drain(4, 4);
      load_latency_min = 4;
      load_latency_max = 4;
      seq_contexts = CONTEXTS_WIDTH'(2);
      seq_restart_limit = 2'd1;
      soft_script(1'b0, 0, 0);
      for (int index = 0; index < 4; index++) decode(8'h70 + 8'(index), 2, 2'd1, four[index]);
      while (!(commands[four[0]].context_id >= 0 && commands[four[1]].context_id >= 0 &&
               ring_owner == four[2] && commands[four[2]].loaded)) begin
        @(negedge clk);
      end
      verdict_after_min = delay;
      verdict_after_max = delay;
      wait_next_bit_phase(four[0]);
      restart_overlap = 1'b0;
      overlap_job = commands[four[3]].job;
      send_flag(four[0], 2'd2, STORE_MSG, 1'b0);
      wait_idle();
      overlap_job = -1;
      for (int index = 0; index < 4; index++) begin
        expect_outcome(four[index], STATUS_UNCORRECTABLE, STAGE_SOFT1, 1'b0);
      end
      check(commands[four[0]].accepted.restarts == 2'd1, "flagged job did not restart");
      if (restart_overlap) begin
        $display("restart read beside a free channel ring at verdict delay %0d", delay);
        overlaps++;
        check(commands[four[0]].load_cycle < commands[four[3]].load_cycle, $sformatf(
              "job of the soft order loaded at %0d ahead of the restart at %0d (delay %0d)",
              commands[four[3]].load_cycle, commands[four[0]].load_cycle, delay));
      end
    end
    check(overlaps > 0, "no restart read overlapped a free channel ring with a ready job");
    seq_contexts = CONTEXTS_RESET;
    seq_restart_limit = RESTART_LIMIT_RESET;
  endtask

  task automatic test_soft_profile_error();
    int ids[4];
    $display("[%0d] parity failure at the soft stage start", cycle);
    default_knobs();
    default_profiles();
    set_profile(1, 0, CODE_63_45, 0, 3'b010, 1'b1);
    set_profile(2, 0, CODE_255_191, 0, 3'b011, 1'b1);
    ingress_pause = 1'b1;
    decode(8'h61, 1, 2'd1, ids[0]);
    script(2, 3'b000, 1'b0, 0, 4);
    decode(8'h62, 2, 2'd1, ids[1]);
    idle(6);
    check(commands[ids[0]].dispatched && commands[ids[1]].dispatched, "jobs not dispatched");
    profile_parity_ok[1][0] = 1'b0;
    profile_parity_ok[2][0] = 1'b0;
    ingress_pause = 1'b0;
    wait_idle();
    expect_outcome(ids[0], STATUS_PROFILE_ERROR, STAGE_NONE, 1'b0);
    expect_outcome(ids[1], STATUS_PROFILE_ERROR, STAGE_NONE, 1'b0);
    check(commands[ids[1]].handed_soft, "HARD to soft job completes in the soft path");
    profile_parity_ok[1][0] = 1'b1;
    profile_parity_ok[2][0] = 1'b1;
  endtask

  // Jobs of both algorithms share the contexts and the launchers, and every phase start carries
  // the ALGORITHM of its own job's bank (checked in on_start)
  function automatic int job_phases(int id);
    return commands[id].line_phases + commands[id].bit_phases;
  endfunction

  task automatic test_algorithm_mix();
    int ids[6];
    int table_before;
    int minsum_before;
    int switches_before;
    $display("[%0d] jobs of both algorithms side by side", cycle);
    default_knobs();
    default_profiles();
    set_profile(1, 0, CODE_255_191, 0, 3'b010, 1'b1);
    set_soft_fields(1, 0, 4, 8, 6);
    set_algorithm(1, 0, ALGORITHM_TABLE);
    set_profile(2, 0, CODE_255_191, 0, 3'b010, 1'b1);
    set_soft_fields(2, 0, 4, 3, 5);
    set_drain(1, 3);
    table_before = algorithm_phases[1];
    minsum_before = algorithm_phases[0];
    switches_before = algorithm_switches;
    soft_script(1'b0, 0, 0);
    for (int index = 0; index < 6; index++) begin
      decode(8'h80 + 8'(index), SLOT_WIDTH'(1 + index % 2), 2'd1, ids[index]);
    end
    wait_idle();
    for (int index = 0; index < 6; index++) begin
      expect_outcome(ids[index], STATUS_UNCORRECTABLE, STAGE_SOFT1, 1'b0);
      check(job_phases(ids[index]) == 8 &&
                commands[ids[index]].table_phases == (index % 2 == 0 ? 8 : 0),
            $sformatf("command %0d ran %0d phases, %0d of them in table mode", ids[index],
                      job_phases(ids[index]), commands[ids[index]].table_phases));
    end
    check(algorithm_phases[1] - table_before == 24 && algorithm_phases[0] - minsum_before == 24,
          "phase count of each algorithm");
    $display("%0d back-to-back phase starts changed algorithm",
             algorithm_switches - switches_before);
    check(algorithm_switches > switches_before,
          "no phase of one algorithm followed one of the other with no gap");
  endtask

  // A table-mode job restarted by a parity flag reads its profile again and keeps its algorithm
  task automatic test_algorithm_restart();
    int ids[2];
    $display("[%0d] restart of a table-mode job", cycle);
    default_knobs();
    default_profiles();
    set_profile(1, 0, CODE_1023_813, 0, 3'b010, 1'b1);
    set_algorithm(1, 0, ALGORITHM_TABLE);
    set_profile(2, 0, CODE_1023_813, 0, 3'b010, 1'b1);
    seq_restart_limit = 2'd1;
    soft_script(1'b0, 2, 6);
    decode(8'h90, 1, 2'd1, ids[0]);
    decode(8'h91, 2, 2'd1, ids[1]);
    wait_line_phase(ids[0]);
    send_flag(ids[0], 2'd0, STORE_LLR, 1'b0);
    wait_idle();
    expect_outcome(ids[0], STATUS_OK, STAGE_SOFT1, 1'b0);
    expect_outcome(ids[1], STATUS_OK, STAGE_SOFT1, 1'b0);
    check(commands[ids[0]].accepted.restarts == 2'd1 && job_phases(ids[0]) >= 4 &&
              commands[ids[0]].table_phases_restarted == job_phases(ids[0]),
          $sformatf("restarted table job: %0d phases after the restart, %0d in table mode",
                    job_phases(ids[0]), commands[ids[0]].table_phases_restarted));
    check(commands[ids[1]].table_phases == 0 && job_phases(ids[1]) >= 4,
          "min-sum job beside the restart");
    seq_restart_limit = RESTART_LIMIT_RESET;
  endtask

  // A commit that changes ALGORITHM while jobs of the old bank are pending and in flight. The job
  // queue sees the commit as the flip of the slot's admission bank, and the new bank holds the
  // table profile from then on. Every job keeps the algorithm of the bank it was admitted with.
  task automatic test_algorithm_commit();
    int ids[10];
    int pending_at_commit;
    int flight_at_commit;
    $display("[%0d] commit of a new ALGORITHM under traffic", cycle);
    default_knobs();
    default_profiles();
    set_profile(3, 0, CODE_255_191, 0, 3'b010, 1'b1);
    set_profile(3, 1, CODE_255_191, 0, 3'b010, 1'b1);
    seq_bank[3] = 1'b0;
    soft_script(1'b0, 3, 5);
    for (int index = 0; index < 6; index++) decode(8'hA0 + 8'(index), 3, 2'd1, ids[index]);
    pending_at_commit = int'(admit.pending_count);
    flight_at_commit = int'(admit.flight_count);
    set_algorithm(3, 1, ALGORITHM_TABLE);
    seq_bank[3] = 1'b1;
    for (int index = 6; index < 10; index++) decode(8'hA0 + 8'(index), 3, 2'd1, ids[index]);
    wait_idle();
    check(pending_at_commit > 0 && flight_at_commit > 0, $sformatf(
          "%0d pending and %0d in flight at the commit", pending_at_commit, flight_at_commit));
    for (int index = 0; index < 10; index++) begin
      expect_outcome(ids[index], STATUS_OK, STAGE_SOFT1, 1'b0);
      check(commands[ids[index]].bank == (index >= 6) && commands[ids[index]].bit_phases == 3 &&
                commands[ids[index]].table_phases == (index >= 6 ? job_phases(ids[index]) : 0),
            $sformatf("command %0d of bank %0d ran %0d phases, %0d of them in table mode",
                      ids[index], commands[ids[index]].bank, job_phases(ids[index]),
                      commands[ids[index]].table_phases));
    end
    seq_bank[3] = 1'b0;
  endtask

  task automatic random_profiles();
    code_e code;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      for (int bank = 0; bank < BANK_COUNT; bank++) begin
        code = code_e'($urandom_range(2));
        set_profile(slot, bank, code, $urandom_range(code_k(code) - 1), 3'($urandom_range(7)),
                    percent(90));
      end
    end
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      for (int bank = 0; bank < BANK_COUNT; bank++) begin
        set_soft_fields(slot, bank, $urandom_range(8, 1), $urandom_range(8, 1), $urandom_range(8, 1));
        set_algorithm(slot, bank, algorithm_e'($urandom_range(1)));
        profile_limit[slot][bank] = percent(20) ? 0 : $urandom_range(1023);
      end
    end
  endtask

  task automatic random_traffic(int count, int reset_at, int reset_cycles = 2);
    int id;
    bit [1:0] op;
    bit [1:0] reads;
    $display("[%0d] random traffic, %0d commands", cycle, count);
    default_knobs();
    random_profiles();
    random_mode = 1'b1;
    env_bank = '0;
    env_hold = '0;
    dispatch_ready_pct = 70;
    done_ready_pct = 60;
    complete_delay_max = 30;
    load_ready_pct = 60;
    load_latency_min = 4;
    load_latency_max = 70;
    step_scale = 4;
    set_drain(1, 14);
    verdict_after_min = -3;
    verdict_after_max = 10;
    random_flag_pct = 6;
    random_contexts_pct = 1;
    random_kmax = 1;
    random_abort_pct = 2;
    random_bank_pct = 3;
    random_hold_pct = 3;
    tag_pool = 63;
    random_mark_pct = 20;
    for (int index = 0; index < count; index++) begin
      op = percent(95) ? (percent(85) ? 2'd0 : 2'd1) : 2'($urandom_range(2, 3));
      reads = percent(90) ? (percent(50) ? 2'd1 : 2'd3) : (percent(50) ? 2'd0 : 2'd2);
      if (op == 2'd1 && percent(90)) reads = 2'd1;
      script($urandom_range(percent(10) ? 40 : 6), percent(92) ? 3'b000 : 3'($urandom_range(7)),
             percent(70), $urandom_range(15), $urandom_range(60));
      soft_script(percent(15), $urandom_range(9), $urandom_range(60));
      next_script.up = $urandom_range(next_script.corrected);
      next_script.soft_up = $urandom_range(next_script.soft_corrected);
      send(TAG_WIDTH'($urandom_range(tag_pool)), SLOT_WIDTH'($urandom_range(7)), reads, op, id);
      if (index == reset_at) begin
        idle(5);
        rst_n = 1'b0;
        idle(reset_cycles);
        rst_n = 1'b1;
      end
      idle($urandom_range(percent(20) ? 30 : 2));
    end
    random_abort_pct = 0;
    random_hold_pct = 0;
    random_flag_pct = 0;
    random_contexts_pct = 0;
    env_hold = '0;
    wait_idle();
    random_mode = 1'b0;
    default_knobs();
    default_profiles();
  endtask

  initial begin
    int unsigned assertion_failures;

    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    checks = 0;
    admitted_total = 0;
    completed_total = 0;
    last_complete_cycle = 0;
    last_dispatch_cycle = 0;
    last_abort_cycle = 0;
    cmd_valid = 1'b0;
    cmd_tag = '0;
    cmd_slot = '0;
    cmd_reads = '0;
    cmd_op = '0;
    seq_abort_valid = 1'b0;
    seq_abort_tag = '0;
    manual_complete_valid = 1'b0;
    manual_complete_soft = 1'b0;
    manual_complete_rec = '0;
    env_bank = '0;
    env_hold = '0;
    env_abort_tag = '0;
    env_complete_rec = '0;
    env_mark = '0;
    tag_pool = 255;
    seq_restart_limit = RESTART_LIMIT_RESET;
    seq_flag_valid = 1'b0;
    seq_flag_source = '0;
    seq_flag_context = '0;
    seq_flag_job = '0;
    seq_flag_attempt = '0;
    seq_flag_store = STORE_CHAN;
    state_error_count = 0;
    overlap_job = -1;
    restart_overlap = 1'b0;
    last_algorithm = '{ALGORITHM_MINSUM, ALGORITHM_MINSUM};
    default_knobs();
    default_profiles();
    clear_model();

    idle(4);
    rst_n = 1'b1;
    idle(2);

    test_paths();
    test_verdict_order();
    test_invalid();
    test_tag_reuse();
    test_duplicate();
    test_profile_error();
    test_three_reads();
    test_framing();
    test_abort_states();
    test_queue_full();
    test_slot_hold();
    test_reuse_timing();
    test_reset();
    test_tracking();
    test_soft_paths();
    test_soft_kmax();
    test_soft_speculation();
    test_soft_contexts();
    test_soft_abort();
    test_soft_profile_error();
    test_state_parity();
    test_parity_abort();
    test_parity_tail();
    test_parity_late_tail();
    test_parity_parked();
    test_parity_abort_late();
    test_restart_first();
    test_algorithm_mix();
    test_algorithm_restart();
    test_algorithm_commit();
    random_traffic(1500, -1);
    random_traffic(800, 400, 1);

    $display("OK %0d, UNCORRECTABLE %0d, PROFILE_ERROR %0d, FRAMING_ERROR %0d, INVALID %0d",
             status_seen[0], status_seen[1], status_seen[2], status_seen[3], status_seen[4]);
    $display("ABORTED %0d", status_seen[5]);
    $display("soft completions %0d, line phases %0d, bit phases %0d, speculative line phases %0d, dropped %0d",
             soft_completions, phases_started[0], phases_started[1], speculative_lines,
             dropped_lines);
    $display("random parity flags %0d, state errors counted %0d", random_flags, state_error_count);
    $display("min-sum phases %0d, table phases %0d, %0d back-to-back starts changed algorithm",
             algorithm_phases[0], algorithm_phases[1], algorithm_switches);
    $display("%0d commands, %0d completions, %0d checks, %0d errors", admitted_total,
             completed_total, checks, errors);
    assertion_failures = dut.u_chk.failures + dut.u_soft_chk.failures + dut.u_parity_chk.failures;
    if (assertion_failures != 0) begin
      $display("%0d assertion failures", assertion_failures);
      errors++;
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED jobq_tb");
    else $error("TEST FAILED jobq_tb");
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd10 * 64'd5_000_000);
    $error("TEST FAILED jobq_tb: watchdog");
    $finish;
  end

endmodule

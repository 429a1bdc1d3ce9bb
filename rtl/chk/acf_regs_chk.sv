// Assertions for acf_regs
module acf_regs_chk
  import acf_pkg::*;
  import acf_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input logic [APB_ADDR_WIDTH-1:0] paddr,
    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic [    WORD_WIDTH-1:0] pwdata,
    input logic [    STRB_WIDTH-1:0] pstrb,
    input logic                      pready,
    input logic                      pslverr,

    // Admission and release
    input logic                  admit_valid,
    input logic [SLOT_WIDTH-1:0] admit_slot,
    input logic                  release_valid,
    input logic [SLOT_WIDTH-1:0] release_slot,
    input logic                  release_bank,

    // Commit state and profiles
    input logic           [SLOT_COUNT-1:0] admission_bank,
    input logic           [SLOT_COUNT-1:0] commit_pending,
    input live_counts_t                    live,
    input staging_store_t                  staging,
    input bank_store_t                     banks,
    input stored_word_t                    addressed,

    // Abort and profile port
    input logic                 abort_valid,
    input logic [TAG_WIDTH-1:0] abort_tag,
    input logic                 profile_req_valid,
    input logic                 profile_rsp_valid,

    // Restart limit, context count and state parity injection
    input logic   [ RESTART_WIDTH-1:0] restart_limit,
    input logic   [CONTEXTS_WIDTH-1:0] contexts,
    input logic                        inject_valid,
    input logic                        inject_at_once,
    input logic   [ CONTEXT_WIDTH-1:0] inject_context,
    input store_e                      inject_state_store,
    input logic   [     POS_WIDTH-1:0] inject_index,

    // Tracking bound as the output unit sees it
    acf_track_if.regs track
);

  localparam int unsigned LIVE_LIMIT = PENDING_DEPTH + FLIGHT_COUNT;
  localparam int unsigned APB_PAYLOAD_WIDTH = APB_ADDR_WIDTH + 1 + WORD_WIDTH + STRB_WIDTH;

  logic                                 apb_done;
  logic                                 abort_accepted;
  logic                                 commit_accepted;
  logic         [       SLOT_WIDTH-1:0] commit_slot;
  logic         [       SLOT_COUNT-1:0] admission_bank_q;
  logic         [       SLOT_COUNT-1:0] commit_requested;
  logic         [                  1:0] reset_history;
  logic                                 abort_expected;
  logic         [        TAG_WIDTH-1:0] abort_expected_tag;
  logic         [APB_PAYLOAD_WIDTH-1:0] apb_payload;
  logic                                 settled;
  logic                                 profile_req_q;
  int unsigned                          failures = 0;

  // Bus view of RESTART_LIMIT, CONTEXTS and STATE_INJECT
  logic                                 limit_access;
  logic                                 limit_refused;
  logic                                 limit_accepted;
  logic                                 limit_expected;
  logic         [    RESTART_WIDTH-1:0] limit_expected_value;
  logic         [       WORD_WIDTH-1:0] written_bytes;
  logic                                 contexts_access;
  logic                                 contexts_refused;
  logic                                 contexts_accepted;
  logic                                 contexts_expected;
  logic         [   CONTEXTS_WIDTH-1:0] contexts_expected_value;
  logic                                 state_inject_access;
  logic                                 state_inject_refused;
  logic                                 state_inject_accepted;
  logic         [        POS_WIDTH-1:0] state_inject_index;
  logic         [    CONTEXT_WIDTH-1:0] state_inject_context;
  logic                                 state_inject_bundle;
  logic                                 inject_expected;
  logic         [       WORD_WIDTH-1:0] inject_expected_word;

  // Bus view of TRACK_BOUND and of the limit field of the one-read map word
  logic                                 bound_access;
  logic                                 bound_refused;
  logic                                 bound_accepted;
  logic                                 bound_expected;
  logic         [      BOUND_WIDTH-1:0] bound_expected_value;
  logic         [   APB_ADDR_WIDTH-1:0] profile_offset;
  logic                                 map1_staging_write;

  // Store word named by the pins in the cycle before
  logic         [   APB_ADDR_WIDTH-1:0] paddr_q;
  int unsigned                          named_offset;
  int unsigned                          named_slot;
  int unsigned                          named_region;
  int unsigned                          named_word;
  logic                                 named_hit;
  stored_word_t                         named_word_value;

  assign apb_done = psel && penable && pready;
  assign abort_accepted = apb_done && pwrite && paddr == REG_ABORT && !pslverr;
  assign commit_accepted = apb_done && pwrite && paddr == REG_COMMIT && !pslverr;
  assign commit_slot = pwdata[SLOT_WIDTH-1:0];
  assign apb_payload = {paddr, pwrite, pwdata, pstrb};

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < STRB_WIDTH; byte_index++) begin
      written_bytes[byte_index*8+:8] = pstrb[byte_index] ? pwdata[byte_index*8+:8] : 8'h00;
    end
  end

  assign limit_access = apb_done && pwrite && paddr == REG_RESTART_LIMIT;
  assign limit_refused = pstrb[0] && (written_bytes >> RESTART_WIDTH) != '0;
  assign limit_accepted = limit_access && !pslverr && pstrb[0];

  assign contexts_access = apb_done && pwrite && paddr == REG_CONTEXTS;
  assign contexts_refused = pstrb[0] && ((written_bytes >> CONTEXTS_WIDTH) != '0 ||
      32'(pwdata[CONTEXTS_WIDTH-1:0]) < 2);
  assign contexts_accepted = contexts_access && !pslverr && pstrb[0];

  assign state_inject_access = apb_done && pwrite && paddr == REG_STATE_INJECT;
  assign state_inject_index = pwdata[INJECT_INDEX_LSB+:POS_WIDTH];
  assign state_inject_context = pwdata[INJECT_CONTEXT_LSB+:CONTEXT_WIDTH];
  assign state_inject_bundle = pwdata[INJECT_STORE_LSB+:STORE_WIDTH] == STORE_BUNDLE;
  assign state_inject_refused = pstrb != '1 || (pwdata & ~INJECT_WRITABLE_MASK) != '0 ||
      32'(state_inject_index) >= (state_inject_bundle ? MAX_Q + 1 : MAX_N) ||
      32'(state_inject_context) >= CONTEXT_COUNT;
  assign state_inject_accepted = state_inject_access && !pslverr;

  assign bound_access = apb_done && pwrite && paddr == REG_TRACK_BOUND;
  assign bound_refused = pstrb[0] && (written_bytes >> BOUND_WIDTH) != '0;
  assign bound_accepted = bound_access && !pslverr && pstrb[0];

  assign profile_offset = paddr - REG_PROFILE_BASE;
  assign map1_staging_write = apb_done && pwrite &&
      32'(profile_offset) < SLOT_COUNT * PROFILE_SLOT_STRIDE &&
      32'(profile_offset) % PROFILE_SLOT_STRIDE == PROFILE_STAGING_OFFSET + 4 * PROFILE_MAP1_WORD;

  always_ff @(posedge clk) begin
    paddr_q <= paddr;
  end

  always_comb begin
    named_offset = 32'(paddr_q - REG_PROFILE_BASE);
    named_slot = named_offset / PROFILE_SLOT_STRIDE;
    named_region = named_offset % PROFILE_SLOT_STRIDE / 16;
    named_word = named_offset % 16 / 4;
    named_hit = named_offset < SLOT_COUNT * PROFILE_SLOT_STRIDE && named_offset % 4 == 0 &&
        named_region < 3;
    named_word_value = '0;
    if (named_hit) begin
      named_word_value = named_region == 0 ? staging[named_slot][named_word] :
          banks[named_slot][named_region-1][named_word];
    end
  end

  // A reset released at a clock edge already reads high when that edge's attempts are judged,
  // and $past looks one cycle further back. We check a cycle only when it and the one before it
  // were out of reset.
  always_ff @(posedge clk) begin
    reset_history <= {reset_history[0], rst_n};
  end

  assign settled = rst_n && reset_history == 2'b11;

  // Failures are counted for the testbench's verdict
  function automatic void fail(input string name);
    failures++;
    $error("acf_regs_chk: %s", name);
  endfunction

  // Abort expected from the bus
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_expected <= 1'b0;
    end else begin
      abort_expected <= abort_accepted;
    end
    abort_expected_tag <= pwdata[TAG_WIDTH-1:0];
  end

  always_ff @(posedge clk) begin
    profile_req_q <= profile_req_valid;
  end

  // Restart limit, context count and injection expected from the bus
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_expected    <= 1'b0;
      contexts_expected <= 1'b0;
      inject_expected   <= 1'b0;
      bound_expected    <= 1'b0;
    end else begin
      limit_expected    <= limit_accepted;
      contexts_expected <= contexts_accepted;
      inject_expected   <= state_inject_accepted;
      bound_expected    <= bound_accepted;
    end
    limit_expected_value    <= pwdata[RESTART_WIDTH-1:0];
    contexts_expected_value <= pwdata[CONTEXTS_WIDTH-1:0];
    inject_expected_word    <= pwdata;
    bound_expected_value    <= pwdata[BOUND_WIDTH-1:0];
  end

  // Commits accepted on the bus and not yet seen as a flip
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admission_bank_q <= '0;
      commit_requested <= '0;
    end else begin
      admission_bank_q <= admission_bank;
      for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
        if (commit_accepted && commit_slot == SLOT_WIDTH'(slot)) begin
          commit_requested[slot] <= 1'b1;
        end else if (admission_bank[slot] != admission_bank_q[slot]) begin
          commit_requested[slot] <= 1'b0;
        end
      end
    end
  end

  // APB
  apb_quiet_in_reset_a :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr)
  else fail("apb_quiet_in_reset_a");

  apb_ready_in_access_a :
  assert property (@(posedge clk) disable iff (!settled) pready |-> psel && penable)
  else fail("apb_ready_in_access_a");

  apb_error_with_ready_a :
  assert property (@(posedge clk) disable iff (!settled) pslverr |-> pready)
  else fail("apb_error_with_ready_a");

  apb_setup_first_a :
  assert property (@(posedge clk) disable iff (!settled) psel && penable |-> $past(psel))
  else fail("apb_setup_first_a");

  apb_payload_stable_a :
  assert property (@(posedge clk) disable iff (!settled) psel && penable |-> $stable(apb_payload))
  else fail("apb_payload_stable_a");

  apb_wait_held_a :
  assert property (@(posedge clk) disable iff (!settled)
    psel && penable && !pready |=> psel && penable)
  else fail("apb_wait_held_a");

  // Abort
  abort_single_pulse_a :
  assert property (@(posedge clk) disable iff (!settled) abort_valid |=> !abort_valid)
  else fail("abort_single_pulse_a");

  abort_after_write_a :
  assert property (@(posedge clk) disable iff (!settled)
    abort_valid |-> abort_expected && abort_tag == abort_expected_tag)
  else fail("abort_after_write_a");

  abort_fires_a :
  assert property (@(posedge clk) disable iff (!settled) abort_accepted |=> abort_valid)
  else fail("abort_fires_a");

  // Restart limit
  limit_reset_value_a :
  assert property (@(posedge clk) rst_n && !reset_history[0] |-> restart_limit == RESTART_LIMIT_RESET)
  else fail("limit_reset_value_a");

  limit_refusal_a :
  assert property (@(posedge clk) disable iff (!settled) limit_access |-> pslverr == limit_refused)
  else fail("limit_refusal_a");

  limit_written_a :
  assert property (@(posedge clk) disable iff (!settled)
    limit_expected |-> restart_limit == limit_expected_value)
  else fail("limit_written_a");

  limit_held_a :
  assert property (@(posedge clk) disable iff (!settled) !limit_expected |-> $stable(restart_limit))
  else fail("limit_held_a");

  // Context count. Only 2 and 3 are legal values, so the field never holds 0 or 1 out of reset.
  contexts_reset_value_a :
  assert property (@(posedge clk) rst_n && !reset_history[0] |-> contexts == CONTEXTS_RESET)
  else fail("contexts_reset_value_a");

  contexts_legal_a :
  assert property (@(posedge clk) disable iff (!rst_n) contexts == 2'd2 || contexts == 2'd3)
  else fail("contexts_legal_a");

  contexts_refusal_a :
  assert property (@(posedge clk) disable iff (!settled) contexts_access |-> pslverr == contexts_refused)
  else fail("contexts_refusal_a");

  contexts_written_a :
  assert property (@(posedge clk) disable iff (!settled)
    contexts_expected |-> contexts == contexts_expected_value)
  else fail("contexts_written_a");

  contexts_held_a :
  assert property (@(posedge clk) disable iff (!settled) !contexts_expected |-> $stable(contexts))
  else fail("contexts_held_a");

  // Tracking bound. The output unit clamps the offsets with the written value in the access cycle,
  // so the write pulse must carry exactly an accepted bus write, whose 32-bit value is at most 127.
  bound_reset_value_a :
  assert property (@(posedge clk) rst_n && !reset_history[0] |-> track.bound == BOUND_RESET)
  else fail("bound_reset_value_a");

  bound_refusal_a :
  assert property (@(posedge clk) disable iff (!settled) bound_access |-> pslverr == bound_refused)
  else fail("bound_refusal_a");

  bound_write_accepted_a :
  assert property (@(posedge clk) disable iff (!settled) track.bound_write == bound_accepted)
  else fail("bound_write_accepted_a");

  bound_write_value_a :
  assert property (@(posedge clk) disable iff (!settled)
    track.bound_write |-> track.bound_value == pwdata[BOUND_WIDTH-1:0] &&
        (written_bytes >> BOUND_WIDTH) == '0)
  else fail("bound_write_value_a");

  bound_quiet_in_reset_a :
  assert property (@(posedge clk) !rst_n |-> !track.bound_write)
  else fail("bound_quiet_in_reset_a");

  bound_written_a :
  assert property (@(posedge clk) disable iff (!settled)
    bound_expected |-> track.bound == bound_expected_value)
  else fail("bound_written_a");

  bound_held_a :
  assert property (@(posedge clk) disable iff (!settled) !bound_expected |-> $stable(track.bound))
  else fail("bound_held_a");

  // The limit field of a map word written whole must stay below 1024
  map1_limit_refused_a :
  assert property (@(posedge clk) disable iff (!settled)
    map1_staging_write && pstrb[3:2] == 2'b11 &&
        32'(pwdata[MAP1_LIMIT_LSB+:LIMIT_FIELD_WIDTH]) >= (1 << LIMIT_WIDTH) |-> pslverr)
  else fail("map1_limit_refused_a");

  // State parity injection
  inject_refusal_a :
  assert property (@(posedge clk) disable iff (!settled)
    state_inject_access |-> pslverr == state_inject_refused)
  else fail("inject_refusal_a");

  inject_single_pulse_a :
  assert property (@(posedge clk) disable iff (!settled) inject_valid |=> !inject_valid)
  else fail("inject_single_pulse_a");

  inject_after_write_a :
  assert property (@(posedge clk) disable iff (!settled) inject_valid == inject_expected)
  else fail("inject_after_write_a");

  inject_fields_a :
  assert property (@(posedge clk) disable iff (!settled)
    inject_valid |->
      inject_index == inject_expected_word[INJECT_INDEX_LSB+:POS_WIDTH] &&
      inject_state_store == store_e'(inject_expected_word[INJECT_STORE_LSB+:STORE_WIDTH]) &&
      inject_context == inject_expected_word[INJECT_CONTEXT_LSB+:CONTEXT_WIDTH] &&
      inject_at_once == !inject_expected_word[INJECT_MODE_BIT])
  else fail("inject_fields_a");

  // The profile word that an access phase reads and merges is the store word its setup phase named,
  // as the store holds it now. This holds from the first cycle after reset on.
  profile_word_addressed_a :
  assert property (@(posedge clk) disable iff (!rst_n) named_hit |-> addressed == named_word_value)
  else fail("profile_word_addressed_a");

  // Profile read port
  profile_rsp_next_a :
  assert property (@(posedge clk) disable iff (!settled) profile_req_valid |=> profile_rsp_valid)
  else fail("profile_rsp_next_a");

  profile_rsp_requested_a :
  assert property (@(posedge clk) disable iff (!settled) profile_rsp_valid |-> profile_req_q)
  else fail("profile_rsp_requested_a");

  for (genvar slot = 0; slot < SLOT_COUNT; slot++) begin : g_slot
    localparam logic [SLOT_WIDTH-1:0] SLOT_ID = SLOT_WIDTH'(slot);
    logic other_drained;
    assign other_drained = live[slot][!admission_bank[slot]] == '0;

    logic flipped;
    assign flipped = admission_bank[slot] != admission_bank_q[slot];

    // Commit and drain. A bank may flip only when the bank it turns to had no live job in the cycle
    // before. We check that on values read inside a clocked block, because one simulator samples the
    // drain flag after the flip when the rule is a concurrent assertion.
    logic drained_before;

    always_ff @(posedge clk) begin
      drained_before <= other_drained;
    end

    always @(posedge clk) begin
      if (settled && flipped && !drained_before) begin
        fail($sformatf("flip_only_when_drained_a slot %0d", slot));
      end
    end

    flip_requested_a :
    assert property (@(posedge clk) disable iff (!settled)
      flipped |-> commit_requested[slot] && !commit_pending[slot])
    else fail($sformatf("flip_requested_a slot %0d", slot));

    hold_means_pending_a :
    assert property (@(posedge clk) disable iff (!settled)
      commit_pending[slot] |-> commit_requested[slot])
    else fail($sformatf("hold_means_pending_a slot %0d", slot));

    drained_flips_a :
    assert property (@(posedge clk) disable iff (!settled)
      commit_pending[slot] && other_drained |=> flipped)
    else fail($sformatf("drained_flips_a slot %0d", slot));

    commit_at_once_a :
    assert property (@(posedge clk) disable iff (!settled)
      commit_accepted && commit_slot == SLOT_ID && other_drained
      |=> flipped && !commit_pending[slot])
    else fail($sformatf("commit_at_once_a slot %0d", slot));

    commit_waits_a :
    assert property (@(posedge clk) disable iff (!settled)
      commit_accepted && commit_slot == SLOT_ID && !other_drained
      |=> commit_pending[slot] && !flipped)
    else fail($sformatf("commit_waits_a slot %0d", slot));

    commit_refused_while_pending_a :
    assert property (@(posedge clk) disable iff (!settled)
      apb_done && pwrite && paddr == REG_COMMIT && commit_slot == SLOT_ID && commit_pending[slot]
      |-> pslverr)
    else fail($sformatf("commit_refused_while_pending_a slot %0d", slot));

    for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank
      logic increment;
      logic decrement;
      assign increment = admit_valid && admit_slot == SLOT_ID && admission_bank[slot] == bank[0];
      assign decrement = release_valid && release_slot == SLOT_ID && release_bank == bank[0];

      // Live counters
      live_no_underflow_a :
      assert property (@(posedge clk) disable iff (!settled)
        decrement && !increment |-> live[slot][bank] != '0)
      else fail($sformatf("live_no_underflow_a slot %0d bank %0d", slot, bank));

      live_no_overflow_a :
      assert property (@(posedge clk) disable iff (!settled)
        increment && !decrement |-> live[slot][bank] < LIVE_COUNT_WIDTH'(LIVE_LIMIT))
      else fail($sformatf("live_no_overflow_a slot %0d bank %0d", slot, bank));

      live_within_limit_a :
      assert property (@(posedge clk) disable iff (!settled)
        live[slot][bank] <= LIVE_COUNT_WIDTH'(LIVE_LIMIT))
      else fail($sformatf("live_within_limit_a slot %0d bank %0d", slot, bank));

      logic held_q;
      always_ff @(posedge clk) begin
        held_q <= live[slot][bank] != '0 || increment;
      end

      // Parity injection may flip a stored parity bit, the data stays. The previous cycle is kept
      // by hand here because Verilator mixes up $stable between generated instances.
      for (genvar word = 0; word < PROFILE_WORDS; word++) begin : g_word
        logic [WORD_WIDTH-1:0] data;
        logic [WORD_WIDTH-1:0] data_q;
        assign data = banks[slot][bank][word].data;
        always_ff @(posedge clk) begin
          data_q <= data;
        end

        bank_held_while_live_a :
        assert property (@(posedge clk) disable iff (!settled) held_q |-> data == data_q)
        else fail($sformatf("bank_held_while_live_a slot %0d bank %0d word %0d", slot, bank, word));
      end
    end
  end

  // Live counts against admissions and releases, the hold against the commits seen on the bus,
  // and the bank bound by a job admitted in the cycle of a commit
  live_counts_t shadow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
        for (int unsigned bank = 0; bank < BANK_COUNT; bank++) begin
          shadow[slot][bank] <= shadow[slot][bank] +
              LIVE_COUNT_WIDTH'(admit_valid && admit_slot == SLOT_WIDTH'(slot) &&
                                admission_bank[slot] == bank[0]) -
              LIVE_COUNT_WIDTH'(release_valid && release_slot == SLOT_WIDTH'(slot) &&
                                release_bank == bank[0]);
        end
      end
    end
  end

  live_shadow_a :
  assert property (@(posedge clk) disable iff (!settled) live == shadow)
  else fail("live_shadow_a");

  for (genvar slot = 0; slot < SLOT_COUNT; slot++) begin : g_hold
    localparam logic [SLOT_WIDTH-1:0] SLOT_ID = SLOT_WIDTH'(slot);
    logic other_drained;
    logic flipped;
    assign other_drained = live[slot][!admission_bank[slot]] == '0;
    assign flipped = admission_bank[slot] != admission_bank_q[slot];

    hold_while_requested_a :
    assert property (@(posedge clk) disable iff (!settled)
      commit_requested[slot] && !flipped |-> commit_pending[slot])
    else fail($sformatf("hold_while_requested_a slot %0d", slot));

    hold_released_a :
    assert property (@(posedge clk) disable iff (!settled)
      commit_pending[slot] && other_drained |=> !commit_pending[slot])
    else fail($sformatf("hold_released_a slot %0d", slot));

    commit_binds_old_a :
    assert property (@(posedge clk) disable iff (!settled)
      commit_accepted && commit_slot == SLOT_ID && other_drained && admit_valid &&
          admit_slot == SLOT_ID |=> flipped && live[slot][admission_bank_q[slot]] != '0)
    else fail($sformatf("commit_binds_old_a slot %0d", slot));
  end

endmodule

bind acf_regs acf_regs_chk u_chk (.*);

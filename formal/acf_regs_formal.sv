// Formal harness of the register file's commit and drain control
//
// An APB master, job tracking and the output unit are free inputs held to their rules. Job
// tracking admits into the admission bank the unit shows, never into a held slot, and releases only
// jobs it holds, which we count per slot and bank in a shadow. Commits are seen on the APB pins.
// Every profile write carries the (63,45) code. We check the drain rules against the shadow, so the
// live counters themselves are checked too. RESTART_LIMIT, CONTEXTS, TRACK_BOUND, STATE_INJECT and
// the limit field of the one-read map word are checked from the bus as well.
module acf_regs_formal
  import acf_pkg::*;
  import acf_regs_pkg::*;
(
    input logic clk,
    input logic reset_request,

    // APB4
    input logic [APB_ADDR_WIDTH-1:0] paddr,
    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic [    WORD_WIDTH-1:0] pwdata,
    input logic [    STRB_WIDTH-1:0] pstrb,
    input logic [               2:0] pprot,

    // Job tracking
    input logic                  admit_valid,
    input logic [SLOT_WIDTH-1:0] admit_slot,
    input logic                  release_valid,
    input logic [SLOT_WIDTH-1:0] release_slot,
    input logic                  release_bank,
    input logic                  profile_req_valid,
    input logic [SLOT_WIDTH-1:0] profile_req_slot,
    input logic                  profile_req_bank,

    // Output unit and ingress
    input logic [WORD_WIDTH-1:0] stat_rdata,
    input logic                  stat_error,
    input logic                  drop
);

  localparam int unsigned LIVE_LIMIT = PENDING_DEPTH + FLIGHT_COUNT;
  localparam int unsigned PROFILE_SLOT_LSB = $clog2(PROFILE_SLOT_STRIDE);
  localparam logic [APB_ADDR_WIDTH-1:0] PROFILE_SPAN =
      APB_ADDR_WIDTH'(SLOT_COUNT * PROFILE_SLOT_STRIDE);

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
  acf_pass_if pass ();
  acf_stat_if stat ();
  acf_inject_if inject ();
  acf_track_if track ();

  logic                  pready;
  logic [WORD_WIDTH-1:0] prdata;
  logic                  pslverr;

  acf_regs u_regs (
      .clk     (clk),
      .rst_n   (rst_n),
      .paddr   (paddr),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .pready  (pready),
      .prdata  (prdata),
      .pslverr (pslverr),
      .admit   (admit),
      .profile (profile),
      .abort   (abort),
      .pass_mon(pass),
      .stat    (stat),
      .inject  (inject),
      .track   (track)
  );

  assign admit.admit_valid = rst_n && admit_valid;
  assign admit.admit_slot = admit_slot;
  assign admit.release_valid = rst_n && release_valid;
  assign admit.release_slot = release_slot;
  assign admit.release_bank = release_bank;
  assign admit.pending_count = '0;
  assign admit.flight_count = '0;
  assign profile.req_valid = rst_n && profile_req_valid;
  assign profile.req_slot = profile_req_slot;
  assign profile.req_bank = profile_req_bank;
  assign stat.rdata = stat_rdata;
  assign stat.error = stat_error;
  assign pass.drop = rst_n && drop;

  logic [SLOT_COUNT-1:0] admission_bank;
  logic [SLOT_COUNT-1:0] slot_hold;

  assign admission_bank = admit.admission_bank;
  assign slot_hold = admit.slot_hold;

  // APB transfers seen on the pins
  logic apb_running;
  logic apb_setup_previous;
  logic apb_wait_previous;
  typedef struct packed {
    logic [APB_ADDR_WIDTH-1:0] addr;
    logic                      write;
    logic [WORD_WIDTH-1:0]     wdata;
    logic [STRB_WIDTH-1:0]     strb;
  } apb_payload_t;

  apb_payload_t apb_payload;
  apb_payload_t apb_payload_previous;
  logic apb_done;
  logic commit_accepted;
  logic [SLOT_WIDTH-1:0] commit_slot;
  logic [APB_ADDR_WIDTH-1:0] profile_offset;
  logic staging_cfg_write;

  assign apb_payload = {paddr, pwrite, pwdata, pstrb};
  assign apb_done = rst_n && psel && penable && pready;
  assign commit_accepted = apb_done && pwrite && paddr == REG_COMMIT && !pslverr;
  assign commit_slot = pwdata[SLOT_WIDTH-1:0];
  assign profile_offset = paddr - REG_PROFILE_BASE;
  assign staging_cfg_write = psel && pwrite && pstrb[0] && profile_offset < PROFILE_SPAN &&
      profile_offset[PROFILE_SLOT_LSB-1:0] == '0;

  always_ff @(posedge clk) begin
    apb_running <= rst_n;
    apb_setup_previous <= rst_n && psel && !penable;
    apb_wait_previous <= rst_n && psel && penable && !pready;
    apb_payload_previous <= apb_payload;
  end

  // Live jobs per slot and bank, and commits not yet carried out
  logic [SLOT_COUNT-1:0][BANK_COUNT-1:0][LIVE_COUNT_WIDTH-1:0] shadow;
  logic live_bounded;
  logic [SLOT_COUNT-1:0] admission_bank_previous;
  logic [SLOT_COUNT-1:0] flipped;
  logic [SLOT_COUNT-1:0] commit_asked;
  logic [SLOT_COUNT-1:0] commit_outstanding;
  logic [SLOT_COUNT-1:0] other_drained;
  logic [SLOT_COUNT-1:0] drained_previous;
  logic [SLOT_COUNT-1:0] waiting_drained_previous;
  logic [SLOT_COUNT-1:0] commit_admit_previous;
  logic [SLOT_COUNT-1:0] bound_previous;

  always_comb begin
    live_bounded = 1'b1;
    for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
      for (int unsigned bank = 0; bank < BANK_COUNT; bank++) begin
        live_bounded = live_bounded && shadow[slot][bank] <= LIVE_COUNT_WIDTH'(LIVE_LIMIT);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
        for (int unsigned bank = 0; bank < BANK_COUNT; bank++) begin
          shadow[slot][bank] <= shadow[slot][bank] +
              LIVE_COUNT_WIDTH'(admit.admit_valid && admit_slot == SLOT_WIDTH'(slot) &&
                                admission_bank[slot] == bank[0]) -
              LIVE_COUNT_WIDTH'(admit.release_valid && release_slot == SLOT_WIDTH'(slot) &&
                                release_bank == bank[0]);
        end
      end
    end
  end

  assign flipped = admission_bank ^ admission_bank_previous;
  assign commit_outstanding = commit_asked & ~flipped;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
      other_drained[slot] = shadow[slot][!admission_bank[slot]] == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admission_bank_previous <= '0;
      commit_asked <= '0;
      drained_previous <= '0;
      waiting_drained_previous <= '0;
      commit_admit_previous <= '0;
    end else begin
      admission_bank_previous <= admission_bank;
      drained_previous <= other_drained;
      waiting_drained_previous <= commit_outstanding & other_drained;
      for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
        commit_asked[slot] <= commit_outstanding[slot] ||
            (commit_accepted && commit_slot == SLOT_WIDTH'(slot));
        commit_admit_previous[slot] <= commit_accepted && commit_slot == SLOT_WIDTH'(slot) &&
            !commit_outstanding[slot] && other_drained[slot] && admit.admit_valid &&
            admit_slot == SLOT_WIDTH'(slot);
      end
    end
    bound_previous <= admission_bank;
  end

  // Environment rules
  always_comb begin
    if (rst_n) begin
      // APB master
      if (penable) begin
        assume (psel);
      end
      if (psel && penable) begin
        assume (apb_setup_previous || apb_wait_previous);
        assume (apb_payload == apb_payload_previous);
      end
      if (apb_setup_previous || apb_wait_previous) begin
        assume (psel && penable);
      end
      if (staging_cfg_write) begin
        assume (pwdata[CFG_CODE_LSB+:CODE_WIDTH] == CODE_WIDTH'(CODE_63_45));
      end

      // Job tracking
      if (admit_valid) begin
        assume (!slot_hold[admit_slot]);
        assume (shadow[admit_slot][admission_bank[admit_slot]] < LIVE_COUNT_WIDTH'(LIVE_LIMIT));
      end
      if (release_valid) begin
        assume (shadow[release_slot][release_bank] != '0);
      end
    end
  end

  // Live counts equal admissions minus releases, and stay within the jobs the queues can hold
  a_live_count :
  assert property (@(posedge clk) !rst_n || u_regs.live == shadow);
  a_live_bound :
  assert property (@(posedge clk) !rst_n || live_bounded);

  // The request registers of the APB port follow the pins
  apb_payload_t request;

  assign request = {
    u_regs.request_addr, u_regs.request_write, u_regs.request_wdata, u_regs.request_strb
  };

  a_apb_request :
  assert property (@(posedge clk) !rst_n || request == apb_payload_previous);
  a_apb_wait :
  assert property (@(posedge clk) !rst_n || !u_regs.u_apb.stat_wait_q || apb_wait_previous);

  for (genvar slot = 0; slot < SLOT_COUNT; slot++) begin : g_slot
    // A flip needs a commit and a drained other bank
    a_flip_drained :
    assert property (@(posedge clk) !rst_n || !flipped[slot] || drained_previous[slot]);
    a_flip_asked :
    assert property (@(posedge clk) !rst_n || !flipped[slot] || commit_asked[slot]);

    // A pending commit holds the slot, and the hold ends in the cycle after the drain
    a_hold_pending :
    assert property (@(posedge clk) !rst_n || slot_hold[slot] == commit_outstanding[slot]);
    a_hold_released :
    assert property (@(posedge clk) !rst_n || !waiting_drained_previous[slot] ||
        (flipped[slot] && !slot_hold[slot]));

    // A job admitted with the commit binds the old bank, and that bank stays live
    a_commit_binds_old :
    assert property (@(posedge clk) !rst_n || !commit_admit_previous[slot] ||
        (flipped[slot] && shadow[slot][bound_previous[slot]] != '0));

    // Bank words stay put while the bank has live jobs or takes one
    for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank
      logic held_previous;
      logic [PROFILE_WORDS-1:0][WORD_WIDTH-1:0] words;
      logic [PROFILE_WORDS-1:0][WORD_WIDTH-1:0] words_previous;

      always_comb begin
        for (int unsigned word = 0; word < PROFILE_WORDS; word++) begin
          words[word] = u_regs.banks[slot][bank][word].data;
        end
      end

      always_ff @(posedge clk) begin
        held_previous <= rst_n && (shadow[slot][bank] != '0 ||
            (admit.admit_valid && admit_slot == SLOT_WIDTH'(slot) &&
             admission_bank[slot] == bank[0]));
        words_previous <= words;
      end

      a_bank_stable :
      assert property (@(posedge clk) !rst_n || !held_previous || words == words_previous);
    end
  end

  // Restart limit, context count and state injection, all taken from the bus
  logic limit_accepted;
  logic contexts_write;
  logic contexts_valid;
  logic contexts_accepted;
  logic [CONTEXTS_WIDTH-1:0] contexts_shadow;
  logic inject_accepted;
  logic inject_accepted_previous;
  logic [WORD_WIDTH-1:0] inject_data_previous;
  logic [RESTART_WIDTH-1:0] limit_shadow;
  logic inject_in_range;

  assign limit_accepted = apb_done && pwrite && paddr == REG_RESTART_LIMIT && pstrb[0] && !pslverr;
  assign inject_accepted = apb_done && pwrite && paddr == REG_STATE_INJECT && !pslverr;
  assign contexts_write = apb_done && pwrite && paddr == REG_CONTEXTS && pstrb[0];
  assign contexts_valid = pwdata[CONTEXTS_WIDTH-1:0] >= CONTEXTS_MIN &&
      (pwdata & {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, 8'hFF} &
       ~WORD_WIDTH'((1 << CONTEXTS_WIDTH) - 1)) == '0;
  assign contexts_accepted = contexts_write && contexts_valid;
  assign inject_in_range = inject.store == STORE_BUNDLE ? inject.index <= POS_WIDTH'(MAX_Q) :
      inject.index < POS_WIDTH'(MAX_N);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_shadow <= RESTART_LIMIT_RESET;
      contexts_shadow <= CONTEXTS_RESET;
      inject_accepted_previous <= 1'b0;
    end else begin
      if (limit_accepted) begin
        limit_shadow <= pwdata[RESTART_WIDTH-1:0];
      end
      if (contexts_accepted) begin
        contexts_shadow <= pwdata[CONTEXTS_WIDTH-1:0];
      end
      inject_accepted_previous <= inject_accepted;
    end
    inject_data_previous <= pwdata;
  end

  a_limit_register :
  assert property (@(posedge clk) !rst_n || admit.restart_limit == limit_shadow);
  a_contexts_register :
  assert property (@(posedge clk) !rst_n || (admit.contexts == contexts_shadow &&
      admit.contexts >= CONTEXTS_MIN && 32'(admit.contexts) <= CONTEXT_COUNT));
  a_contexts_refused :
  assert property (@(posedge clk) !rst_n || !contexts_write || pslverr == !contexts_valid);
  a_inject_pulse :
  assert property (@(posedge clk) !rst_n || inject.valid == inject_accepted_previous);
  a_inject_fields :
  assert property (@(posedge clk) !rst_n || !inject.valid || (inject_in_range &&
      inject.at_once == !inject_data_previous[INJECT_MODE_BIT] &&
      32'(inject.context_id) < CONTEXT_COUNT &&
      inject.context_id == inject_data_previous[INJECT_CONTEXT_LSB+:CONTEXT_WIDTH] &&
      inject.store == store_e'(inject_data_previous[INJECT_STORE_LSB+:STORE_WIDTH]) &&
      inject.index == inject_data_previous[INJECT_INDEX_LSB+:POS_WIDTH]));

  // Tracking bound: byte 0 carries the field, and a reserved bit in any written byte is refused.
  // The output unit sees an accepted write in its access cycle.
  logic bound_access;
  logic bound_refused;
  logic bound_accepted;
  logic [BOUND_WIDTH-1:0] bound_shadow;
  logic [WORD_WIDTH-1:0] written_bytes;

  assign written_bytes  = pwdata & {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign bound_access   = apb_done && pwrite && paddr == REG_TRACK_BOUND;
  assign bound_refused  = pstrb[0] && (written_bytes >> BOUND_WIDTH) != '0;
  assign bound_accepted = bound_access && pstrb[0] && !bound_refused;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bound_shadow <= BOUND_RESET;
    end else if (bound_accepted) begin
      bound_shadow <= pwdata[BOUND_WIDTH-1:0];
    end
  end

  a_bound_register :
  assert property (@(posedge clk) !rst_n || track.bound == bound_shadow);
  a_bound_refused :
  assert property (@(posedge clk) !rst_n || !bound_access || pslverr == bound_refused);
  a_bound_write :
  assert property (@(posedge clk) !rst_n || (track.bound_write == bound_accepted &&
      (!track.bound_write || track.bound_value == pwdata[BOUND_WIDTH-1:0])));

  // A staging write of the one-read map word whose limit field reaches 1024 is refused
  logic map1_staging_write;

  assign map1_staging_write = apb_done && pwrite && profile_offset < PROFILE_SPAN &&
      profile_offset[PROFILE_SLOT_LSB-1:0] == PROFILE_SLOT_LSB'(4);

  a_map1_limit_refused :
  assert property (@(posedge clk) !rst_n || !map1_staging_write || pstrb[3:2] != 2'b11 ||
      32'(pwdata[MAP1_LIMIT_LSB+:LIMIT_FIELD_WIDTH]) < (1 << LIMIT_WIDTH) || pslverr);

  // Reachability of the cases above
  c_inject_bundle :
  cover property (@(posedge clk) rst_n && inject.valid && inject.store == STORE_BUNDLE &&
      !inject.at_once);
  c_restart_limit :
  cover property (@(posedge clk) rst_n && admit.restart_limit == RESTART_WIDTH'(3));
  c_contexts_two :
  cover property (@(posedge clk) rst_n && admit.contexts == CONTEXTS_MIN);
  c_inject_context_two :
  cover property (@(posedge clk) rst_n && inject.valid && inject.context_id == CONTEXT_WIDTH'(2));
  c_bank_copied :
  cover property (@(posedge clk) rst_n && apb_running && g_slot[0].g_bank[1].words !=
      g_slot[0].g_bank[1].words_previous);
  c_commit_binds_old :
  cover property (@(posedge clk) rst_n && commit_admit_previous[1]);
  c_hold_released :
  cover property (@(posedge clk) rst_n && waiting_drained_previous[2]);
  c_bound_written :
  cover property (@(posedge clk) rst_n && track.bound_write && track.bound_value == BOUND_WIDTH'(5));
  c_bound_refused :
  cover property (@(posedge clk) rst_n && bound_access && pslverr);
  c_map1_limit_accepted :
  cover property (@(posedge clk) rst_n && map1_staging_write && !pslverr &&
      pwdata[MAP1_LIMIT_LSB+:LIMIT_FIELD_WIDTH] == LIMIT_FIELD_WIDTH'(1023));

endmodule

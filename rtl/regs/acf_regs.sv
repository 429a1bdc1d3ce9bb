// Register file of the codec, behind an APB4 slave port. It holds the profile slots with their
// commit and drain tracking, the live-job counts, profile and state parity injection, abort by tag,
// the restart limit, the context count, the tracking bound and the drop counter, and it forwards
// 0x400 to 0x7FF to the output unit with one wait state. Local registers answer in the first
// access cycle from the request captured in the setup phase.
module acf_regs
  import acf_pkg::*;
  import acf_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic [APB_ADDR_WIDTH-1:0] paddr,
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [    WORD_WIDTH-1:0] pwdata,
    input  logic [    STRB_WIDTH-1:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [    PROT_WIDTH-1:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      pready,
    output logic [    WORD_WIDTH-1:0] prdata,
    output logic                      pslverr,

    acf_admit_if.regs    admit,
    acf_profile_if.regs  profile,
    acf_abort_if.source  abort,
    acf_pass_if.monitor  pass_mon,
    acf_stat_if.regs     stat,
    acf_inject_if.source inject,
    acf_track_if.regs    track
);

  // Address fields
  localparam int unsigned WORD_ADDR_LSB = $clog2(STRB_WIDTH);
  localparam int unsigned LIVE_RANGE_LSB = WORD_ADDR_LSB + SLOT_WIDTH;
  localparam int unsigned PROFILE_STORE_LSB = WORD_ADDR_LSB + PROFILE_WORD_WIDTH;
  localparam int unsigned PROFILE_SLOT_LSB = $clog2(PROFILE_SLOT_STRIDE);
  localparam int unsigned PROFILE_RANGE = SLOT_COUNT * PROFILE_SLOT_STRIDE;

  // Register fields
  localparam int unsigned STATUS_FLIGHT_LSB = 8;
  localparam int unsigned COMMIT_STATUS_BANK_LSB = 8;
  localparam int unsigned LIVE_BANK_STRIDE = 8;
  localparam int unsigned PARITY_INJECT_SLOT_LSB = 0;
  localparam int unsigned PARITY_INJECT_STORE_LSB = 4;
  localparam int unsigned PARITY_INJECT_WORD_LSB = 8;
  localparam int unsigned DROP_COUNT_WIDTH = 16;
  localparam logic [WORD_WIDTH-1:0] RESTART_LIMIT_MASK = (1 << RESTART_WIDTH) - 1;
  localparam logic [WORD_WIDTH-1:0] CONTEXTS_MASK = (1 << CONTEXTS_WIDTH) - 1;
  localparam logic [WORD_WIDTH-1:0] BOUND_MASK = (1 << BOUND_WIDTH) - 1;
  localparam logic [POS_WIDTH-1:0] RING_SLOTS = POS_WIDTH'(MAX_N);
  localparam logic [POS_WIDTH-1:0] BUNDLE_SLOTS = POS_WIDTH'(MAX_Q + 1);
  localparam logic [PROFILE_WORD_WIDTH-1:0] CFG_WORD = 2'd0;
  localparam logic [PROFILE_WORD_WIDTH-1:0] MAP1_WORD = 2'd1;
  localparam int unsigned MAP3_WORD_ENTRIES = MAP3_ENTRIES / 2;
  localparam stored_profile_t RESET_PROFILE = reset_profile();

  typedef enum logic [3:0] {
    TARGET_NONE,
    TARGET_ID,
    TARGET_STATUS,
    TARGET_ABORT,
    TARGET_COMMIT,
    TARGET_COMMIT_STATUS,
    TARGET_PARITY_INJECT,
    TARGET_DROP_COUNT,
    TARGET_RESTART_LIMIT,
    TARGET_STATE_INJECT,
    TARGET_CONTEXTS,
    TARGET_TRACK_BOUND,
    TARGET_LIVE,
    TARGET_STAGING,
    TARGET_BANK
  } target_e;

  // Interface views
  logic                                    admit_valid;
  logic           [        SLOT_WIDTH-1:0] admit_slot;
  logic                                    release_valid;
  logic           [        SLOT_WIDTH-1:0] release_slot;
  logic                                    release_bank;
  logic                                    profile_req_valid;
  logic                                    profile_rsp_valid;
  logic                                    drop;

  // APB request
  logic                                    local_access;
  logic           [    APB_ADDR_WIDTH-1:0] request_addr;
  logic                                    request_write;
  logic           [        WORD_WIDTH-1:0] request_wdata;
  logic           [        STRB_WIDTH-1:0] request_strb;
  logic           [        WORD_WIDTH-1:0] local_rdata;
  logic                                    local_error;
  logic                                    stat_req;

  // Decoded request
  target_e                                 decode_target;
  int unsigned                             profile_region;
  logic           [    APB_ADDR_WIDTH-1:0] profile_offset;
  logic           [        SLOT_WIDTH-1:0] decode_slot;
  logic           [PROFILE_WORD_WIDTH-1:0] decode_word;
  target_e                                 target;
  logic           [        SLOT_WIDTH-1:0] target_slot;
  logic           [PROFILE_WORD_WIDTH-1:0] target_word;
  logic           [        SLOT_WIDTH-1:0] read_slot;
  logic                                    read_bank;
  stored_word_t                            profile_word_next;
  stored_word_t                            profile_word;
  logic                                    reset_before;
  stored_word_t                            addressed;
  logic                                    write;
  logic                                    strobe_full;
  logic           [        WORD_WIDTH-1:0] merged;
  logic                                    merged_valid;
  logic           [        SLOT_WIDTH-1:0] commit_slot;
  logic           [        SLOT_WIDTH-1:0] inject_slot;
  profile_store_e                          inject_store;
  logic           [PROFILE_WORD_WIDTH-1:0] inject_word;
  logic           [        WORD_WIDTH-1:0] strobe_mask;
  logic                                    limit_error;
  logic                                    contexts_error;
  logic                                    bound_error;
  store_e                                  state_store;
  logic           [         POS_WIDTH-1:0] state_index;
  logic           [     CONTEXT_WIDTH-1:0] state_context;
  logic                                    state_inject_error;

  // Effects of a local access
  logic                                    abort_write;
  logic                                    commit_write;
  logic                                    inject_write;
  logic                                    staging_write;
  logic                                    drop_clear;
  logic                                    limit_write;
  logic                                    contexts_write;
  logic                                    bound_write;
  logic                                    state_inject_write;

  // Commit state and profiles
  logic           [        SLOT_COUNT-1:0] admission_bank;
  logic           [        SLOT_COUNT-1:0] commit_pending;
  logic           [        SLOT_COUNT-1:0] flip;
  live_counts_t                            live;
  staging_store_t                          staging;
  bank_store_t                             banks;

  // Abort and drops
  logic                                    abort_valid;
  logic           [         TAG_WIDTH-1:0] abort_tag;
  logic           [  DROP_COUNT_WIDTH-1:0] drop_count;

  // Restart limit, context count, tracking bound and state parity injection
  logic           [     RESTART_WIDTH-1:0] restart_limit;
  logic           [    CONTEXTS_WIDTH-1:0] contexts;
  logic           [       BOUND_WIDTH-1:0] track_bound;
  logic                                    inject_valid;
  logic                                    inject_at_once;
  logic           [     CONTEXT_WIDTH-1:0] inject_context;
  store_e                                  inject_state_store;
  logic           [         POS_WIDTH-1:0] inject_index;

  assign admit_valid       = admit.admit_valid;
  assign admit_slot        = admit.admit_slot;
  assign release_valid     = admit.release_valid;
  assign release_slot      = admit.release_slot;
  assign release_bank      = admit.release_bank;
  assign profile_req_valid = profile.req_valid;
  assign drop              = pass_mon.drop;

  acf_regs_apb u_apb (
      .clk          (clk),
      .rst_n        (rst_n),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .local_access (local_access),
      .request_addr (request_addr),
      .request_write(request_write),
      .request_wdata(request_wdata),
      .request_strb (request_strb),
      .local_rdata  (local_rdata),
      .local_error  (local_error),
      .stat_req     (stat_req),
      .stat_rdata   (stat.rdata),
      .stat_error   (stat.error)
  );

  // Address decode. It works on the pins and is registered beside the request, so that the access
  // phase starts from a decoded target and the error answer stays short.
  assign profile_offset = paddr - REG_PROFILE_BASE;
  assign profile_region = 32'(profile_offset[PROFILE_SLOT_LSB-1:PROFILE_STORE_LSB]) <<
      PROFILE_STORE_LSB;

  always_comb begin
    decode_target = TARGET_NONE;
    decode_slot   = profile_offset[PROFILE_SLOT_LSB+:SLOT_WIDTH];
    decode_word   = paddr[WORD_ADDR_LSB+:PROFILE_WORD_WIDTH];

    case (paddr)
      REG_ID:            decode_target = TARGET_ID;
      REG_STATUS:        decode_target = TARGET_STATUS;
      REG_ABORT:         decode_target = TARGET_ABORT;
      REG_COMMIT:        decode_target = TARGET_COMMIT;
      REG_COMMIT_STATUS: decode_target = TARGET_COMMIT_STATUS;
      REG_PARITY_INJECT: decode_target = TARGET_PARITY_INJECT;
      REG_DROP_COUNT:    decode_target = TARGET_DROP_COUNT;
      REG_RESTART_LIMIT: decode_target = TARGET_RESTART_LIMIT;
      REG_STATE_INJECT:  decode_target = TARGET_STATE_INJECT;
      REG_CONTEXTS:      decode_target = TARGET_CONTEXTS;
      REG_TRACK_BOUND:   decode_target = TARGET_TRACK_BOUND;
      default:           decode_target = TARGET_NONE;
    endcase

    if (paddr[WORD_ADDR_LSB-1:0] == '0) begin
      if (paddr[APB_ADDR_WIDTH-1:LIVE_RANGE_LSB] ==
          REG_LIVE_BASE[APB_ADDR_WIDTH-1:LIVE_RANGE_LSB]) begin
        decode_target = TARGET_LIVE;
        decode_slot   = paddr[WORD_ADDR_LSB+:SLOT_WIDTH];
      end
      if (32'(profile_offset) < PROFILE_RANGE) begin
        if (profile_region == PROFILE_STAGING_OFFSET) begin
          decode_target = TARGET_STAGING;
        end else if (profile_region == PROFILE_BANK0_OFFSET ||
                     profile_region == PROFILE_BANK1_OFFSET) begin
          decode_target = TARGET_BANK;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    target      <= decode_target;
    target_slot <= decode_slot;
    target_word <= decode_word;
  end

  // Profile word read in the setup phase. The pins name a store word by their slot, region and word
  // bits alone, and we take that word as the store will hold it after this edge, with this cycle's
  // staging write, commit copy, parity injection and reset applied exactly as the store applies
  // them. The access phase then starts its checks from a register, without the wide read mux.
  assign read_slot = profile_offset[PROFILE_SLOT_LSB+:SLOT_WIDTH];
  assign read_bank = profile_region == PROFILE_BANK1_OFFSET;

  always_comb begin
    if (profile_region == PROFILE_STAGING_OFFSET) begin
      profile_word_next = staging[read_slot][decode_word];
      if (staging_write && target_slot == read_slot && target_word == decode_word) begin
        profile_word_next = stored_word(merged);
      end
      if (inject_write && inject_slot == read_slot && inject_word == decode_word &&
          inject_store == STORE_STAGING) begin
        profile_word_next.parity = !staging[read_slot][decode_word].parity;
      end
    end else begin
      profile_word_next = banks[read_slot][read_bank][decode_word];
      if (flip[read_slot] && admission_bank[read_slot] != read_bank) begin
        profile_word_next = staging[read_slot][decode_word];
      end
      if (inject_write && inject_slot == read_slot && inject_word == decode_word &&
          inject_store == (read_bank ? STORE_BANK1 : STORE_BANK0)) begin
        profile_word_next.parity = !profile_word_next.parity;
      end
    end
  end

  // A reset edge loads every store word with the reset profile. We note the reset rather than load
  // the register with it, which would take rst_n through the read mux.
  always_ff @(posedge clk) begin
    profile_word <= profile_word_next;
    reset_before <= !rst_n;
  end

  assign addressed = reset_before ? RESET_PROFILE[target_word] : profile_word;

  // Request fields
  assign write = local_access && request_write;
  assign strobe_full = request_strb == '1;
  assign commit_slot = request_wdata[SLOT_WIDTH-1:0];
  assign inject_slot = request_wdata[PARITY_INJECT_SLOT_LSB+:SLOT_WIDTH];
  assign inject_store = profile_store_e'(request_wdata[PARITY_INJECT_STORE_LSB+:$bits(
      profile_store_e
  )]);
  assign inject_word = request_wdata[PARITY_INJECT_WORD_LSB+:PROFILE_WORD_WIDTH];

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < STRB_WIDTH; byte_index++) begin
      strobe_mask[byte_index*8+:8] = {8{request_strb[byte_index]}};
    end
  end

  // Reserved bits count only in the bytes the write carries. Without pstrb[0] the write changes
  // nothing and is not refused, as for the interrupt registers.
  assign limit_error = request_strb[0] && (request_wdata & strobe_mask & ~RESTART_LIMIT_MASK) != '0;
  assign contexts_error = request_strb[0] && ((request_wdata & strobe_mask & ~CONTEXTS_MASK) != '0 ||
      request_wdata[CONTEXTS_WIDTH-1:0] < CONTEXTS_MIN);
  assign bound_error = request_strb[0] && (request_wdata & strobe_mask & ~BOUND_MASK) != '0;

  // State injection: whole word only, an index inside the largest code's store and an existing
  // context. The channel ring is shared, but its context field is still checked.
  assign state_store = store_e'(request_wdata[INJECT_STORE_LSB+:STORE_WIDTH]);
  assign state_index = request_wdata[INJECT_INDEX_LSB+:POS_WIDTH];
  assign state_context = request_wdata[INJECT_CONTEXT_LSB+:CONTEXT_WIDTH];
  assign state_inject_error = !strobe_full || (request_wdata & ~INJECT_WRITABLE_MASK) != '0 ||
      state_index >= (state_store == STORE_BUNDLE ? BUNDLE_SLOTS : RING_SLOTS) ||
      32'(state_context) >= CONTEXT_COUNT;

  // Profile word access, with strobes merged into the old staging word before the check
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < STRB_WIDTH; byte_index++) begin
      merged[byte_index*8+:8] = request_strb[byte_index] ? request_wdata[byte_index*8+:8] :
          addressed.data[byte_index*8+:8];
    end
    case (target_word)
      CFG_WORD:  merged_valid = cfg_word_valid(merged);
      MAP1_WORD: merged_valid = map1_word_valid(merged);
      default:   merged_valid = map_word_valid(merged, MAP3_WORD_ENTRIES);
    endcase
  end

  // Register behaviour
  always_comb begin
    local_rdata = '0;
    local_error = 1'b0;
    case (target)
      TARGET_ID: begin
        local_rdata = BLOCK_ID;
        local_error = request_write;
      end
      TARGET_STATUS: begin
        local_rdata = WORD_WIDTH'(admit.pending_count) |
            (WORD_WIDTH'(admit.flight_count) << STATUS_FLIGHT_LSB);
        local_error = request_write;
      end
      TARGET_ABORT: local_error = request_write && !strobe_full;
      TARGET_COMMIT: local_error = request_write && (!strobe_full || commit_pending[commit_slot]);
      TARGET_COMMIT_STATUS: begin
        local_rdata = WORD_WIDTH'(commit_pending) |
            (WORD_WIDTH'(admission_bank) << COMMIT_STATUS_BANK_LSB);
        local_error = request_write;
      end
      TARGET_PARITY_INJECT:
      local_error = request_write && (!strobe_full || inject_store == STORE_NONE);
      TARGET_DROP_COUNT: local_rdata = WORD_WIDTH'(drop_count);
      TARGET_RESTART_LIMIT: begin
        local_rdata = WORD_WIDTH'(restart_limit);
        local_error = request_write && limit_error;
      end
      TARGET_STATE_INJECT: local_error = request_write && state_inject_error;
      TARGET_CONTEXTS: begin
        local_rdata = WORD_WIDTH'(contexts);
        local_error = request_write && contexts_error;
      end
      TARGET_TRACK_BOUND: begin
        local_rdata = WORD_WIDTH'(track_bound);
        local_error = request_write && bound_error;
      end
      TARGET_LIVE: begin
        local_rdata = WORD_WIDTH'(live[target_slot][0]) |
            (WORD_WIDTH'(live[target_slot][1]) << LIVE_BANK_STRIDE);
        local_error = request_write;
      end
      TARGET_STAGING: begin
        local_rdata = addressed.data;
        local_error = request_write ? commit_pending[target_slot] || !merged_valid :
            !stored_word_ok(addressed);
      end
      TARGET_BANK: begin
        local_rdata = addressed.data;
        local_error = request_write || !stored_word_ok(addressed);
      end
      default: local_error = 1'b1;
    endcase
  end

  // Each write enable repeats only its own target's error terms, so that a commit or a parity
  // injection does not wait for the profile word check.
  assign abort_write = write && target == TARGET_ABORT && strobe_full;
  assign commit_write = write && target == TARGET_COMMIT && strobe_full &&
      !commit_pending[commit_slot];
  assign inject_write = write && target == TARGET_PARITY_INJECT && strobe_full &&
      inject_store != STORE_NONE;
  assign staging_write = write && target == TARGET_STAGING && !commit_pending[target_slot] &&
      merged_valid;
  assign drop_clear = write && target == TARGET_DROP_COUNT;
  assign limit_write = write && target == TARGET_RESTART_LIMIT && request_strb[0] && !limit_error;
  assign contexts_write = write && target == TARGET_CONTEXTS && request_strb[0] && !contexts_error;
  assign bound_write = write && target == TARGET_TRACK_BOUND && request_strb[0] && !bound_error;
  assign state_inject_write = write && target == TARGET_STATE_INJECT && !state_inject_error;

  // Commit and drain
  acf_regs_commit u_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .admit_valid   (admit_valid),
      .admit_slot    (admit_slot),
      .release_valid (release_valid),
      .release_slot  (release_slot),
      .release_bank  (release_bank),
      .commit_valid  (commit_write),
      .commit_slot   (commit_slot),
      .admission_bank(admission_bank),
      .commit_pending(commit_pending),
      .flip          (flip),
      .live          (live)
  );

  assign admit.admission_bank = admission_bank;
  assign admit.slot_hold      = commit_pending;

  // Profiles
  acf_regs_profile u_profile (
      .clk          (clk),
      .rst_n        (rst_n),
      .staging_write(staging_write),
      .write_slot   (target_slot),
      .write_word   (target_word),
      .write_data   (merged),
      .inject_valid (inject_write),
      .inject_slot  (inject_slot),
      .inject_store (inject_store),
      .inject_word  (inject_word),
      .copy_valid   (flip),
      .copy_bank    (~admission_bank),
      .staging      (staging),
      .banks        (banks),
      .req_valid    (profile_req_valid),
      .req_slot     (profile.req_slot),
      .req_bank     (profile.req_bank),
      .rsp_valid    (profile_rsp_valid),
      .rsp_words    (profile.rsp_words),
      .rsp_parity_ok(profile.rsp_parity_ok)
  );

  assign profile.rsp_valid = profile_rsp_valid;

  // Abort by tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_valid <= 1'b0;
    end else begin
      abort_valid <= abort_write;
    end
  end

  // The write enables leave rst_n out, so registers without reset and the outputs to other units
  // take it back
  always_ff @(posedge clk) begin
    if (rst_n && abort_write) begin
      abort_tag <= request_wdata[TAG_WIDTH-1:0];
    end
  end

  assign abort.valid = abort_valid;
  assign abort.tag   = abort_tag;

  // Restart limit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_limit <= RESTART_LIMIT_RESET;
    end else if (limit_write) begin
      restart_limit <= request_wdata[RESTART_WIDTH-1:0];
    end
  end

  assign admit.restart_limit = restart_limit;

  // Contexts that new bindings may use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contexts <= CONTEXTS_RESET;
    end else if (contexts_write) begin
      contexts <= request_wdata[CONTEXTS_WIDTH-1:0];
    end
  end

  assign admit.contexts = contexts;

  // Tracking bound. The output unit sees a write in its access cycle, so that it clamps the
  // offsets at the same edge as this register takes the new bound.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_bound <= BOUND_RESET;
    end else if (bound_write) begin
      track_bound <= request_wdata[BOUND_WIDTH-1:0];
    end
  end

  assign track.bound       = track_bound;
  assign track.bound_write = rst_n && bound_write;
  assign track.bound_value = request_wdata[BOUND_WIDTH-1:0];

  // State parity injection, a pulse in the cycle after the access like an abort
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_valid <= 1'b0;
    end else begin
      inject_valid <= state_inject_write;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && state_inject_write) begin
      inject_at_once     <= !request_wdata[INJECT_MODE_BIT];
      inject_context     <= state_context;
      inject_state_store <= state_store;
      inject_index       <= state_index;
    end
  end

  assign inject.valid      = inject_valid;
  assign inject.at_once    = inject_at_once;
  assign inject.context_id = inject_context;
  assign inject.store      = inject_state_store;
  assign inject.index      = inject_index;

  // Stray beats, counted with saturation. A clear in the same cycle as a drop wins.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_count <= '0;
    end else if (drop_clear) begin
      drop_count <= '0;
    end else if (drop && drop_count != '1) begin
      drop_count <= drop_count + 1'b1;
    end
  end

  // Output-unit registers and events
  assign stat.req          = stat_req;
  assign stat.write        = request_write;
  assign stat.addr         = request_addr;
  assign stat.wdata        = request_wdata;
  assign stat.strb         = request_strb;
  assign stat.event_commit = |(flip & (commit_pending |{SLOT_COUNT{rst_n}}));
  assign stat.event_drop   = drop;

endmodule

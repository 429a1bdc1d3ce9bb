// Unit testbench for acf_out, with bench models of the memory read ports

// The testbench does its bookkeeping in integers and compares fields of every width through one
// 64-bit check, so width warnings are off in this file.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module acf_out_tb;
  import acf_pkg::*;

  localparam int unsigned REGION_WORDS = FLIGHT_COUNT * MAX_WORDS;
  localparam int unsigned PATH_HARD = 0;
  localparam int unsigned PATH_SOFT = 1;
  localparam int unsigned RANDOM_JOBS = 400;
  localparam int unsigned WATCHDOG_CYCLES = 5000;

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_MANUAL
  } ready_mode_e;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Ports of the units
  logic [WORD_WIDTH-1:0] m_axis_tdata;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic m_axis_tlast;
  logic [OUT_USER_WIDTH-1:0] m_axis_tuser;
  logic cpl_valid;
  logic cpl_ready;
  logic [TAG_WIDTH-1:0] cpl_tag;
  logic [STATUS_WIDTH-1:0] cpl_status;
  logic cpl_retry;
  logic [STAGE_WIDTH-1:0] cpl_stage;
  logic [ITER_WIDTH-1:0] cpl_iterations;
  logic [BIT_COUNT_WIDTH-1:0] cpl_corrected;
  logic [BIT_COUNT_WIDTH-1:0] cpl_up;
  logic [SLOT_WIDTH-1:0] cpl_slot;
  logic cpl_bank;
  logic [RESTART_WIDTH-1:0] cpl_restarts;
  logic irq;
  logic [SLOT_COUNT*READ_OFFSET_WIDTH-1:0] read_offset;

  acf_done_if hard_done ();
  acf_done_if soft_done ();
  acf_abort_if abort ();
  acf_stat_if stat ();
  acf_state_error_if state_error ();
  acf_track_if track ();
  acf_stale_if stale ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) read0_rd ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) hard_rd ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) enc_rd ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) soft_rd ();

  out_tb_memory u_read0_memory (
      .clk  (clk),
      .rst_n(rst_n),
      .port (read0_rd.memory)
  );

  out_tb_memory u_hard_memory (
      .clk  (clk),
      .rst_n(rst_n),
      .port (hard_rd.memory)
  );

  out_tb_memory u_enc_memory (
      .clk  (clk),
      .rst_n(rst_n),
      .port (enc_rd.memory)
  );

  out_tb_memory u_soft_memory (
      .clk  (clk),
      .rst_n(rst_n),
      .port (soft_rd.memory)
  );

  acf_out u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .cpl_valid     (cpl_valid),
      .cpl_ready     (cpl_ready),
      .cpl_tag       (cpl_tag),
      .cpl_status    (cpl_status),
      .cpl_retry     (cpl_retry),
      .cpl_stage     (cpl_stage),
      .cpl_iterations(cpl_iterations),
      .cpl_corrected (cpl_corrected),
      .cpl_up        (cpl_up),
      .cpl_slot      (cpl_slot),
      .cpl_bank      (cpl_bank),
      .cpl_restarts  (cpl_restarts),
      .read_offset   (read_offset),
      .irq           (irq),
      .hard_done     (hard_done.out),
      .soft_done     (soft_done.out),
      .hard_rd       (hard_rd.reader),
      .enc_rd        (enc_rd.reader),
      .read0_rd      (read0_rd.reader),
      .soft_rd       (soft_rd.reader),
      .abort         (abort.sink),
      .stat          (stat.out),
      .state_error   (state_error.out),
      .track         (track.out),
      .stale         (stale.out)
  );

  // Bookkeeping
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned last_progress = 0;

  function automatic void fail(string message);
    errors++;
    $error("[cycle %0d] %s", cycle, message);
  endfunction

  function automatic void expect_equal(string what, logic [63:0] actual, logic [63:0] expected);
    checks++;
    if (actual !== expected) fail($sformatf("%s is 0x%0h, expected 0x%0h", what, actual, expected));
  endfunction

  // Reference memory contents, loaded into the port models before traffic
  logic [WORD_WIDTH-1:0] ref_hard[REGION_WORDS];
  logic [WORD_WIDTH-1:0] ref_enc[REGION_WORDS];
  logic [WORD_WIDTH-1:0] ref_read_buffer[PASS_COUNT][REGION_WORDS];
  logic [WORD_WIDTH-1:0] ref_soft[REGION_WORDS];


  // Stored words, with the bits past the job's last bit cleared on the last beat
  function automatic logic [WORD_WIDTH-1:0] expected_word(done_t rec, int unsigned beat);
    int unsigned address = rec.job * MAX_WORDS + beat;
    int unsigned valid_bits = rec.bit_count - beat * 32;
    logic [WORD_WIDTH-1:0] word;
    case (rec.source)
      SOURCE_HARD_STAGING: word = ref_hard[address];
      SOURCE_ENC_STAGING: word = ref_enc[address];
      SOURCE_READ0: word = ref_read_buffer[0][address];
      SOURCE_SOFT_STAGING: word = ref_soft[address];
      default: word = 'x;
    endcase
    for (int unsigned bit_index = valid_bits; bit_index < 32; bit_index++) word[bit_index] = 1'b0;
    return word;
  endfunction

  function automatic int unsigned expected_beats(done_t rec);
    if (rec.source == SOURCE_NONE) return 0;
    return (int'(rec.bit_count) + 31) / 32;
  endfunction

  function automatic done_t aborted(done_t rec);
    done_t result = rec;
    result.status = STATUS_ABORTED;
    result.source = SOURCE_NONE;
    result.corrected = '0;
    result.up = '0;
    result.retry = 1'b0;
    result.stage = STAGE_NONE;
    result.iterations = '0;
    result.bit_count = '0;
    return result;
  endfunction

  // Register map at 0x400 and above, as the interface document lists it
  function automatic bit register_mapped(logic [APB_ADDR_WIDTH-1:0] addr);
    int unsigned offset;
    if (addr == 12'h400 || addr == 12'h404 || addr == 12'h408) return 1'b1;
    if (addr >= 12'h440 && addr < 12'h480 && addr % 4 == 0) return 1'b1;
    if (addr < 12'h500 || addr >= 12'h700 || addr % 4 != 0) return 1'b0;
    offset = (addr - 12'h500) % 'h40;
    return offset <= 'h30;
  endfunction

  function automatic bit offset_register(logic [APB_ADDR_WIDTH-1:0] addr);
    return addr >= 12'h440 && addr < 12'h460 && addr % 4 == 0;
  endfunction

  function automatic bit accumulator_register(logic [APB_ADDR_WIDTH-1:0] addr);
    return addr >= 12'h460 && addr < 12'h480 && addr % 4 == 0;
  endfunction

  // PSLVERR: unmapped, a write to the read-only STATE_ERROR_LAST or TRACK_ACCUMULATOR, or an offset
  // write without all strobes or with a 32-bit value beyond the bound
  function automatic bit register_error(logic [APB_ADDR_WIDTH-1:0] addr, bit write,
                                        logic [WORD_WIDTH-1:0] wdata = '0,
                                        logic [STRB_WIDTH-1:0] strb = '1, int bound = 127);
    if (!register_mapped(addr)) return 1'b1;
    if (write && (addr == 12'h408 || accumulator_register(addr))) return 1'b1;
    if (write && offset_register(addr)) begin
      return strb != 4'hF || int'(signed'(wdata)) > bound || int'(signed'(wdata)) < -bound;
    end
    return 1'b0;
  endfunction

  // Model of the counters and the interrupt registers
  logic [WORD_WIDTH-1:0] model_corrected[SLOT_COUNT];
  logic [WORD_WIDTH-1:0] model_uncorrectable[SLOT_COUNT];
  logic [WORD_WIDTH-1:0] model_histogram[SLOT_COUNT][HISTOGRAM_BINS];
  logic [WORD_WIDTH-1:0] model_state_errors[SLOT_COUNT];
  logic [WORD_WIDTH-1:0] model_up[SLOT_COUNT];
  logic [WORD_WIDTH-1:0] model_error_last;
  logic [IRQ_WIDTH-1:0] model_irq_status;
  logic [IRQ_WIDTH-1:0] model_irq_enable;
  logic model_irq_line;

  function automatic logic [WORD_WIDTH-1:0] saturate(longint value);
    return value > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : value[WORD_WIDTH-1:0];
  endfunction

  // Model of the read-threshold tracker, kept in integers
  int model_offset[SLOT_COUNT];
  int model_accumulator[SLOT_COUNT];
  int model_bound = 127;

  function automatic int clamp(int value, int range);
    if (value > range) return range;
    if (value < -range) return -range;
    return value;
  endfunction

  function automatic logic [APB_ADDR_WIDTH-1:0] offset_address(int unsigned slot);
    return APB_ADDR_WIDTH'('h440 + 4 * slot);
  endfunction

  function automatic logic [APB_ADDR_WIDTH-1:0] accumulator_address(int unsigned slot);
    return APB_ADDR_WIDTH'('h460 + 4 * slot);
  endfunction

  function automatic logic [APB_ADDR_WIDTH-1:0] up_address(int unsigned slot);
    return APB_ADDR_WIDTH'('h530 + 'h40 * slot);
  endfunction

  function automatic logic [WORD_WIDTH-1:0] model_read(logic [APB_ADDR_WIDTH-1:0] addr);
    int unsigned slot;
    int unsigned offset;
    if (addr == 12'h400) return WORD_WIDTH'(model_irq_status);
    if (addr == 12'h404) return WORD_WIDTH'(model_irq_enable);
    if (addr == 12'h408) return model_error_last;
    if (offset_register(addr)) return WORD_WIDTH'(model_offset[(addr-'h440)/4]);
    if (accumulator_register(addr)) return WORD_WIDTH'(model_accumulator[(addr-'h460)/4]);
    slot   = (addr - 12'h500) / 'h40;
    offset = (addr - 12'h500) % 'h40;
    if (offset == 0) return model_corrected[slot];
    if (offset == 4) return model_uncorrectable[slot];
    if (offset == 'h2C) return model_state_errors[slot];
    if (offset == 'h30) return model_up[slot];
    return model_histogram[slot][(offset-8)/4];
  endfunction

  function automatic void model_reset();
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      model_corrected[slot] = '0;
      model_uncorrectable[slot] = '0;
      for (int bin = 0; bin < HISTOGRAM_BINS; bin++) model_histogram[slot][bin] = '0;
      model_state_errors[slot] = '0;
      model_up[slot] = '0;
      model_offset[slot] = 0;
      model_accumulator[slot] = 0;
    end
    model_bound = 127;
    model_error_last = '0;
    model_irq_status = '0;
    model_irq_enable = '0;
    model_irq_line = 1'b0;
  endfunction

  // Coverage of the cases the unit must handle
  int unsigned cover_alternate = 0;
  int unsigned cover_source[5] = '{default: 0};
  int unsigned cover_no_data[7] = '{default: 0};
  int unsigned cover_abort_at_take = 0;
  int unsigned cover_abort_before_beat = 0;
  int unsigned cover_abort_at_first_beat = 0;
  int unsigned cover_abort_no_data_at_take = 0;
  int unsigned cover_abort_at_completion = 0;
  int unsigned cover_abort_not_owner = 0;
  int unsigned cover_abort_offered = 0;
  int unsigned cover_clear_with_update = 0;
  int unsigned cover_irq_clear_with_event = 0;
  int unsigned cover_irq_high = 0;
  int unsigned cover_irq_cleared = 0;
  int unsigned cover_read_error = 0;
  int unsigned cover_write_error = 0;
  int unsigned cover_histogram = 0;
  int unsigned cover_saturated = 0;
  int unsigned cover_full_rate_jobs = 0;
  int unsigned cover_stall = 0;
  int unsigned cover_reset_in_traffic = 0;
  int unsigned cover_state_errors = 0;
  int unsigned cover_state_clear_with_update = 0;
  int unsigned cover_state_clear_before_update = 0;
  int unsigned cover_state_irq_clear_with_event = 0;
  int unsigned cover_state_saturated = 0;
  int unsigned cover_restarts[4] = '{default: 0};
  int unsigned cover_offset_write = 0;
  int unsigned cover_offset_refused_range = 0;
  int unsigned cover_offset_refused_strobe = 0;
  int unsigned cover_accumulator_write = 0;
  int unsigned cover_step_up = 0;
  int unsigned cover_step_down = 0;
  int unsigned cover_at_bound = 0;
  int unsigned cover_stale = 0;
  int unsigned cover_stale_while_held = 0;
  int unsigned cover_stale_at_handshake = 0;
  int unsigned cover_limit_zero = 0;
  int unsigned cover_write_meets_update = 0;
  int unsigned cover_bound_clamp = 0;
  int unsigned cover_bound_meets_step = 0;
  int unsigned cover_up_clear_with_update = 0;
  int unsigned cover_up_saturated = 0;
  int unsigned cover_track_irq_clear_with_event = 0;

  // Record drivers standing in for job tracking
  done_t pending[2][$];
  done_t offer_rec[2];
  logic offer_valid[2] = '{1'b0, 1'b0};
  logic offer_taken[2] = '{1'b0, 1'b0};
  logic offer_abort[2] = '{1'b0, 1'b0};
  int unsigned offer_gap_max = 0;
  bit tag_live[256];

  assign hard_done.valid = offer_valid[PATH_HARD];
  assign hard_done.rec   = offer_rec[PATH_HARD];
  assign soft_done.valid = offer_valid[PATH_SOFT];
  assign soft_done.rec   = offer_rec[PATH_SOFT];

  always @(negedge clk) begin
    for (int path = 0; path < 2; path++) begin
      if (!rst_n) begin
        offer_valid[path] = 1'b0;
      end else begin
        if (offer_valid[path] && offer_taken[path]) offer_valid[path] = 1'b0;
        if (offer_valid[path] && offer_abort[path]) offer_rec[path] = aborted(offer_rec[path]);
        if (!offer_valid[path] && pending[path].size() > 0 && $urandom_range(
                offer_gap_max, 0
            ) == 0) begin
          offer_rec[path]   = pending[path].pop_front();
          offer_valid[path] = 1'b1;
          // Jobs of the hard path never reached a soft stage
          if (path == PATH_HARD) offer_rec[path].restarts = '0;
        end
      end
      offer_taken[path] = 1'b0;
      offer_abort[path] = 1'b0;
    end
  end

  // Output and completion sinks
  ready_mode_e tready_mode = READY_ALWAYS;
  ready_mode_e cpl_ready_mode = READY_ALWAYS;
  int unsigned stall_percent = 30;
  logic manual_cpl_ready = 1'b0;

  always @(negedge clk) begin
    case (tready_mode)
      READY_ALWAYS: m_axis_tready = 1'b1;
      default: m_axis_tready = $urandom_range(99, 0) >= stall_percent;
    endcase
    case (cpl_ready_mode)
      READY_ALWAYS: cpl_ready = 1'b1;
      READY_RANDOM: cpl_ready = $urandom_range(99, 0) >= stall_percent;
      default: cpl_ready = manual_cpl_ready;
    endcase
  end

  // Abort, register access and event drivers
  logic abort_valid_drive = 1'b0;
  logic [TAG_WIDTH-1:0] abort_tag_drive = '0;
  logic stat_req_drive = 1'b0;
  logic stat_write_drive = 1'b0;
  logic [APB_ADDR_WIDTH-1:0] stat_addr_drive = '0;
  logic [WORD_WIDTH-1:0] stat_wdata_drive = '0;
  logic [STRB_WIDTH-1:0] stat_strb_drive = '0;
  logic event_drop_drive = 1'b0;
  logic event_commit_drive = 1'b0;
  bit random_stat = 1'b0;
  bit random_events = 1'b0;
  bit random_aborts = 1'b0;
  bit directed_owns_abort = 1'b0;
  bit directed_owns_stat = 1'b0;

  assign abort.valid = abort_valid_drive;
  assign abort.tag = abort_tag_drive;
  assign stat.req = stat_req_drive;
  assign stat.write = stat_write_drive;
  assign stat.addr = stat_addr_drive;
  assign stat.wdata = stat_wdata_drive;
  assign stat.strb = stat_strb_drive;
  assign stat.event_drop = event_drop_drive;
  assign stat.event_commit = event_commit_drive;

  function automatic logic [APB_ADDR_WIDTH-1:0] random_register_address();
    int unsigned pick = $urandom_range(11, 0);
    if (pick == 0) return 12'h400;
    if (pick == 1) return 12'h404;
    if (pick == 2) return APB_ADDR_WIDTH'($urandom_range('h7FF, 'h400));
    if (pick == 3) return 12'h408;
    if (pick == 4) return offset_address($urandom_range(7, 0));
    if (pick == 5) return accumulator_address($urandom_range(7, 0));
    return APB_ADDR_WIDTH'('h500 + $urandom_range(7, 0) * 'h40 + $urandom_range(12, 0) * 4);
  endfunction

  // Offset writes are mostly small values with all strobes, so that most of them are taken
  function automatic logic [WORD_WIDTH-1:0] random_register_data(logic [APB_ADDR_WIDTH-1:0] addr);
    if (offset_register(addr) && $urandom_range(3, 0) != 0) begin
      return WORD_WIDTH'($urandom_range(16, 0) - 8);
    end
    return $urandom();
  endfunction

  // Tracking bound, standing in for the register file: the register and its write pulse, which
  // never meets a forwarded access because APB accesses are serial
  logic [BOUND_WIDTH-1:0] bound_register = BOUND_RESET;
  logic bound_write_drive = 1'b0;
  logic [BOUND_WIDTH-1:0] bound_value_drive = '0;
  bit random_bounds = 1'b0;
  bit directed_owns_bound = 1'b0;

  assign track.bound = bound_register;
  assign track.bound_write = bound_write_drive;
  assign track.bound_value = bound_value_drive;

  always @(posedge clk) begin
    if (!rst_n) bound_register <= BOUND_RESET;
    else if (bound_write_drive) bound_register <= bound_value_drive;
  end

  always @(negedge clk) begin
    if (!directed_owns_stat) begin
      stat_req_drive = 1'b0;
      if (random_stat && $urandom_range(3, 0) == 0) begin
        stat_req_drive = 1'b1;
        stat_addr_drive = random_register_address();
        stat_write_drive = offset_register(stat_addr_drive) ? $urandom_range(1, 0) != 0 :
            $urandom_range(3, 0) == 0;
        stat_wdata_drive = random_register_data(stat_addr_drive);
        stat_strb_drive = $urandom_range(1, 0) != 0 ? '1 : STRB_WIDTH'($urandom_range(15, 0));
      end
    end
    if (!directed_owns_bound) begin
      bound_write_drive = 1'b0;
      if (random_bounds && rst_n && !stat_req_drive && $urandom_range(63, 0) == 0) begin
        bound_write_drive = 1'b1;
        bound_value_drive = $urandom_range(7, 0) == 0 ? BOUND_RESET :
            BOUND_WIDTH'($urandom_range(6, 0));
      end
    end
    event_drop_drive   = random_events && $urandom_range(15, 0) == 0;
    event_commit_drive = random_events && $urandom_range(31, 0) == 0;
    if (!directed_owns_abort) begin
      abort_valid_drive = 1'b0;
      if (random_aborts && $urandom_range(19, 0) == 0) begin
        abort_valid_drive = 1'b1;
        if (offer_valid[0] && $urandom_range(1, 0) == 0) abort_tag_drive = offer_rec[0].tag;
        else if (offer_valid[1] && $urandom_range(1, 0) == 0) abort_tag_drive = offer_rec[1].tag;
        else if ($urandom_range(1, 0) == 0) abort_tag_drive = cpl_tag;
        else abort_tag_drive = TAG_WIDTH'($urandom());
      end
    end
  end

  // Counted state parity errors, standing in for job tracking
  logic error_valid_drive = 1'b0;
  logic [TAG_WIDTH-1:0] error_tag_drive = '0;
  logic [SLOT_WIDTH-1:0] error_slot_drive = '0;
  logic [CONTEXT_WIDTH-1:0] error_context_drive = '0;
  store_e error_store_drive = STORE_CHAN;
  logic error_bit_phase_drive = 1'b0;
  bit random_state_errors = 1'b0;
  bit directed_owns_error = 1'b0;

  assign state_error.valid = error_valid_drive;
  assign state_error.tag = error_tag_drive;
  assign state_error.slot = error_slot_drive;
  assign state_error.context_id = error_context_drive;
  assign state_error.store = error_store_drive;
  assign state_error.bit_phase = error_bit_phase_drive;

  always @(negedge clk) begin
    if (!directed_owns_error) begin
      error_valid_drive = random_state_errors && $urandom_range(7, 0) == 0;
      error_tag_drive = TAG_WIDTH'($urandom());
      error_slot_drive = SLOT_WIDTH'($urandom());
      error_context_drive = CONTEXT_WIDTH'($urandom_range(CONTEXT_COUNT - 1, 0));
      error_store_drive = store_e'($urandom_range(3, 0));
      error_bit_phase_drive = 1'($urandom());
    end
  end

  // Monitor and scoreboard
  bit held = 1'b0;
  done_t held_rec;
  int unsigned held_path;
  int unsigned held_beats;
  int unsigned beats_seen;
  bit presented;
  int unsigned completion_due;
  bit completion_seen;
  int unsigned take_cycle;
  int unsigned last_beat_cycle;
  bit full_rate_job;
  int last_taken_path = -1;
  bit answer_due = 1'b0;
  bit answer_is_read;
  bit answer_error;
  logic [WORD_WIDTH-1:0] answer_data;
  int unsigned completions = 0;
  bit counter_next_valid = 1'b0;
  bit counter_due_valid = 1'b0;
  done_t counter_next_rec;
  done_t counter_due_rec;
  logic [APB_ADDR_WIDTH-1:0] stat_addr_q;
  bit error_next_valid = 1'b0;
  bit error_due_valid = 1'b0;
  logic [SLOT_WIDTH-1:0] error_next_slot;
  logic [SLOT_WIDTH-1:0] error_due_slot;
  logic [WORD_WIDTH-1:0] error_next_last;
  logic [WORD_WIDTH-1:0] error_due_last;
  bit reset_held_q = 1'b0;

  always @(posedge clk) begin
    bit take[2];
    bit handshake;
    done_t taken;
    int unsigned chosen;
    logic [IRQ_WIDTH-1:0] irq_event;
    logic [IRQ_WIDTH-1:0] irq_clear;
    int unsigned slot;
    int unsigned offset;
    bit offset_write_now;
    int write_slot;
    int bound_now;
    int sum;
    int next_offset;
    bit at_bound;
    done_t due;

    if (!rst_n) begin
      checks++;
      if (m_axis_tvalid || cpl_valid || irq) fail("valid or irq high during reset");
      // Synchronous reset: the offsets read zero from the first edge in reset on
      if (reset_held_q) expect_equal("offset port in reset", read_offset, '0);
      held = 1'b0;
      answer_due = 1'b0;
      last_taken_path = -1;
      model_reset();
    end else begin
      // Offset port, against the tracker model before this cycle's update
      for (int unsigned port_slot = 0; port_slot < SLOT_COUNT; port_slot++) begin
        expect_equal($sformatf("offset port of slot %0d", port_slot),
                     offset_t'(read_offset[port_slot*READ_OFFSET_WIDTH+:READ_OFFSET_WIDTH]),
                     offset_t'(model_offset[port_slot]));
      end

      // Register answer for the access of the previous cycle
      if (answer_due) begin
        expect_equal($sformatf("error for 0x%0h", stat_addr_q), stat.error, answer_error);
        if (answer_is_read && !answer_error) begin
          expect_equal($sformatf("read of 0x%0h", stat_addr_q), stat.rdata, answer_data);
        end
      end
      answer_due = 1'b0;

      // Register access: the answer reflects the state before this cycle's updates
      irq_clear  = '0;
      if (stat.req) begin
        answer_due = 1'b1;
        answer_is_read = !stat.write;
        answer_error = register_error(stat.addr, stat.write, stat.wdata, stat.strb, model_bound);
        answer_data = answer_error ? '0 : model_read(stat.addr);
        if (answer_error && stat.write) cover_write_error++;
        if (answer_error && !stat.write) cover_read_error++;
        if (stat.write && accumulator_register(stat.addr)) cover_accumulator_write++;
        if (stat.write && offset_register(stat.addr) && answer_error) begin
          if (stat.strb != 4'hF) cover_offset_refused_strobe++;
          else cover_offset_refused_range++;
        end
        if (stat.write && !answer_error && stat.addr == 12'h400 && stat.strb[0]) begin
          irq_clear = stat.wdata[IRQ_WIDTH-1:0];
        end
      end
      stat_addr_q = stat.addr;
      offset_write_now = stat.req && stat.write && offset_register(stat.addr) && !answer_error;
      write_slot = (int'(stat.addr) - 'h440) / 4;
      expect_equal("stale marks to job tracking", stale.mark,
                   offset_write_now ? SLOT_COUNT'(1) << write_slot : '0);

      // Output beats
      if (m_axis_tvalid && m_axis_tready) begin
        last_progress = cycle;
        if (!held || beats_seen >= held_beats) begin
          fail("output beat without a data job");
        end else begin
          expect_equal($sformatf("beat %0d of tag 0x%0h", beats_seen, held_rec.tag), m_axis_tdata,
                       expected_word(held_rec, beats_seen));
          expect_equal("TUSER", m_axis_tuser, held_rec.tag);
          expect_equal("TLAST", m_axis_tlast, beats_seen == held_beats - 1);
          if (beats_seen > 0 && full_rate_job && cycle != last_beat_cycle + 1) begin
            fail($sformatf("gap of %0d cycles inside a job at full rate", cycle - last_beat_cycle));
          end
          beats_seen++;
          last_beat_cycle = cycle;
          if (beats_seen == held_beats) completion_due = cycle + 1;
        end
      end
      if (m_axis_tvalid && !m_axis_tready) cover_stall++;

      // Abort, judged against what the job has presented up to and including this cycle
      if (held && (m_axis_tvalid || cpl_valid)) begin
        if (!presented && m_axis_tvalid) begin
          checks++;
          if (cycle > take_cycle + 3) begin
            fail($sformatf("first beat presented %0d cycles after its record", cycle - take_cycle));
          end
        end
        if (abort.valid && !presented && held_rec.owner && abort.tag == held_rec.tag) begin
          if (m_axis_tvalid) cover_abort_at_first_beat++;
          else cover_abort_at_completion++;
        end
        presented = 1'b1;
      end
      if (held && abort.valid && held_rec.owner && abort.tag == held_rec.tag && !presented) begin
        held_rec = aborted(held_rec);
        held_beats = 0;
        completion_due = cycle + 1;
        cover_abort_before_beat++;
      end
      if (held && cpl_valid && !completion_seen) begin
        checks++;
        if (cycle > completion_due) begin
          fail($sformatf("completion presented %0d cycles late", cycle - completion_due));
        end
        completion_seen = 1'b1;
      end
      if (cpl_valid && !presented) fail("completion without a held job");

      // Completion
      handshake = cpl_valid && cpl_ready;
      irq_event = '0;
      if (handshake) begin
        last_progress = cycle;
        completions++;
        if (!held) begin
          fail("completion handshake without a job");
        end else begin
          expect_equal("beats before completion", beats_seen, held_beats);
          if (held_beats > 0) begin
            checks++;
            if (cycle < last_beat_cycle + 1) fail("completion in the cycle of the last beat");
          end
          expect_equal("cpl_tag", cpl_tag, held_rec.tag);
          expect_equal("cpl_status", cpl_status, held_rec.status);
          expect_equal("cpl_retry", cpl_retry, held_rec.retry);
          expect_equal("cpl_stage", cpl_stage, held_rec.stage);
          expect_equal("cpl_iterations", cpl_iterations, held_rec.iterations);
          expect_equal("cpl_corrected", cpl_corrected, held_rec.corrected);
          expect_equal("cpl_slot", cpl_slot, held_rec.slot);
          expect_equal("cpl_bank", cpl_bank, held_rec.bank);
          expect_equal("cpl_restarts", cpl_restarts, held_rec.restarts);
          cover_restarts[held_rec.restarts]++;
          expect_equal("hard complete_valid", hard_done.complete_valid, held_path == PATH_HARD);
          expect_equal("soft complete_valid", soft_done.complete_valid, held_path == PATH_SOFT);
          expect_equal("complete_rec",
                       held_path == PATH_HARD ? hard_done.complete_rec : soft_done.complete_rec,
                       held_rec);
          if (held_rec.owner) tag_live[held_rec.tag] = 1'b0;

          // Counters follow in the next cycle, interrupt events at once. The job is live in its
          // handshake cycle, so a write of its slot now makes it stale for the tracker.
          counter_next_valid = 1'b1;
          counter_next_rec   = held_rec;
          if (offset_write_now && write_slot == int'(held_rec.slot)) begin
            counter_next_rec.stale = 1'b1;
            if (!held_rec.stale) cover_stale_at_handshake++;
          end
          irq_event[IRQ_DONE] = 1'b1;
          irq_event[IRQ_UNCORRECTABLE] = held_rec.status == STATUS_UNCORRECTABLE;
          irq_event[IRQ_ERROR] = held_rec.status inside {STATUS_PROFILE_ERROR,
                                                         STATUS_FRAMING_ERROR, STATUS_INVALID,
                                                         STATUS_STATE_ERROR};
          if (held_beats == 0) cover_no_data[held_rec.status]++;
          else cover_source[held_rec.source]++;
        end
        held = 1'b0;
      end else if (hard_done.complete_valid || soft_done.complete_valid) begin
        fail("complete_valid outside a completion handshake");
      end

      // Record intake
      take[PATH_HARD] = hard_done.valid && hard_done.ready;
      take[PATH_SOFT] = soft_done.valid && soft_done.ready;
      if (take[PATH_HARD] && take[PATH_SOFT]) fail("records taken from both paths in one cycle");
      if (!held && !take[PATH_HARD] && !take[PATH_SOFT] &&
          (hard_done.valid || soft_done.valid)) begin
        fail("a record waits while the unit is free");
      end
      if (take[PATH_HARD] || take[PATH_SOFT]) begin
        chosen = take[PATH_SOFT] ? PATH_SOFT : PATH_HARD;
        if (held) fail("record taken while a job is held");
        if (hard_done.valid && soft_done.valid) begin
          checks++;
          if (last_taken_path == int'(chosen)) fail("paths did not alternate");
          else cover_alternate++;
        end
        last_taken_path = chosen;
        offer_taken[chosen] = 1'b1;
        taken = offer_rec[chosen];
        if (abort.valid && taken.owner && abort.tag == taken.tag) begin
          taken = aborted(taken);
          if (expected_beats(offer_rec[chosen]) > 0) cover_abort_at_take++;
          else cover_abort_no_data_at_take++;
        end
        held = 1'b1;
        held_rec = taken;
        held_path = chosen;
        held_beats = expected_beats(taken);
        beats_seen = 0;
        completion_due = held_beats == 0 ? cycle + 1 : '1;
        completion_seen = 1'b0;
        presented = 1'b0;
        take_cycle = cycle;
        full_rate_job = tready_mode == READY_ALWAYS;
        if (full_rate_job && held_beats > 1) cover_full_rate_jobs++;
      end

      // An offset write marks the held record, one taken in this cycle included
      if (held && offset_write_now && write_slot == int'(held_rec.slot)) begin
        if (!held_rec.stale) cover_stale_while_held++;
        held_rec.stale = 1'b1;
      end

      // Job tracking applies an abort to the records it still holds
      if (abort.valid) begin
        for (int path = 0; path < 2; path++) begin
          if (offer_valid[path] && !take[path] && offer_rec[path].owner &&
              offer_rec[path].tag == abort.tag) begin
            offer_abort[path] = 1'b1;
            cover_abort_offered++;
          end
          for (int index = 0; index < pending[path].size(); index++) begin
            if (pending[path][index].owner && pending[path][index].tag == abort.tag) begin
              pending[path][index] = aborted(pending[path][index]);
            end
          end
        end
        if ((held && !held_rec.owner && abort.tag == held_rec.tag) ||
            (offer_valid[0] && !offer_rec[0].owner && abort.tag == offer_rec[0].tag)) begin
          cover_abort_not_owner++;
        end
      end


      // Interrupt line follows the registers by one cycle
      expect_equal("irq", irq, model_irq_line);
      if (irq) cover_irq_high++;
      model_irq_line = |(model_irq_status & model_irq_enable);
      irq_event[IRQ_DROP] = stat.event_drop;
      irq_event[IRQ_COMMIT] = stat.event_commit;

      // A state parity error reported in the previous cycle is counted, recorded and raises STATE
      if (error_due_valid) begin
        irq_event[IRQ_STATE] = 1'b1;
        model_state_errors[error_due_slot] =
            saturate(longint'(model_state_errors[error_due_slot]) + 1);
        model_error_last = error_due_last;
        cover_state_errors++;
        if (model_state_errors[error_due_slot] == 32'hFFFF_FFFF) cover_state_saturated++;
        if (irq_clear[IRQ_STATE]) cover_state_irq_clear_with_event++;
      end
      if (state_error.valid) begin
        error_next_valid = 1'b1;
        error_next_slot = state_error.slot;
        error_next_last = '0;
        error_next_last[7:0] = state_error.tag;
        error_next_last[13:12] = state_error.store;
        error_next_last[17:16] = state_error.context_id;
        error_next_last[20] = state_error.bit_phase;
        error_next_last[31] = 1'b1;
      end
      // Tracker: the completion of the previous cycle meets this cycle's offset write and bound
      // write. The write wins over an update of its slot, and every offset is clamped to the bound
      // of this cycle.
      bound_now = track.bound_write ? int'(track.bound_value) : model_bound;
      at_bound = 1'b0;
      due = counter_due_rec;
      if (counter_due_valid && due.status == STATUS_OK && due.stage != STAGE_NONE) begin
        if (due.limit == '0) begin
          cover_limit_zero++;
        end else if (due.stale) begin
          cover_stale++;
        end else if (offset_write_now && write_slot == int'(due.slot)) begin
          cover_write_meets_update++;
        end else begin
          sum = model_accumulator[due.slot] + 2 * int'(due.up) - int'(due.corrected);
          if (sum >= int'(due.limit) || sum <= -int'(due.limit)) begin
            next_offset = clamp(model_offset[due.slot] + (sum > 0 ? 1 : -1), bound_now);
            at_bound = next_offset == bound_now || next_offset == -bound_now;
            if (sum > 0) cover_step_up++;
            else cover_step_down++;
            if (track.bound_write) cover_bound_meets_step++;
            model_offset[due.slot] = next_offset;
            model_accumulator[due.slot] = 0;
          end else begin
            model_accumulator[due.slot] = sum;
          end
        end
      end
      if (offset_write_now) begin
        cover_offset_write++;
        model_offset[write_slot] = int'(signed'(stat.wdata));
        model_accumulator[write_slot] = 0;
      end
      for (int unsigned clamp_slot = 0; clamp_slot < SLOT_COUNT; clamp_slot++) begin
        if (clamp(model_offset[clamp_slot], bound_now) != model_offset[clamp_slot]) begin
          cover_bound_clamp++;
        end
        model_offset[clamp_slot] = clamp(model_offset[clamp_slot], bound_now);
      end
      model_bound = bound_now;
      if (at_bound) begin
        irq_event[IRQ_TRACK] = 1'b1;
        cover_at_bound++;
        if (irq_clear[IRQ_TRACK]) cover_track_irq_clear_with_event++;
      end

      if ((irq_clear & irq_event) != '0) cover_irq_clear_with_event++;
      if ((irq_clear & model_irq_status & ~irq_event) != '0) cover_irq_cleared++;
      model_irq_status = (model_irq_status & ~irq_clear) | irq_event;

      // Counter update of the previous cycle's completion
      if (counter_due_valid) begin
        if (counter_due_rec.status == STATUS_OK) begin
          model_corrected[counter_due_rec.slot] =
              saturate(longint'(model_corrected[counter_due_rec.slot]) + counter_due_rec.corrected);
          model_up[counter_due_rec.slot] =
              saturate(longint'(model_up[counter_due_rec.slot]) + counter_due_rec.up);
          if (model_up[counter_due_rec.slot] == 32'hFFFF_FFFF) cover_up_saturated++;
        end
        if (counter_due_rec.status == STATUS_UNCORRECTABLE) begin
          model_uncorrectable[counter_due_rec.slot] =
              saturate(longint'(model_uncorrectable[counter_due_rec.slot]) + 1);
        end
        if ((counter_due_rec.stage == STAGE_SOFT1 || counter_due_rec.stage == STAGE_SOFT3) &&
            (counter_due_rec.status == STATUS_OK || counter_due_rec.status == STATUS_UNCORRECTABLE)) begin
          model_histogram[counter_due_rec.slot][counter_due_rec.iterations] = saturate(
              longint'(model_histogram[counter_due_rec.slot][counter_due_rec.iterations]) + 1);
          cover_histogram++;
        end
      end

      // Writes after the counter updates, so a clear wins
      if (stat.req && stat.write && !register_error(stat.addr, stat.write)) begin
        if (stat.addr == 12'h404) begin
          if (stat.strb[0]) model_irq_enable = stat.wdata[IRQ_WIDTH-1:0];
        end else if (stat.addr != 12'h400 && !offset_register(stat.addr)) begin
          slot   = (stat.addr - 12'h500) / 'h40;
          offset = (stat.addr - 12'h500) % 'h40;
          if (counter_due_valid && counter_due_rec.slot == slot) begin
            if ((offset == 0 && counter_due_rec.status == STATUS_OK) ||
                (offset == 4 && counter_due_rec.status == STATUS_UNCORRECTABLE)) begin
              cover_clear_with_update++;
            end
            if (offset == 'h30 && counter_due_rec.status == STATUS_OK && counter_due_rec.up != 0)
            begin
              cover_up_clear_with_update++;
            end
          end
          if (offset == 'h2C) begin
            if (error_due_valid && error_due_slot == slot) cover_state_clear_with_update++;
            if (error_next_valid && error_next_slot == slot) cover_state_clear_before_update++;
          end
          if (offset == 0) model_corrected[slot] = '0;
          else if (offset == 4) model_uncorrectable[slot] = '0;
          else if (offset == 'h2C) model_state_errors[slot] = '0;
          else if (offset == 'h30) model_up[slot] = '0;
          else model_histogram[slot][(offset-8)/4] = '0;
        end
      end
    end
    counter_due_valid = rst_n && counter_next_valid;
    counter_due_rec = counter_next_rec;
    counter_next_valid = 1'b0;
    error_due_valid = rst_n && error_next_valid;
    error_due_slot = error_next_slot;
    error_due_last = error_next_last;
    error_next_valid = 1'b0;
    reset_held_q = !rst_n;
    cycle++;
  end

  // Watchdog
  always @(posedge clk) begin
    if (rst_n && (held || pending[0].size() > 0 || pending[1].size() > 0 || offer_valid[0] ||
                  offer_valid[1]) && cycle > last_progress + WATCHDOG_CYCLES) begin
      fail("no progress");
      $finish;
    end
  end

  // Directed stimulus acts 1 ns after the falling edge, once the background drivers have run
  task automatic step();
    @(negedge clk);
    #1;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) step();
  endtask

  // Reset, with a register read in the first cycle after it
  task automatic apply_reset(int unsigned length);
    step();
    rst_n = 1'b0;
    for (int path = 0; path < 2; path++) pending[path].delete();
    foreach (tag_live[tag]) tag_live[tag] = 1'b0;
    wait_cycles(length);
    rst_n = 1'b1;
    directed_owns_stat = 1'b1;
    stat_req_drive = 1'b1;
    stat_write_drive = 1'b0;
    stat_addr_drive = 12'h404;
    step();
    stat_req_drive = 1'b0;
    directed_owns_stat = 1'b0;
  endtask

  task automatic preload_memories();
    for (int unsigned pass = 0; pass < PASS_COUNT; pass++) begin
      for (int unsigned address = 0; address < REGION_WORDS; address++) begin
        ref_read_buffer[pass][address] = $urandom();
        if (pass == 0) begin
          ref_hard[address] = $urandom();
          ref_enc[address] = $urandom();
          ref_soft[address] = $urandom();
          u_read0_memory.contents[address] = ref_read_buffer[0][address];
          u_hard_memory.contents[address] = ref_hard[address];
          u_enc_memory.contents[address] = ref_enc[address];
          u_soft_memory.contents[address] = ref_soft[address];
        end
      end
    end
    step();
  endtask

  function automatic logic [TAG_WIDTH-1:0] free_tag();
    logic [TAG_WIDTH-1:0] tag;
    do tag = TAG_WIDTH'($urandom()); while (tag_live[tag]);
    tag_live[tag] = 1'b1;
    return tag;
  endfunction

  function automatic done_t make_record(status_e status, source_e source, int unsigned bit_count,
                                        bit owner = 1'b1);
    done_t rec;
    rec.job = JOB_INDEX_WIDTH'($urandom());
    rec.bound = owner;
    rec.owner = owner;
    rec.tag = owner ? free_tag() : TAG_WIDTH'($urandom());
    rec.status = status;
    rec.retry = status == STATUS_UNCORRECTABLE && $urandom_range(1, 0) == 0;
    rec.stage = source == SOURCE_SOFT_STAGING ? stage_e'($urandom_range(3, 2)) :
        stage_e'($urandom_range(3, 0));
    rec.iterations = ITER_WIDTH'($urandom_range(MAX_ITERATIONS, 0));
    // A job corrects at most a wire length, and some of those positions are up errors
    rec.corrected = status == STATUS_OK ? BIT_COUNT_WIDTH'($urandom_range(MAX_N, 0)) : '0;
    rec.up = BIT_COUNT_WIDTH'($urandom_range(int'(rec.corrected), 0));
    case ($urandom_range(
        9, 0
    ))
      0, 1: rec.limit = '0;
      2: rec.limit = LIMIT_WIDTH'(MAX_N);
      3, 4: rec.limit = LIMIT_WIDTH'($urandom_range(200, 5));
      default: rec.limit = LIMIT_WIDTH'($urandom_range(4, 1));
    endcase
    rec.slot = SLOT_WIDTH'($urandom());
    rec.bank = owner && $urandom_range(1, 0) == 0;
    rec.source = source;
    rec.bit_count = BIT_COUNT_WIDTH'(bit_count);
    rec.restarts = RESTART_WIDTH'($urandom());
    rec.stale = $urandom_range(9, 0) == 0;
    // Job tracking sends no decoding figures with a status that carries no data
    if (status inside {STATUS_PROFILE_ERROR, STATUS_FRAMING_ERROR, STATUS_INVALID, STATUS_ABORTED,
                       STATUS_STATE_ERROR}) begin
      rec.retry = 1'b0;
      rec.stage = STAGE_NONE;
      rec.iterations = '0;
      rec.corrected = '0;
    end
    if (status != STATUS_OK) rec.up = '0;
    return rec;
  endfunction

  function automatic int unsigned random_length();
    case ($urandom_range(
        7, 0
    ))
      0: return 1;
      1: return 32 * $urandom_range(32, 1);
      2: return 32 * $urandom_range(31, 1) + 1;
      3: return 813;
      4: return 1023;
      default: return $urandom_range(1023, 1);
    endcase
  endfunction

  function automatic done_t random_record(int unsigned path);
    int unsigned pick = $urandom_range(99, 0);
    bit owner = $urandom_range(9, 0) != 0;
    if (pick < 40) begin
      source_e source;
      if (path == PATH_SOFT)
        source = $urandom_range(1, 0) != 0 ? SOURCE_SOFT_STAGING : SOURCE_HARD_STAGING;
      else source = $urandom_range(1, 0) != 0 ? SOURCE_HARD_STAGING : SOURCE_ENC_STAGING;
      return make_record(STATUS_OK, source, random_length(), owner);
    end
    if (pick < 60) return make_record(STATUS_UNCORRECTABLE, SOURCE_READ0, random_length(), owner);
    if (pick < 70) return make_record(STATUS_PROFILE_ERROR, SOURCE_NONE, random_length(), owner);
    if (pick < 80) return make_record(STATUS_FRAMING_ERROR, SOURCE_NONE, random_length(), owner);
    if (pick < 90) return make_record(STATUS_INVALID, SOURCE_NONE, random_length(), 1'b0);
    if (path == PATH_SOFT && pick >= 95) begin
      return make_record(STATUS_STATE_ERROR, SOURCE_NONE, random_length(), owner);
    end
    return make_record(STATUS_ABORTED, SOURCE_NONE, random_length(), owner);
  endfunction

  task automatic wait_drained();
    int unsigned start = cycle;
    while (held || pending[0].size() > 0 || pending[1].size() > 0 || offer_valid[0] ||
           offer_valid[1]) begin
      step();
      if (cycle > start + 200000) begin
        fail("traffic did not drain");
        return;
      end
    end
    wait_cycles(2);
  endtask

  // Register access in one cycle, answer checked by the monitor in the next
  task automatic stat_access(bit write, logic [APB_ADDR_WIDTH-1:0] addr,
                             logic [WORD_WIDTH-1:0] wdata = '0, logic [STRB_WIDTH-1:0] strb = '1);
    directed_owns_stat = 1'b1;
    step();
    stat_req_drive   = 1'b1;
    stat_write_drive = write;
    stat_addr_drive  = addr;
    stat_wdata_drive = wdata;
    stat_strb_drive  = strb;
    step();
    stat_req_drive = 1'b0;
    directed_owns_stat = 1'b0;
  endtask

  task automatic read_all_registers();
    stat_access(1'b0, 12'h400);
    stat_access(1'b0, 12'h404);
    stat_access(1'b0, 12'h408);
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      for (int word = 0; word < 4 + HISTOGRAM_BINS; word++) begin
        stat_access(1'b0, APB_ADDR_WIDTH'('h500 + slot * 'h40 + word * 4));
      end
      stat_access(1'b0, offset_address(slot));
      stat_access(1'b0, accumulator_address(slot));
    end
  endtask

  task automatic pulse_abort(logic [TAG_WIDTH-1:0] tag);
    abort_valid_drive = 1'b1;
    abort_tag_drive   = tag;
  endtask

  // Runs one record through an idle unit and aborts it in the chosen cycle after it is offered
  task automatic abort_test(done_t rec, int unsigned delay);
    directed_owns_abort = 1'b1;
    offer_gap_max = 0;
    pending[PATH_HARD].push_back(rec);
    step();
    while (!offer_valid[PATH_HARD]) step();
    wait_cycles(delay);
    pulse_abort(rec.tag);
    step();
    abort_valid_drive   = 1'b0;
    directed_owns_abort = 1'b0;
    wait_drained();
  endtask

  // Aborts a data job in the cycle its first beat is presented
  task automatic abort_at_first_beat(done_t rec);
    directed_owns_abort = 1'b1;
    pending[PATH_HARD].push_back(rec);
    step();
    while (!m_axis_tvalid) step();
    pulse_abort(rec.tag);
    step();
    abort_valid_drive   = 1'b0;
    directed_owns_abort = 1'b0;
    wait_drained();
  endtask

  // Writes a register in the cycle after the next completion handshake, when its counter update lands
  task automatic write_at_handshake(done_t rec, logic [APB_ADDR_WIDTH-1:0] addr,
                                    logic [WORD_WIDTH-1:0] wdata, bit drop_event = 1'b0);
    cpl_ready_mode   = READY_MANUAL;
    manual_cpl_ready = 1'b0;
    pending[PATH_HARD].push_back(rec);
    step();
    while (!cpl_valid) step();
    manual_cpl_ready = 1'b1;
    cpl_ready = 1'b1;
    step();
    manual_cpl_ready = 1'b0;
    cpl_ready = 1'b0;
    directed_owns_stat = 1'b1;
    stat_req_drive = 1'b1;
    stat_write_drive = 1'b1;
    stat_addr_drive = addr;
    stat_wdata_drive = wdata;
    stat_strb_drive = '1;
    event_drop_drive = drop_event;
    step();
    stat_req_drive = 1'b0;
    directed_owns_stat = 1'b0;
    cpl_ready_mode = READY_ALWAYS;
    wait_drained();
  endtask

  // Offset writes while the record waits for its completion handshake, each followed by an idle
  // cycle, and then the handshake
  task automatic write_while_held(done_t rec, logic [APB_ADDR_WIDTH-1:0] addr,
                                  logic [WORD_WIDTH-1:0] wdata, int writes);
    cpl_ready_mode   = READY_MANUAL;
    manual_cpl_ready = 1'b0;
    pending[PATH_HARD].push_back(rec);
    step();
    while (!cpl_valid) step();
    repeat (writes) begin
      directed_owns_stat = 1'b1;
      stat_req_drive = 1'b1;
      stat_write_drive = 1'b1;
      stat_addr_drive = addr;
      stat_wdata_drive = wdata;
      stat_strb_drive = '1;
      event_drop_drive = 1'b0;
      step();
      stat_req_drive = 1'b0;
      directed_owns_stat = 1'b0;
      step();
    end
    manual_cpl_ready = 1'b1;
    cpl_ready = 1'b1;
    step();
    manual_cpl_ready = 1'b0;
    cpl_ready = 1'b0;
    cpl_ready_mode = READY_ALWAYS;
    wait_drained();
  endtask

  // Offset write in the cycle in which the unit takes the record from job tracking
  task automatic write_at_take(done_t rec, logic [APB_ADDR_WIDTH-1:0] addr,
                               logic [WORD_WIDTH-1:0] wdata);
    pending[PATH_HARD].push_back(rec);
    while (!hard_done.valid) step();
    expect_equal("record taken at once", hard_done.ready, 1'b1);
    directed_owns_stat = 1'b1;
    stat_req_drive = 1'b1;
    stat_write_drive = 1'b1;
    stat_addr_drive = addr;
    stat_wdata_drive = wdata;
    stat_strb_drive = '1;
    event_drop_drive = 1'b0;
    step();
    stat_req_drive = 1'b0;
    directed_owns_stat = 1'b0;
    wait_drained();
  endtask

  // Offset write in the cycle of the completion handshake
  task automatic write_in_handshake(done_t rec, logic [APB_ADDR_WIDTH-1:0] addr,
                                    logic [WORD_WIDTH-1:0] wdata);
    cpl_ready_mode   = READY_MANUAL;
    manual_cpl_ready = 1'b0;
    pending[PATH_HARD].push_back(rec);
    step();
    while (!cpl_valid) step();
    manual_cpl_ready = 1'b1;
    cpl_ready = 1'b1;
    directed_owns_stat = 1'b1;
    stat_req_drive = 1'b1;
    stat_write_drive = 1'b1;
    stat_addr_drive = addr;
    stat_wdata_drive = wdata;
    stat_strb_drive = '1;
    event_drop_drive = 1'b0;
    step();
    stat_req_drive = 1'b0;
    directed_owns_stat = 1'b0;
    manual_cpl_ready = 1'b0;
    cpl_ready = 1'b0;
    cpl_ready_mode = READY_ALWAYS;
    wait_drained();
  endtask

  // Sets a counter close to its limit in the design and in the model. The whole counter array
  // is held for one cycle, which is safe because the unit is idle here.
  logic [SLOT_COUNT-1:0][WORD_WIDTH-1:0] preset_single;
  logic [SLOT_COUNT-1:0][HISTOGRAM_BINS-1:0][WORD_WIDTH-1:0] preset_histogram;

  task automatic preset_counter(int unsigned slot, int unsigned word, logic [WORD_WIDTH-1:0] value);
    step();
    case (word)
      0: begin
        preset_single = u_out.u_regs.corrected_count;
        preset_single[slot] = value;
        force u_out.u_regs.corrected_count = preset_single;
        model_corrected[slot] = value;
      end
      1: begin
        preset_single = u_out.u_regs.uncorrectable_count;
        preset_single[slot] = value;
        force u_out.u_regs.uncorrectable_count = preset_single;
        model_uncorrectable[slot] = value;
      end
      11: begin
        preset_single = u_out.u_regs.state_count;
        preset_single[slot] = value;
        force u_out.u_regs.state_count = preset_single;
        model_state_errors[slot] = value;
      end
      12: begin
        preset_single = u_out.u_regs.up_count;
        preset_single[slot] = value;
        force u_out.u_regs.up_count = preset_single;
        force u_out.u_chk.up_shadow = preset_single;
        model_up[slot] = value;
      end
      default: begin
        preset_histogram = u_out.u_regs.histogram_count;
        preset_histogram[slot][word-2] = value;
        force u_out.u_regs.histogram_count = preset_histogram;
        model_histogram[slot][word-2] = value;
      end
    endcase
    step();
    case (word)
      0: release u_out.u_regs.corrected_count;
      1: release u_out.u_regs.uncorrectable_count;
      11: release u_out.u_regs.state_count;
      12: begin
        release u_out.u_regs.up_count;
        release u_out.u_chk.up_shadow;
      end
      default: release u_out.u_regs.histogram_count;
    endcase
  endtask

  // One counted state parity error, reported in the cycle after the call
  task automatic pulse_state_error(logic [SLOT_WIDTH-1:0] slot, logic [TAG_WIDTH-1:0] tag,
                                   logic [CONTEXT_WIDTH-1:0] context_id, store_e store,
                                   logic bit_phase);
    directed_owns_error = 1'b1;
    step();
    error_valid_drive = 1'b1;
    error_slot_drive = slot;
    error_tag_drive = tag;
    error_context_drive = context_id;
    error_store_drive = store;
    error_bit_phase_drive = bit_phase;
    step();
    error_valid_drive   = 1'b0;
    directed_owns_error = 1'b0;
  endtask

  // An error with a register write in the given cycle after it (0 for the same cycle)
  task automatic state_error_with_write(logic [SLOT_WIDTH-1:0] slot, int unsigned delay,
                                        logic [APB_ADDR_WIDTH-1:0] addr,
                                        logic [WORD_WIDTH-1:0] wdata);
    directed_owns_error = 1'b1;
    directed_owns_stat  = 1'b1;
    step();
    error_valid_drive = 1'b1;
    error_slot_drive  = slot;
    error_tag_drive   = TAG_WIDTH'($urandom());
    error_store_drive = STORE_BUNDLE;
    for (int unsigned wait_index = 0; wait_index <= delay; wait_index++) begin
      if (wait_index == delay) begin
        stat_req_drive   = 1'b1;
        stat_write_drive = 1'b1;
        stat_addr_drive  = addr;
        stat_wdata_drive = wdata;
        stat_strb_drive  = '1;
      end
      step();
      error_valid_drive = 1'b0;
      stat_req_drive = 1'b0;
    end
    directed_owns_error = 1'b0;
    directed_owns_stat  = 1'b0;
  endtask

  task automatic test_state_errors();
    logic [APB_ADDR_WIDTH-1:0] counter_addr;
    counter_addr = APB_ADDR_WIDTH'('h52C + 3 * 'h40);
    stat_access(1'b1, 12'h404, 32'h0000_0020);

    // First error: the counter read in the two cycles after the report, then the last error
    directed_owns_stat = 1'b1;
    pulse_state_error(3'd3, 8'h5A, 2'd1, STORE_MSG, 1'b1);
    directed_owns_error = 1'b1;
    stat_req_drive = 1'b1;
    stat_write_drive = 1'b0;
    stat_addr_drive = counter_addr;
    step();
    step();
    stat_addr_drive = 12'h408;
    step();
    stat_req_drive = 1'b0;
    directed_owns_stat = 1'b0;
    directed_owns_error = 1'b0;
    checks++;
    if (model_error_last !== 32'h8011_205A || model_state_errors[3] !== 32'd1) begin
      fail($sformatf("state error model holds %08h and %0d", model_error_last, model_state_errors[3]
           ));
    end
    wait_cycles(2);
    expect_equal("irq after a state error", irq, 1'b1);
    stat_access(1'b0, 12'h400);
    stat_access(1'b0, 12'h408);

    // Back to back on two slots, the last one recorded
    pulse_state_error(3'd3, 8'h01, 2'd0, STORE_CHAN, 1'b0);
    pulse_state_error(3'd5, 8'hC3, 2'd1, STORE_LLR, 1'b0);
    wait_cycles(2);
    stat_access(1'b0, counter_addr);
    stat_access(1'b0, APB_ADDR_WIDTH'('h52C + 5 * 'h40));
    stat_access(1'b0, 12'h408);
    checks++;
    if (model_error_last !== 32'h8001_10C3 || model_state_errors[3] !== 32'd2 ||
        model_state_errors[5] !== 32'd1) begin
      fail("state error model after two errors");
    end

    // Context 2 fills both bits of the context field
    pulse_state_error(3'd2, 8'hA5, 2'd2, STORE_BUNDLE, 1'b1);
    wait_cycles(2);
    stat_access(1'b0, 12'h408);
    checks++;
    if (model_error_last !== 32'h8012_30A5) begin
      fail($sformatf("state error model holds %08h after an error in context 2", model_error_last));
    end
    pulse_state_error(3'd2, 8'h3C, 2'd2, STORE_CHAN, 1'b0);
    wait_cycles(2);
    stat_access(1'b0, 12'h408);
    checks++;
    if (model_error_last !== 32'h8002_003C) begin
      fail($sformatf(
           "state error model holds %08h after a channel error in context 2", model_error_last));
    end

    // STATE_ERROR_LAST is read-only, and a write leaves it alone
    stat_access(1'b1, 12'h408, 32'h0000_0000);
    stat_access(1'b0, 12'h408);

    // A clear in the update cycle wins, one in the report cycle does not
    state_error_with_write(3'd3, 1, counter_addr, '0);
    stat_access(1'b0, counter_addr);
    expect_equal("STATE_ERRORS[3] after a clear in its update cycle", model_state_errors[3], 0);
    state_error_with_write(3'd3, 0, counter_addr, '0);
    wait_cycles(1);
    stat_access(1'b0, counter_addr);
    expect_equal("STATE_ERRORS[3] after a clear in its report cycle", model_state_errors[3], 1);

    // STATE stays set when cleared in its event cycle, and clears afterwards
    stat_access(1'b1, 12'h400, 32'h0000_0020);
    state_error_with_write(3'd6, 1, 12'h400, 32'h0000_0020);
    stat_access(1'b0, 12'h400);
    expect_equal("IRQ_STATUS.STATE after a clear in its event cycle", model_irq_status[IRQ_STATE],
                 1'b1);
    stat_access(1'b1, 12'h400, 32'h0000_0020);
    stat_access(1'b0, 12'h400);
    wait_cycles(2);
    expect_equal("irq after STATE cleared", irq, 1'b0);

    // A 32-bit counter cannot be counted to its limit here, so it is preset close to it
    preset_counter(7, 11, 32'hFFFF_FFFE);
    pulse_state_error(3'd7, 8'h77, 2'd0, STORE_BUNDLE, 1'b1);
    pulse_state_error(3'd7, 8'h78, 2'd2, STORE_BUNDLE, 1'b1);
    pulse_state_error(3'd7, 8'h79, 2'd1, STORE_BUNDLE, 1'b1);
    wait_cycles(2);
    stat_access(1'b0, APB_ADDR_WIDTH'('h52C + 7 * 'h40));
    expect_equal("saturated STATE_ERRORS[7]", model_state_errors[7], 32'hFFFF_FFFF);
    stat_access(1'b1, APB_ADDR_WIDTH'('h52C + 7 * 'h40), 32'h1);
    stat_access(1'b0, APB_ADDR_WIDTH'('h52C + 7 * 'h40));
    stat_access(1'b1, 12'h404, 32'h0000_0000);
    stat_access(1'b1, 12'h400, 32'h0000_003F);
  endtask

  // Bound write in a cycle of its own, as the register file gives it
  task automatic set_bound(int value);
    directed_owns_bound = 1'b1;
    directed_owns_stat  = 1'b1;
    step();
    stat_req_drive = 1'b0;
    bound_write_drive = 1'b1;
    bound_value_drive = BOUND_WIDTH'(value);
    step();
    bound_write_drive   = 1'b0;
    directed_owns_bound = 1'b0;
    directed_owns_stat  = 1'b0;
  endtask

  // An OK decode of the slot with the given figures, not stale when it arrives
  function automatic done_t tracked_record(int unsigned slot, int unsigned limit,
                                           int unsigned corrected, int unsigned up);
    done_t rec;
    rec = make_record(STATUS_OK, SOURCE_NONE, 0);
    rec.slot = SLOT_WIDTH'(slot);
    rec.stage = STAGE_HARD;
    rec.limit = LIMIT_WIDTH'(limit);
    rec.corrected = BIT_COUNT_WIDTH'(corrected);
    rec.up = BIT_COUNT_WIDTH'(up);
    rec.stale = 1'b0;
    return rec;
  endfunction

  task automatic run_record(done_t rec);
    pending[PATH_HARD].push_back(rec);
    wait_drained();
  endtask

  // Bound write in the cycle after the next completion handshake, when the tracker updates
  task automatic bound_at_handshake(done_t rec, int value);
    cpl_ready_mode   = READY_MANUAL;
    manual_cpl_ready = 1'b0;
    pending[PATH_HARD].push_back(rec);
    step();
    while (!cpl_valid) step();
    manual_cpl_ready = 1'b1;
    cpl_ready = 1'b1;
    step();
    manual_cpl_ready = 1'b0;
    cpl_ready = 1'b0;
    directed_owns_bound = 1'b1;
    bound_write_drive = 1'b1;
    bound_value_drive = BOUND_WIDTH'(value);
    step();
    bound_write_drive = 1'b0;
    directed_owns_bound = 1'b0;
    cpl_ready_mode = READY_ALWAYS;
    wait_drained();
  endtask

  // The expected tracker values below are worked by hand from the rules, as a check of the model
  task automatic expect_track(int unsigned slot, int offset, int accumulator, string when);
    expect_equal($sformatf("model offset of slot %0d %s", slot, when), model_offset[slot], offset);
    expect_equal($sformatf("model accumulator of slot %0d %s", slot, when), model_accumulator[slot],
                 accumulator);
    stat_access(1'b0, offset_address(slot));
    stat_access(1'b0, accumulator_address(slot));
  endtask

  task automatic test_tracking();
    done_t rec;
    logic [APB_ADDR_WIDTH-1:0] addr;
    logic [WORD_WIDTH-1:0] up_before;
    addr = offset_address(2);
    stat_access(1'b1, 12'h404, 32'h0000_0040);
    set_bound(4);

    // Offset writes within the bound, at each end, beyond it, with a low byte that fits a word
    // that does not, and with partial strobes
    stat_access(1'b1, addr, 32'd3);
    stat_access(1'b0, addr);
    stat_access(1'b1, addr, 32'hFFFF_FFFC);
    stat_access(1'b0, addr);
    stat_access(1'b1, addr, 32'd5);
    stat_access(1'b1, addr, 32'hFFFF_FFFB);
    stat_access(1'b1, addr, 32'h0000_0102);
    stat_access(1'b1, addr, 32'h8000_0001);
    stat_access(1'b1, addr, 32'h7FFF_FFFF);
    stat_access(1'b1, addr, 32'd1, 4'b0111);
    stat_access(1'b1, addr, 32'd1, 4'b0001);
    stat_access(1'b1, addr, 32'd1, 4'b0000);
    expect_track(2, -4, 0, "after refused writes");

    // TRACK_ACCUMULATOR is read-only
    stat_access(1'b1, accumulator_address(2), 32'd0);
    stat_access(1'b1, accumulator_address(2), 32'd1);
    stat_access(1'b0, accumulator_address(2));

    // Steps onto the bound, at the bound and away from it, with L = 2
    stat_access(1'b1, addr, 32'd3);
    run_record(tracked_record(2, 2, 5, 4));
    expect_track(2, 4, 0, "after a step onto the bound");
    expect_equal("TRACK after a step onto the bound", model_irq_status[IRQ_TRACK], 1'b1);
    stat_access(1'b0, 12'h400);
    stat_access(1'b1, 12'h400, 32'h0000_0040);
    stat_access(1'b1, addr, 32'd3);
    write_at_handshake(tracked_record(2, 2, 5, 4), 12'h400, 32'h0000_0040);
    expect_track(2, 4, 0, "after a step onto the bound with a TRACK clear");
    expect_equal("TRACK after a clear in its event cycle", model_irq_status[IRQ_TRACK], 1'b1);
    stat_access(1'b0, 12'h400);
    stat_access(1'b1, 12'h400, 32'h0000_0040);
    run_record(tracked_record(2, 2, 1, 1));
    expect_track(2, 4, 1, "after +1");
    run_record(tracked_record(2, 2, 3, 1));
    expect_track(2, 4, 0, "after -1");
    run_record(tracked_record(2, 2, 9, 5));
    run_record(tracked_record(2, 2, 3, 2));
    expect_track(2, 4, 0, "after a step clamped at the bound");
    expect_equal("TRACK after a step clamped at the bound", model_irq_status[IRQ_TRACK], 1'b1);
    stat_access(1'b1, 12'h400, 32'h0000_0040);
    run_record(tracked_record(2, 2, 4, 0));
    expect_track(2, 3, 0, "after a step down from the bound");
    expect_equal("TRACK after a step off the bound", model_irq_status[IRQ_TRACK], 1'b0);
    for (int index = 0; index < 8; index++) run_record(tracked_record(2, 1, 2, 0));
    expect_track(2, -4, 0, "after steps down to the bound");
    stat_access(1'b1, 12'h400, 32'h0000_0040);

    // Completions that change nothing: a stale one, limit zero, UNCORRECTABLE, ABORTED and an
    // encode, which has no stage. The stale one still counts its up errors.
    up_before = model_up[2];
    rec = tracked_record(2, 1, 6, 6);
    rec.stale = 1'b1;
    run_record(rec);
    expect_equal("UP[2] after a stale completion", model_up[2], up_before + 6);
    run_record(tracked_record(2, 0, 6, 6));
    rec = make_record(STATUS_UNCORRECTABLE, SOURCE_READ0, 64);
    rec.slot = 3'd2;
    rec.limit = 10'd1;
    run_record(rec);
    rec = make_record(STATUS_ABORTED, SOURCE_NONE, 64);
    rec.slot = 3'd2;
    rec.limit = 10'd1;
    run_record(rec);
    rec = tracked_record(2, 1, 6, 6);
    rec.stage = STAGE_NONE;
    run_record(rec);
    expect_track(2, -4, 0, "after completions that feed nothing");
    expect_equal("TRACK after completions that feed nothing", model_irq_status[IRQ_TRACK], 1'b0);

    // An offset write in the update cycle of its slot wins, and the step's interrupt is lost
    write_at_handshake(tracked_record(2, 1, 6, 0), addr, 32'd2);
    expect_track(2, 2, 0, "after a write in its update cycle");
    expect_equal("TRACK after a write in its update cycle", model_irq_status[IRQ_TRACK], 1'b0);

    // A write while the record is held, two writes while it is held, and a write in the cycle
    // of its completion handshake each make the job stale, so only the writes count
    write_while_held(tracked_record(2, 1, 6, 6), addr, 32'd1, 1);
    expect_track(2, 1, 0, "after a write while its record was held");
    write_while_held(tracked_record(2, 1, 6, 6), addr, 32'hFFFF_FFFF, 2);
    expect_track(2, -1, 0, "after two writes while its record was held");
    write_at_take(tracked_record(2, 1, 6, 6), addr, 32'd0);
    expect_track(2, 0, 0, "after a write in the cycle its record was taken");
    write_in_handshake(tracked_record(2, 1, 6, 6), addr, 32'd1);
    expect_track(2, 1, 0, "after a write in its handshake cycle");
    expect_equal("TRACK after stale completions", model_irq_status[IRQ_TRACK], 1'b0);
    run_record(tracked_record(2, 2, 1, 1));
    expect_track(2, 1, 1, "after a completion admitted after the writes");
    write_at_handshake(tracked_record(2, 2, 2, 1), addr, 32'd2);
    expect_track(2, 2, 0, "after a write in its update cycle");

    // A write of another slot in an update cycle leaves the update alone
    write_at_handshake(tracked_record(2, 1, 6, 6), offset_address(5), 32'hFFFF_FFFE);
    expect_track(2, 3, 0, "after an update beside a write");
    expect_track(5, -2, 0, "after its write");

    // Lowering the bound clamps every offset, and a step meeting a bound write takes the new bound
    set_bound(1);
    expect_track(2, 1, 0, "after the bound was lowered");
    expect_track(5, -1, 0, "after the bound was lowered");
    bound_at_handshake(tracked_record(2, 1, 6, 6), 0);
    expect_track(2, 0, 0, "after a step meeting a bound write");
    expect_track(5, 0, 0, "after the bound was lowered to zero");
    expect_equal("TRACK after a step clamped to a new bound", model_irq_status[IRQ_TRACK], 1'b1);
    stat_access(1'b1, 12'h400, 32'h0000_0040);
    run_record(tracked_record(2, 1, 6, 0));
    expect_equal("TRACK after a step at bound zero", model_irq_status[IRQ_TRACK], 1'b1);
    stat_access(1'b1, 12'h400, 32'h0000_0040);
    set_bound(127);

    // UP: a clear in the update cycle wins, counts add, and the counter saturates
    write_at_handshake(tracked_record(3, 0, 100, 40), up_address(3), '0);
    stat_access(1'b0, up_address(3));
    expect_equal("UP[3] after a clear in its update cycle", model_up[3], 0);
    run_record(tracked_record(3, 0, 100, 40));
    run_record(tracked_record(3, 0, 17, 17));
    stat_access(1'b0, up_address(3));
    expect_equal("UP[3] after two completions", model_up[3], 57);
    preset_counter(3, 12, 32'hFFFF_FF00);
    run_record(tracked_record(3, 0, 1000, 1000));
    stat_access(1'b0, up_address(3));
    expect_equal("saturated UP[3]", model_up[3], 32'hFFFF_FFFF);
    stat_access(1'b1, up_address(3), 32'h1);
    stat_access(1'b0, up_address(3));
    stat_access(1'b1, 12'h404, 32'h0000_0000);
    stat_access(1'b1, 12'h400, 32'h0000_007F);
  endtask

  // Test sequence
  initial begin
    done_t rec;
    int unsigned saturation_slot;

    model_reset();
    apply_reset(4);
    preload_memories();

    // Register map: reset values, unmapped addresses and enable
    read_all_registers();
    stat_access(1'b0, 12'h408);
    stat_access(1'b1, 12'h408, 32'hFFFF_FFFF);
    stat_access(1'b0, 12'h4FC);
    stat_access(1'b0, 12'h401);
    stat_access(1'b1, 12'h52C, 32'h1);
    stat_access(1'b0, 12'h53C);
    stat_access(1'b0, 12'h6EC);
    stat_access(1'b1, 12'h700, 32'h0);
    stat_access(1'b0, 12'h7FC);
    stat_access(1'b0, 12'h506);
    stat_access(1'b1, 12'h404, 32'h0000_001F);
    stat_access(1'b0, 12'h404);
    stat_access(1'b1, 12'h404, 32'h0000_0000, 4'b1110);
    stat_access(1'b0, 12'h404);
    stat_access(1'b1, 12'h530, 32'h0);
    stat_access(1'b0, 12'h40C);

    test_state_errors();
    test_tracking();

    // Every source and every data-less status at full rate, hard then soft
    tready_mode = READY_ALWAYS;
    cpl_ready_mode = READY_ALWAYS;
    offer_gap_max = 0;
    for (int path = 0; path < 2; path++) begin
      pending[path].push_back(make_record(STATUS_OK, SOURCE_HARD_STAGING, 813));
      pending[path].push_back(make_record(STATUS_OK, SOURCE_ENC_STAGING, 1023));
      pending[path].push_back(make_record(STATUS_UNCORRECTABLE, SOURCE_READ0, 813));
      pending[path].push_back(make_record(STATUS_OK, SOURCE_HARD_STAGING, 1));
      pending[path].push_back(make_record(STATUS_OK, SOURCE_ENC_STAGING, 33));
      if (path == PATH_SOFT) begin
        pending[path].push_back(make_record(STATUS_OK, SOURCE_SOFT_STAGING, 813));
        pending[path].push_back(make_record(STATUS_OK, SOURCE_SOFT_STAGING, 1));
        pending[path].push_back(make_record(STATUS_OK, SOURCE_SOFT_STAGING, 191));
      end
      pending[path].push_back(make_record(STATUS_PROFILE_ERROR, SOURCE_NONE, 1023));
      pending[path].push_back(make_record(STATUS_FRAMING_ERROR, SOURCE_NONE, 1023));
      pending[path].push_back(make_record(STATUS_INVALID, SOURCE_NONE, 0, 1'b0));
      pending[path].push_back(make_record(STATUS_ABORTED, SOURCE_NONE, 45));
      if (path == PATH_SOFT) begin
        pending[path].push_back(make_record(STATUS_STATE_ERROR, SOURCE_NONE, 1023));
      end
    end
    wait_drained();
    read_all_registers();

    // Abort: in the cycle the record is taken, before the first beat, in the cycle of the first
    // beat, for a job without data, and for a record that does not own its tag
    abort_test(make_record(STATUS_OK, SOURCE_HARD_STAGING, 1023), 0);
    abort_test(make_record(STATUS_OK, SOURCE_ENC_STAGING, 500), 1);
    abort_test(make_record(STATUS_OK, SOURCE_SOFT_STAGING, 255), 0);
    abort_at_first_beat(make_record(STATUS_OK, SOURCE_SOFT_STAGING, 96));
    abort_test(make_record(STATUS_UNCORRECTABLE, SOURCE_READ0, 255), 2);
    abort_at_first_beat(make_record(STATUS_OK, SOURCE_HARD_STAGING, 64));
    abort_test(make_record(STATUS_FRAMING_ERROR, SOURCE_NONE, 63), 0);
    abort_test(make_record(STATUS_PROFILE_ERROR, SOURCE_NONE, 63), 1);
    abort_test(make_record(STATUS_OK, SOURCE_HARD_STAGING, 100, 1'b0), 0);
    abort_test(make_record(STATUS_OK, SOURCE_HARD_STAGING, 100, 1'b0), 1);

    // A counter clear and an interrupt clear in the cycle of a completion that updates them
    rec = make_record(STATUS_OK, SOURCE_HARD_STAGING, 96);
    rec.corrected = 11'd7;
    rec.up = 11'd3;
    write_at_handshake(rec, APB_ADDR_WIDTH'('h500 + rec.slot * 'h40), '0);
    stat_access(1'b0, APB_ADDR_WIDTH'('h500 + rec.slot * 'h40));
    rec = make_record(STATUS_UNCORRECTABLE, SOURCE_READ0, 96);
    write_at_handshake(rec, APB_ADDR_WIDTH'('h504 + rec.slot * 'h40), '0);
    stat_access(1'b0, APB_ADDR_WIDTH'('h504 + rec.slot * 'h40));
    rec = make_record(STATUS_OK, SOURCE_NONE, 0);
    rec.stage = STAGE_SOFT3;
    rec.iterations = 4'd5;
    write_at_handshake(rec, APB_ADDR_WIDTH'('h508 + rec.slot * 'h40 + 5 * 4), '0);
    stat_access(1'b0, APB_ADDR_WIDTH'('h508 + rec.slot * 'h40 + 5 * 4));
    stat_access(1'b1, 12'h404, 32'h0000_001F);
    write_at_handshake(make_record(STATUS_INVALID, SOURCE_NONE, 0, 1'b0), 12'h400, 32'h1F, 1'b1);
    stat_access(1'b0, 12'h400);
    stat_access(1'b1, 12'h400, 32'h0000_001F);
    stat_access(1'b0, 12'h400);
    wait_cycles(2);

    // Saturation of every counter kind
    rec = make_record(STATUS_OK, SOURCE_NONE, 0);
    saturation_slot = rec.slot;
    rec.corrected = 11'(MAX_N);
    rec.up = 11'(MAX_N);
    preset_counter(rec.slot, 12, 32'hFFFF_FF00);
    rec.stage = STAGE_SOFT1;
    rec.iterations = 4'd8;
    preset_counter(rec.slot, 0, 32'hFFFF_FF00);
    preset_counter(rec.slot, 10, 32'hFFFF_FFFF);
    pending[PATH_SOFT].push_back(rec);
    wait_drained();
    stat_access(1'b0, APB_ADDR_WIDTH'('h500 + rec.slot * 'h40));
    stat_access(1'b0, APB_ADDR_WIDTH'('h508 + rec.slot * 'h40 + 8 * 4));
    rec = make_record(STATUS_UNCORRECTABLE, SOURCE_READ0, 40);
    preset_counter(rec.slot, 1, 32'hFFFF_FFFE);
    pending[PATH_HARD].push_back(rec);
    pending[PATH_HARD].push_back(make_record(STATUS_UNCORRECTABLE, SOURCE_READ0, 40));
    pending[PATH_HARD][1].slot = rec.slot;
    wait_drained();
    stat_access(1'b0, APB_ADDR_WIDTH'('h504 + rec.slot * 'h40));
    if (model_uncorrectable[rec.slot] == 32'hFFFF_FFFF &&
        model_corrected[saturation_slot] == 32'hFFFF_FFFF &&
        model_histogram[saturation_slot][8] == 32'hFFFF_FFFF) begin
      cover_saturated++;
    end

    // Random traffic on both paths with back-pressure, aborts, register traffic and events
    tready_mode = READY_RANDOM;
    cpl_ready_mode = READY_RANDOM;
    offer_gap_max = 3;
    random_stat = 1'b1;
    random_events = 1'b1;
    random_aborts = 1'b1;
    random_state_errors = 1'b1;
    random_bounds = 1'b1;
    for (int unsigned job = 0; job < RANDOM_JOBS; job++) begin
      int unsigned path;
      path = $urandom_range(1, 0);
      pending[path].push_back(random_record(path));
      if (job % 50 == 49) begin
        stall_percent = $urandom_range(80, 0);
        offer_gap_max = $urandom_range(3, 0);
        while (pending[0].size() + pending[1].size() > 8) step();
      end
    end
    wait_drained();

    // Both paths always offering, full rate
    random_aborts = 1'b0;
    tready_mode = READY_ALWAYS;
    cpl_ready_mode = READY_ALWAYS;
    offer_gap_max = 0;
    for (int unsigned job = 0; job < 40; job++) begin
      pending[job%2].push_back(random_record(job % 2));
    end
    wait_drained();
    random_stat = 1'b0;
    random_events = 1'b0;
    random_state_errors = 1'b0;
    random_bounds = 1'b0;
    wait_cycles(2);
    read_all_registers();

    // Reset while a job streams, then an access and a job right after it
    tready_mode = READY_RANDOM;
    pending[PATH_HARD].push_back(make_record(STATUS_OK, SOURCE_HARD_STAGING, 1023));
    pending[PATH_SOFT].push_back(make_record(STATUS_OK, SOURCE_READ0, 1023));
    while (!(m_axis_tvalid && beats_seen > 4)) step();
    cover_reset_in_traffic++;
    apply_reset(3);
    read_all_registers();
    tready_mode = READY_ALWAYS;
    pending[PATH_SOFT].push_back(make_record(STATUS_OK, SOURCE_READ0, 700));
    pending[PATH_HARD].push_back(make_record(STATUS_UNCORRECTABLE, SOURCE_READ0, 64));
    wait_drained();

    finish_test();
  end

  task automatic finish_test();
    string missing = "";
    if (cover_alternate == 0) missing = {missing, " alternate"};
    if (cover_source[SOURCE_HARD_STAGING] == 0) missing = {missing, " hard_staging"};
    if (cover_source[SOURCE_ENC_STAGING] == 0) missing = {missing, " enc_staging"};
    if (cover_source[SOURCE_READ0] == 0) missing = {missing, " read0"};
    if (cover_source[SOURCE_SOFT_STAGING] == 0) missing = {missing, " soft_staging"};
    for (int status = STATUS_PROFILE_ERROR; status <= STATUS_STATE_ERROR; status++) begin
      if (cover_no_data[status] == 0) missing = {missing, $sformatf(" no_data_%0d", status)};
    end
    if (cover_abort_at_take == 0) missing = {missing, " abort_at_take"};
    if (cover_abort_before_beat == 0) missing = {missing, " abort_before_beat"};
    if (cover_abort_at_first_beat == 0) missing = {missing, " abort_at_first_beat"};
    if (cover_abort_no_data_at_take == 0) missing = {missing, " abort_no_data_at_take"};
    if (cover_abort_at_completion == 0) missing = {missing, " abort_at_completion"};
    if (cover_abort_not_owner == 0) missing = {missing, " abort_not_owner"};
    if (cover_abort_offered == 0) missing = {missing, " abort_offered"};
    if (cover_clear_with_update < 2) missing = {missing, " clear_with_update"};
    if (cover_irq_clear_with_event == 0) missing = {missing, " irq_clear_with_event"};
    if (cover_irq_high == 0) missing = {missing, " irq_high"};
    if (cover_irq_cleared == 0) missing = {missing, " irq_cleared"};
    if (cover_read_error == 0) missing = {missing, " read_error"};
    if (cover_write_error == 0) missing = {missing, " write_error"};
    if (cover_histogram == 0) missing = {missing, " histogram"};
    if (cover_saturated == 0) missing = {missing, " saturated"};
    if (cover_full_rate_jobs == 0) missing = {missing, " full_rate"};
    if (cover_stall == 0) missing = {missing, " stall"};
    if (cover_reset_in_traffic == 0) missing = {missing, " reset_in_traffic"};
    if (cover_state_errors < 100) missing = {missing, " state_errors"};
    if (cover_state_clear_with_update == 0) missing = {missing, " state_clear_with_update"};
    if (cover_state_clear_before_update == 0) missing = {missing, " state_clear_before_update"};
    if (cover_state_irq_clear_with_event == 0) missing = {missing, " state_irq_clear_with_event"};
    if (cover_state_saturated < 2) missing = {missing, " state_saturated"};
    if (cover_offset_write < 20) missing = {missing, " offset_write"};
    if (cover_offset_refused_range == 0) missing = {missing, " offset_refused_range"};
    if (cover_offset_refused_strobe == 0) missing = {missing, " offset_refused_strobe"};
    if (cover_accumulator_write == 0) missing = {missing, " accumulator_write"};
    if (cover_step_up < 20) missing = {missing, " step_up"};
    if (cover_step_down < 20) missing = {missing, " step_down"};
    if (cover_at_bound < 10) missing = {missing, " at_bound"};
    if (cover_stale < 5) missing = {missing, " stale"};
    if (cover_stale_while_held == 0) missing = {missing, " stale_while_held"};
    if (cover_stale_at_handshake == 0) missing = {missing, " stale_at_handshake"};
    if (cover_limit_zero < 5) missing = {missing, " limit_zero"};
    if (cover_write_meets_update == 0) missing = {missing, " write_meets_update"};
    if (cover_bound_clamp < 2) missing = {missing, " bound_clamp"};
    if (cover_bound_meets_step == 0) missing = {missing, " bound_meets_step"};
    if (cover_up_clear_with_update == 0) missing = {missing, " up_clear_with_update"};
    if (cover_up_saturated < 2) missing = {missing, " up_saturated"};
    if (cover_track_irq_clear_with_event == 0) missing = {missing, " track_irq_clear_with_event"};
    foreach (cover_restarts[count]) begin
      if (cover_restarts[count] == 0) missing = {missing, $sformatf(" restarts_%0d", count)};
    end
    if (missing != "") fail({"cases not reached:", missing});
    if (u_out.u_chk.failures != 0) begin
      fail($sformatf("%0d assertion failures", u_out.u_chk.failures));
    end
    if (u_out.u_track.u_chk.failures != 0) begin
      fail($sformatf("%0d tracker assertion failures", u_out.u_track.u_chk.failures));
    end
    $display("acf_out_tb: %0d completions, %0d checks, %0d errors", completions, checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED out");
    else $display("TEST FAILED out");
    $finish;
  endtask

endmodule

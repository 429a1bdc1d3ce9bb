// Top-level testbench of acf_top, driven by the script of one generated case
module acf_tb;

  localparam int MAX_STEPS = 16384;
  localparam longint WATCHDOG_CYCLES = 20000;
  localparam int NONE = 'hFFFF;
  localparam int DELTA_BIAS = 8;

  // Script step codes
  localparam int STEP_CMD = 'h01;
  localparam int STEP_SEND = 'h02;
  localparam int STEP_WAIT_CMD = 'h03;
  localparam int STEP_WAIT_CPL = 'h04;
  localparam int STEP_WAIT_IDLE = 'h05;
  localparam int STEP_WRITE = 'h06;
  localparam int STEP_READ = 'h07;
  localparam int STEP_DELAY = 'h08;
  localparam int STEP_RESET = 'h09;
  localparam int STEP_KNOBS = 'h0A;
  localparam int STEP_COMMIT = 'h0B;
  localparam int STEP_INJECT = 'h0C;
  localparam int STEP_ABORT = 'h0D;
  localparam int STEP_HOLD_CPL = 'h0E;
  localparam int STEP_SYNC_CMD = 'h0F;
  localparam int STEP_CLEAR_SYNC = 'h10;
  localparam int STEP_CHECK_IRQ = 'h11;
  localparam int STEP_MARK = 'h12;
  localparam int STEP_COMMIT_SYNC = 'h13;
  localparam int STEP_CHECK_PENDING = 'h14;
  localparam int STEP_ABORT_SYNC = 'h15;
  localparam int STEP_LOST_WINDOW = 'h16;
  localparam int STEP_LOST_CHECK = 'h17;
  localparam int STEP_STRAY_SYNC = 'h18;
  localparam int STEP_CHECK_ADMITTED = 'h19;
  localparam int STEP_WAIT_INPUT = 'h1A;
  localparam int STEP_LATENCY = 'h1B;
  localparam int STEP_ITERATIVE_THROUGHPUT = 'h1C;
  localparam int STEP_POLL = 'h1D;
  localparam int STEP_STATE_INJECT_AT = 'h1E;
  localparam int STEP_WRITE_AT = 'h1F;
  localparam int STEP_NEXT_PART = 'h20;
  localparam int STEP_FORCE_OFFSET = 'h21;
  localparam int STEP_CHECK_OFFSET = 'h22;
  localparam int STEP_TIMED_WRITE = 'h23;
  localparam int STEP_CHECK_STEPS = 'h24;
  localparam int STEP_FORCE_LLR = 'h25;
  localparam int STEP_RESTART_COST = 'h26;
  localparam int STEP_FLIP_ACCESS = 'h27;
  localparam int STEP_IRQ_LAG = 'h28;
  localparam int STEP_FLIP_LAG = 'h29;
  localparam int STEP_FIRST_ACCESS = 'h2A;
  localparam int STEP_END = 'hFF;

  // Input windows of the commit measurement
  localparam int WINDOW_BASELINE = 0;
  localparam int WINDOW_IMMEDIATE = 1;
  localparam int WINDOW_PENDING = 2;

  // Expected PSLVERR and read checks
  localparam int ERR_TRACKED = 2;
  localparam int TRACK_DROP_COUNT = 1;
  localparam int TRACK_CORRECTED = 2;
  localparam int TRACK_UNCORRECTABLE = 3;
  localparam int TRACK_IRQ_STATUS = 4;
  localparam int TRACK_IRQ_ENABLE = 5;
  localparam int TRACK_LIVE = 6;
  localparam int TRACK_COMMIT_STATUS = 7;
  localparam int TRACK_HISTOGRAM = 8;
  localparam int TRACK_STATUS = 9;
  localparam int TRACK_STATE_ERRORS = 10;
  localparam int TRACK_STATE_LAST = 11;
  localparam int TRACK_OFFSET_VALUE = 12;
  localparam int TRACK_ACCUMULATOR_VALUE = 13;
  localparam int TRACK_UP_COUNT = 14;

  localparam logic [11:0] REG_ABORT = 12'h008;
  localparam logic [11:0] REG_COMMIT = 12'h00C;
  localparam logic [11:0] REG_PARITY_INJECT = 12'h014;
  localparam logic [11:0] REG_STATE_INJECT = 12'h020;

  // Events of a job that a timed state injection or write counts from
  localparam int AFTER_CLOSE = 0;
  localparam int AFTER_OUTPUT = 1;
  localparam int AFTER_COMPLETION = 2;
  localparam int AFTER_ADMISSION = 3;

  // Stored offsets of the tracker: eight slots of an 8-bit offset and its four check bits
  localparam int OFFSET_SLOTS = 8;
  localparam int OFFSET_CODE_BITS = 12;
  localparam int EVERY_SLOT = 8;

  // Working LLR rings: one per context, a slot per position of the longest code
  localparam int LLR_CONTEXTS = 3;
  localparam int LLR_RING_SLOTS = 1023;
  localparam int LLR_MOVE_TIMEOUT = 20000;

  // Ports of acf_top
  logic        clk;
  logic        rst_n;
  logic [11:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        cmd_valid;
  logic        cmd_ready;
  logic [ 7:0] cmd_tag;
  logic [ 2:0] cmd_slot;
  logic [ 1:0] cmd_reads;
  logic [ 1:0] cmd_op;
  logic [31:0] s_axis_tdata;
  logic        s_axis_tvalid;
  logic        s_axis_tready;
  logic        s_axis_tlast;
  logic [10:0] s_axis_tuser;
  logic [31:0] m_axis_tdata;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic        m_axis_tlast;
  logic [ 7:0] m_axis_tuser;
  logic        cpl_valid;
  logic        cpl_ready;
  logic [ 7:0] cpl_tag;
  logic [ 2:0] cpl_status;
  logic        cpl_retry;
  logic [ 1:0] cpl_stage;
  logic [ 3:0] cpl_iterations;
  logic [10:0] cpl_corrected;
  logic [10:0] cpl_up;
  logic [ 2:0] cpl_slot;
  logic        cpl_bank;
  logic [ 1:0] cpl_restarts;
  logic [63:0] read_offset;
  logic        irq;

  // Testbench wiring
  logic [63:0] cycle;
  int          cmd_job;
  int          beat_item;
  int          beat_index;
  logic        beat_stray;
  logic        beat_stray_wait;
  int          gate_job;
  logic        gate_open;
  int          skip_job;
  logic        gate_skip;
  int          offset_job;
  int          offset_value;
  int          in_gap = 0;
  int          out_stall = 0;
  int          cpl_stall = 0;
  int          cmd_gap = 0;
  logic        cpl_hold = 1'b0;
  logic        cpl_force = 1'b0;

  acf_tb_clock u_clock (
      .clk  (clk),
      .rst_n(rst_n)
  );

  acf_tb_apb_master u_apb (
      .clk    (clk),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

  acf_tb_cmd_agent u_cmd (
      .clk        (clk),
      .rst_n      (rst_n),
      .gap_percent(cmd_gap),
      .cmd_valid  (cmd_valid),
      .cmd_ready  (cmd_ready),
      .cmd_tag    (cmd_tag),
      .cmd_slot   (cmd_slot),
      .cmd_reads  (cmd_reads),
      .cmd_op     (cmd_op),
      .current_job(cmd_job)
  );

  acf_tb_cpl_agent u_cpl (
      .clk          (clk),
      .rst_n        (rst_n),
      .stall_percent(cpl_stall),
      .hold         (cpl_hold),
      .force_ready  (cpl_force),
      .cpl_ready    (cpl_ready)
  );

  acf_tb_axis_sink u_sink (
      .clk          (clk),
      .rst_n        (rst_n),
      .stall_percent(out_stall),
      .tready       (m_axis_tready)
  );

  acf_tb_flash u_flash (
      .clk            (clk),
      .rst_n          (rst_n),
      .gap_percent    (in_gap),
      .tdata          (s_axis_tdata),
      .tvalid         (s_axis_tvalid),
      .tready         (s_axis_tready),
      .tlast          (s_axis_tlast),
      .tuser          (s_axis_tuser),
      .beat_item      (beat_item),
      .beat_index     (beat_index),
      .beat_stray     (beat_stray),
      .beat_stray_wait(beat_stray_wait),
      .gate_job       (gate_job),
      .gate_open      (gate_open),
      .skip_job       (skip_job),
      .gate_skip      (gate_skip),
      .read_offset    (read_offset),
      .offset_job     (offset_job),
      .offset_value   (offset_value)
  );

  acf_tb_scoreboard #(
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_sb (
      .clk            (clk),
      .rst_n          (rst_n),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pready         (pready),
      .prdata         (prdata),
      .pslverr        (pslverr),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd_tag        (cmd_tag),
      .cmd_slot       (cmd_slot),
      .cmd_reads      (cmd_reads),
      .cmd_op         (cmd_op),
      .cmd_job        (cmd_job),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .beat_item      (beat_item),
      .beat_index     (beat_index),
      .beat_stray     (beat_stray),
      .beat_stray_wait(beat_stray_wait),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tuser   (m_axis_tuser),
      .cpl_valid      (cpl_valid),
      .cpl_ready      (cpl_ready),
      .cpl_tag        (cpl_tag),
      .cpl_status     (cpl_status),
      .cpl_retry      (cpl_retry),
      .cpl_stage      (cpl_stage),
      .cpl_iterations (cpl_iterations),
      .cpl_corrected  (cpl_corrected),
      .cpl_up         (cpl_up),
      .cpl_slot       (cpl_slot),
      .cpl_bank       (cpl_bank),
      .cpl_restarts   (cpl_restarts),
      .read_offset    (read_offset),
      .offset_job     (offset_job),
      .offset_value   (offset_value),
      .gate_job       (gate_job),
      .gate_open      (gate_open),
      .skip_job       (skip_job),
      .gate_skip      (gate_skip),
      .cycle          (cycle)
  );

  acf_tb_port_checker u_ports (
      .clk           (clk),
      .rst_n         (rst_n),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .cmd_valid     (cmd_valid),
      .cmd_ready     (cmd_ready),
      .cmd_tag       (cmd_tag),
      .cmd_slot      (cmd_slot),
      .cmd_reads     (cmd_reads),
      .cmd_op        (cmd_op),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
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
      .irq           (irq)
  );

  acf_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .cmd_valid     (cmd_valid),
      .cmd_ready     (cmd_ready),
      .cmd_tag       (cmd_tag),
      .cmd_slot      (cmd_slot),
      .cmd_reads     (cmd_reads),
      .cmd_op        (cmd_op),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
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
      .irq           (irq)
  );

  // Script
  int step_code[MAX_STEPS];
  int step_arg[MAX_STEPS][5];
  int step_count = 0;
  string test_name;
  string case_dir;
  longint max_cycles = 20_000_000;
  int errors = 0;
  int checks = 0;
  int window_kind[$];
  int window_first[$];
  int window_last[$];
  logic part_loaded = 1'b0;

  function automatic void fail(input string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  function automatic void check(input logic ok, input string message);
    checks++;
    if (!ok) fail(message);
  endfunction

  function automatic void load_script(input string dir);
    int fd;
    int f[6];
    string name;
    fd = $fopen({dir, "/script.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/script.txt", dir);
    step_count = 0;
    while ($fscanf(
        fd, "%h %h %h %h %h %h\n", f[0], f[1], f[2], f[3], f[4], f[5]
    ) == 6) begin
      if (step_count >= MAX_STEPS) $fatal(1, "script too long");
      step_code[step_count] = f[0];
      for (int i = 0; i < 5; i++) step_arg[step_count][i] = f[i+1];
      step_count++;
    end
    $fclose(fd);
    fd = $fopen({dir, "/test.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/test.txt", dir);
    if ($fscanf(fd, "%s", name) != 1 || name != test_name) begin
      $fatal(1, "the case in %s was written for test '%s', not '%s'", dir, name, test_name);
    end
    $fclose(fd);
  endfunction

  // Waiting, with a bound on cycles in which no port moves
  task automatic wait_for_progress(input string what);
    @(posedge clk);
    if (longint'(cycle) - u_sb.last_progress > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no transfer on any port for %0d cycles while waiting for %s",
             WATCHDOG_CYCLES, what);
    end
  endtask

  // Lets the monitors finish the edge that the caller resumed on
  task automatic settle();
    #1;
  endtask

  task automatic wait_idle();
    forever begin
      while (!(u_cmd.idle() && u_flash.idle() && u_sb.all_done())) wait_for_progress("idle");
      // Let pending commits and interrupt events settle
      repeat (4) @(posedge clk);
      if (u_cmd.idle() && u_flash.idle() && u_sb.all_done()) break;
    end
  endtask

  function automatic void push_command(input int job);
    u_cmd.push(job, 8'(u_sb.j_tag[job]), 3'(u_sb.j_slot[job]), 2'(u_sb.j_reads[job]),
               2'(u_sb.j_op[job]));
  endfunction

  function automatic void present_command(input int job);
    u_cmd.present_next(job, 8'(u_sb.j_tag[job]), 3'(u_sb.j_slot[job]), 2'(u_sb.j_reads[job]),
                       2'(u_sb.j_op[job]));
  endfunction

  function automatic logic check_error(input int expected, input logic seen, input string what);
    if (expected == ERR_TRACKED) return 1'b1;
    check(seen == expected[0], $sformatf("%s: PSLVERR %0d, expected %0d", what, seen, expected));
    return seen == expected[0];
  endfunction

  function automatic logic [31:0] tracked_value(input int kind, input int slot, input int index,
                                                output logic known);
    known = 1'b1;
    case (kind)
      TRACK_DROP_COUNT: return 32'(u_sb.drop_count);
      TRACK_CORRECTED: return u_sb.read_corrected;
      TRACK_UNCORRECTABLE: return 32'(u_sb.uncorrectable_count[slot]);
      TRACK_IRQ_STATUS:
      return 32'({u_sb.read_irq_track, u_sb.state_irq == 1, u_sb.irq_status[4:0]});
      TRACK_IRQ_ENABLE: return 32'(u_sb.irq_enable);
      TRACK_LIVE: return 32'(u_sb.live_value(slot));
      TRACK_COMMIT_STATUS: return 32'(u_sb.commit_status_value());
      TRACK_HISTOGRAM: return 32'(u_sb.histogram_count[slot][index]);
      TRACK_OFFSET_VALUE, TRACK_ACCUMULATOR_VALUE, TRACK_UP_COUNT: return u_sb.read_expected;
      TRACK_STATUS: begin
        known = u_sb.all_done() && u_cmd.idle();
        return 32'(0);
      end
      default: begin
        known = 1'b0;
        return 32'(0);
      end
    endcase
  endfunction

  // Steps
  task automatic do_write(input int addr, input int data, input int strb, input int expected,
                          input int wait_states);
    logic error;
    u_apb.write(12'(addr), 32'(data), strb[3:0], wait_states, error);
    void'(check_error(expected, error, $sformatf("write %08h to %03h", data, addr)));
  endtask

  task automatic do_read(input int addr, input int value, input int mask, input int flags,
                         input int wait_states);
    logic [31:0] data;
    logic [31:0] tracked;
    logic error;
    logic known;
    u_apb.read(12'(addr), wait_states, data, error);
    void'(check_error(flags & 3, error, $sformatf("read of %03h", addr)));
    if (flags[2]) begin
      check((data & 32'(mask)) == (32'(value) & 32'(mask)), $sformatf(
            "read of %03h: %08h, expected %08h", addr, data, value));
    end
    if (((flags >> 4) & 'hF) == TRACK_STATE_ERRORS || ((flags >> 4) & 'hF) == TRACK_STATE_LAST) begin
      settle();
      check(u_sb.state_read_ok((flags >> 4) & 'hF, (flags >> 8) & 7, data, known), $sformatf(
            "read of %03h: %08h is outside the testbench's view", addr, data));
    end else if (((flags >> 4) & 'hF) == TRACK_IRQ_STATUS) begin
      settle();
      tracked = tracked_value(TRACK_IRQ_STATUS, 0, 0, known);
      check((data & 32'(u_sb.irq_known_mask())) == (tracked & 32'(u_sb.irq_known_mask())), $sformatf(
            "read of %03h: %08h, the testbench's view is %08h under %02h",
            addr,
            data,
            tracked,
            u_sb.irq_known_mask()
            ));
    end else if (((flags >> 4) & 'hF) != 0) begin
      settle();
      tracked = tracked_value((flags >> 4) & 'hF, (flags >> 8) & 7, (flags >> 12) & 'hF, known);
      if (known) begin
        check(data == tracked, $sformatf(
              "read of %03h: %08h, the testbench's view is %08h", addr, data, tracked));
      end else if (((flags >> 4) & 'hF) == TRACK_STATUS) begin
        check_status_bounds(data);
      end
    end
  endtask

  // STATUS under traffic. The pending queue holds 16 and there are four job indices, and
  // together they hold no more jobs than are admitted and not yet completed. We allow the
  // register to lag completions by up to four cycles.
  function automatic void check_status_bounds(input logic [31:0] data);
    int pending = int'(data[4:0]);
    int holding = int'(data[10:8]);
    int live = u_sb.order.size() + u_sb.completions_since(longint'(cycle) - 4);
    check(pending <= 16 && holding <= 4 && pending + holding <= live, $sformatf(
          "STATUS %08h: %0d pending and %0d holding an index with %0d jobs live",
          data,
          pending,
          holding,
          live
          ));
  endfunction

  // Registers from 0x400 to 0x7FF answer with one wait state, all others with none
  function automatic int wait_states_of(input int addr);
    return addr >= 'h400 && addr < 'h800 ? 1 : 0;
  endfunction

  // Profile access of the next reset, armed by a FIRST_ACCESS step
  logic        first_armed = 1'b0;
  logic [11:0] first_addr;
  logic        first_write;
  logic [ 3:0] first_strb;
  logic        first_late;
  logic [31:0] first_data;
  logic [31:0] first_value;
  int          first_error;

  task automatic do_reset(input int cycles, input int job, input int read_addr,
                          input int read_value, input int first_item);
    logic [31:0] data;
    logic error;
    @(posedge clk);
    u_clock.begin_reset();
    repeat (cycles > 1 ? cycles - 1 : 0) @(posedge clk);
    if (job != NONE) begin
      u_cmd.push_after_reset(job, 8'(u_sb.j_tag[job]), 3'(u_sb.j_slot[job]), 2'(u_sb.j_reads[job]),
                             2'(u_sb.j_op[job]));
      u_sb.expect_first_cycle_command(job);
    end
    if (first_item != NONE) begin
      u_flash.present_after_reset(first_item);
      u_sb.expect_first_cycle_beat(first_item);
    end
    if (read_addr != 'hFFF) u_apb.setup(12'(read_addr), 1'b0, '0, '0);
    else if (first_armed && !first_late) u_apb.setup(first_addr, first_write, first_data, first_strb);
    @(posedge clk);
    u_clock.end_reset();
    if (read_addr != 'hFFF) begin
      // The setup phase was in the last reset cycle, so the access is the first cycle after it
      u_apb.access(wait_states_of(read_addr), data, error);
      check(!error && data == 32'(read_value), $sformatf(
            "read of %03h in the first cycle after reset: %08h, PSLVERR %0d", read_addr, data, error
            ));
    end else if (first_armed) begin
      first_profile_access();
    end else begin
      @(posedge clk);
    end
  endtask

  // Runs right after the last reset edge. A late access has its setup phase in the first cycle
  // after reset and its access phase in the second.
  task automatic first_profile_access();
    logic   [31:0] data;
    logic          error;
    longint        access_cycle;
    string         what;
    first_armed = 1'b0;
    if (first_late) begin
      u_apb.setup(first_addr, first_write, first_data, first_strb);
      @(posedge clk);
    end
    u_apb.access(0, data, error);
    settle();
    access_cycle = u_sb.last_reset_cycle + (first_late ? 2 : 1);
    what = $sformatf("%s %03h with setup phase in the %s", first_write ? "write of" : "read of",
                     first_addr, first_late ? "first cycle after reset" : "last reset cycle");
    check(u_sb.last_access_cycle == access_cycle, $sformatf(
          "%s: access cycle %0d, expected %0d", what, u_sb.last_access_cycle, access_cycle));
    void'(check_error(first_error, error, what));
    if (!first_write) begin
      check(data == first_value, $sformatf("%s: %08h, expected %08h", what, data, first_value));
    end
    $display("[%0d] %s, %s %08h, PSLVERR %0d", cycle, what, first_write ? "data" : "read", first_write ?
             first_data : data, error);
  endtask

  // Timed steps change their signals one time step after an edge, so nothing races the edge
  // itself. A command asked for after edge r is accepted at edge r + 2 at the earliest, and
  // cpl_ready raised after edge f completes the handshake at edge f + 1.
  task automatic do_sync_command(input int job, input int owner_tag, input int delta);
    int force_at = delta < 1 ? 1 - delta : 0;
    int request_at = force_at - 1 + delta;
    while (!u_cmd.idle()) wait_for_progress("the command port");
    do wait_for_progress("the held completion"); while (!(cpl_valid && int'(cpl_tag) == owner_tag));
    for (int offset = 0; offset <= (force_at > request_at ? force_at : request_at); offset++) begin
      #1;
      if (offset == force_at) cpl_force = 1'b1;
      if (offset == request_at) present_command(job);
      @(posedge clk);
      if (offset >= force_at) begin
        #1;
        cpl_force = 1'b0;
      end
    end
    while (!u_sb.job_admitted(job)) wait_for_progress("the timed command");
  endtask

  // The write completes at edge e3 (setup, one wait state); the held completion is released so
  // that its handshake falls lag cycles before that
  task automatic do_clear_sync(input int addr, input int data, input int lag);
    logic error;
    int   force_at = 2 - lag;
    int   write_at = 0;
    if (force_at < 0) begin
      write_at = -force_at;
      force_at = 0;
    end
    do wait_for_progress("a held completion"); while (!cpl_valid);
    fork
      begin
        repeat (write_at) @(posedge clk);
        u_apb.write(12'(addr), 32'(data), 4'hF, 1, error);
      end
      release_held(force_at);
    join
    check(!error, $sformatf("timed clear of %03h was refused", addr));
  endtask

  // A write whose access completes delta cycles before the handshake of the job's command
  task automatic do_write_sync(input int addr, input int data, input int job, input int delta,
                               output logic error);
    int cmd_at = delta > 0 ? delta : 0;
    int write_at = delta < 0 ? -delta : 0;
    while (!u_cmd.idle()) wait_for_progress("the command port");
    fork
      begin
        repeat (write_at) @(posedge clk);
        u_apb.write(12'(addr), 32'(data), 4'hF, 0, error);
      end
      begin
        repeat (cmd_at) @(posedge clk);
        #1;
        present_command(job);
      end
    join
    while (!u_sb.job_admitted(job)) wait_for_progress("the command of a timed write");
  endtask

  task automatic do_throughput(input int bits, input int minimum_x100);
    longint span = u_sb.last_completion - u_sb.first_cmd_after_mark + 1;
    real rate;
    if (u_sb.first_cmd_after_mark < 0 || span <= 0) begin
      fail("throughput: no command after the start mark");
      return;
    end
    rate = real'(bits) / real'(span);
    $display("THROUGHPUT code_bits_per_cycle=%0.2f", rate);
    $display("throughput: %0d code bits in %0d cycles, first command to last completion", bits,
             span);
    check(rate * 100.0 >= real'(minimum_x100), $sformatf(
          "throughput %0.2f code bits per cycle is below %0.2f", rate, real'(minimum_x100) / 100.0
          ));
  endtask

  function automatic string policy_name(input int policy);
    string name = "";
    string stages[3] = '{"HARD", "SOFT1", "SOFT3"};
    for (int bit_index = 0; bit_index < 3; bit_index++) begin
      if (policy[bit_index]) name = name == "" ? stages[bit_index] : {name, "+", stages[bit_index]};
    end
    return name == "" ? "NONE" : name;
  endfunction

  function automatic string algorithm_name(input int algorithm);
    return algorithm == 0 ? "minsum" : "table";
  endfunction

  // Cycles from the handshake of a lone job's last input beat to its completion handshake
  function automatic void lone_latency(input int job, input int policy, input int kmax,
                                       input int limit, input int algorithm);
    longint cycles;
    string  name = policy_name(policy);
    if (!(u_sb.s_completed[job] && u_sb.s_closed[job])) begin
      fail($sformatf("latency: job %0d has not completed", job));
      return;
    end
    cycles = u_sb.s_complete_cycle[job] - u_sb.s_close_cycle[job];
    $display("LONE_LATENCY policy=%s kmax=%0d cycles=%0d algorithm=%s", name, kmax, cycles,
             algorithm_name(algorithm));
    check(u_sb.s_iterations[job] == kmax, $sformatf(
          "latency: job %0d ran %0d iterations, not %0d", job, u_sb.s_iterations[job], kmax));
    if (limit > 0) begin
      check(cycles <= longint'(limit), $sformatf(
            "lone latency of %0d cycles under %s at Kmax %0d is over %0d", cycles, name, kmax, limit
            ));
    end
  endfunction

  // Cycles that one restart added to a lone job, against a lone job of the same word without the
  // error. A restart repeats the stage start, the load and the phases, so it costs at most the
  // clean job's latency, which holds the whole stage and its output. An error found by phase p
  // (2i - 1 the line phase of iteration i, 2i its bit phase) runs p - 1 phases of at least S groups
  // more than one found by the first line phase, and two fewer than one found by phase p + 2, so
  // the window tells p from its neighbours of the same kind.
  function automatic void restart_cost(input int clean, input int upset, input int first,
                                       input int phase, input int groups);
    longint clean_cycles;
    longint cycles;
    longint cost;
    longint first_cost;
    longint least;
    longint later;
    string  name;
    for (int index = 0; index < 3; index++) begin
      int job = index == 0 ? clean : index == 1 ? upset : first;
      if (job == NONE) continue;
      if (!(u_sb.s_completed[job] && u_sb.s_closed[job])) begin
        fail($sformatf("restart cost: job %0d has not completed", job));
        return;
      end
    end
    clean_cycles = u_sb.s_complete_cycle[clean] - u_sb.s_close_cycle[clean];
    cycles = u_sb.s_complete_cycle[upset] - u_sb.s_close_cycle[upset];
    cost = cycles - clean_cycles;
    name = phase % 2 != 0 ? $sformatf("line%0d", (phase + 1) / 2) : $sformatf("bit%0d", phase / 2);
    least = longint'(groups);
    later = clean_cycles + 1;
    if (first != NONE) begin
      first_cost = u_sb.s_complete_cycle[first] - u_sb.s_close_cycle[first] - clean_cycles;
      least = first_cost + (longint'(phase) - 1) * longint'(groups);
      later = first_cost + (longint'(phase) + 1) * longint'(groups);
    end
    $display("RESTART_COST found_by=%s cycles=%0d latency=%0d clean=%0d least=%0d", name, cost,
             cycles, clean_cycles, least);
    check(u_sb.s_restarts[clean] == 0, $sformatf(
          "restart cost: the clean job %0d made %0d restarts", clean, u_sb.s_restarts[clean]));
    check(u_sb.s_restarts[upset] == 1, $sformatf(
          "restart cost: job %0d made %0d restarts, not 1", upset, u_sb.s_restarts[upset]));
    if (first != NONE) begin
      check(u_sb.s_restarts[first] == 1, $sformatf(
            "restart cost: job %0d made %0d restarts, not 1", first, u_sb.s_restarts[first]));
    end
    check(cost <= clean_cycles, $sformatf(
          "restart cost of %0d cycles (%s) is over the %0d cycles of the job without the error",
          cost,
          name,
          clean_cycles
          ));
    check(cost >= least && cost < later, $sformatf(
          "restart cost of %0d cycles does not place the error in %s (%0d to %0d cycles)",
          cost,
          name,
          least,
          later - 1
          ));
  endfunction

  // Average completion spacing over the jobs first to last, which all run the same count of
  // iterations. The last argument holds CONTEXTS in [3:0] and the jobs' algorithm in bit 4.
  function automatic void iterative_throughput(
      input int first, input int last, input int iterations, input int limit, input int setting);
    real per_codeword;
    real with_fill;
    int  contexts = setting & 'hF;
    int  algorithm = (setting >> 4) & 1;
    if (last <= first) begin
      fail("iterative throughput: the window needs at least two jobs");
      return;
    end
    for (int job = first; job <= last; job++) begin
      if (!u_sb.s_completed[job]) begin
        fail($sformatf("iterative throughput: job %0d has not completed", job));
        return;
      end
      check(u_sb.s_iterations[job] == iterations, $sformatf(
            "iterative throughput: job %0d ran %0d iterations, not %0d",
            job,
            u_sb.s_iterations[job],
            iterations
            ));
    end
    per_codeword = real'(u_sb.s_complete_cycle[last] - u_sb.s_complete_cycle[first]) /
        real'(last - first);
    with_fill = real'(u_sb.s_complete_cycle[last] - u_sb.s_admit_cycle[first] + 1) /
        real'(last - first + 1);
    $display("ITERATIVE_THROUGHPUT contexts=%0d cycles_per_codeword=%0.1f algorithm=%s", contexts,
             per_codeword, algorithm_name(algorithm));
    $display("iterative throughput: %0d jobs, %0d cycles from the first to the last completion",
             last - first + 1, u_sb.s_complete_cycle[last] - u_sb.s_complete_cycle[first]);
    $display("iterative throughput: %0.1f cycles per job from the first command handshake",
             with_fill);
    check(per_codeword <= real'(limit), $sformatf(
          "iterative path takes %0.1f cycles per codeword with CONTEXTS %0d in %s mode, over %0d",
          per_codeword,
          contexts,
          algorithm_name(algorithm),
          limit
          ));
  endfunction

  // Input cycles lost between the close of the job before first and the close of last
  function automatic longint lost_cycles(input int first, input int last);
    return (u_sb.s_close_cycle[last] - u_sb.s_close_cycle[first-1]) -
        (u_sb.s_close_beats[last] - u_sb.s_close_beats[first-1]);
  endfunction

  // The least and the most that any run of length jobs in a baseline window loses
  function automatic longint baseline_loss(input int length, output longint least);
    longint worst = -1;
    least = -1;
    foreach (window_kind[w]) begin
      if (window_kind[w] != WINDOW_BASELINE) continue;
      for (int first = window_first[w]; first + length - 1 <= window_last[w]; first++) begin
        longint lost = lost_cycles(first, first + length - 1);
        if (lost > worst) worst = lost;
        if (least < 0 || lost < least) least = lost;
      end
    end
    return worst;
  endfunction

  function automatic void lost_check();
    longint immediate = 0;
    longint pending = 0;
    int measured = 0;
    foreach (window_kind[w]) begin
      int first = window_first[w];
      int last = window_last[w];
      longint lost;
      longint allowed;
      longint least;
      longint excess;
      if (!(u_sb.s_closed[first-1] && u_sb.s_closed[last])) begin
        fail($sformatf("input window of jobs %0d to %0d never closed", first, last));
        continue;
      end
      lost = lost_cycles(first, last);
      if (window_kind[w] == WINDOW_BASELINE) begin
        $display("input window %0d, jobs %0d to %0d without commits: %0d cycles lost", w, first,
                 last, lost);
        continue;
      end
      allowed = baseline_loss(last - first + 1, least);
      if (allowed < 0) begin
        fail($sformatf("no baseline window is %0d jobs long", last - first + 1));
        continue;
      end
      excess = lost > allowed ? lost - allowed : 0;
      measured++;
      $display("input window %0d, jobs %0d to %0d (cycles %0d to %0d), %s commit: %0d lost", w,
               first, last, u_sb.s_close_cycle[first-1], u_sb.s_close_cycle[last],
               window_kind[w] == WINDOW_IMMEDIATE ? "immediate" : "pending", lost);
      $display("  runs of as many jobs without commits lose %0d to %0d", least, allowed);
      if (window_kind[w] == WINDOW_IMMEDIATE) begin
        immediate += excess;
        check(excess == 0, $sformatf(
              "a commit that flips at once cost %0d input cycles in jobs %0d to %0d",
              excess,
              first,
              last
              ));
      end else if (window_kind[w] == WINDOW_PENDING) begin
        pending += excess;
      end else begin
        fail($sformatf("input window %0d has an unknown kind %0d", w, window_kind[w]));
      end
    end
    check(measured > 0, "no commit window was measured");
    $display("COMMIT_IDLE_CYCLES immediate=%0d pending=%0d", immediate, pending);
  endfunction

  // A write whose access phase starts offset cycles before the stray beat of item is taken;
  // the flash model presents a released beat one edge after the release
  task automatic do_stray_sync(input int addr, input int data, input int item, input int offset,
                               input int wait_states);
    logic error;
    int   write_at = offset < 0 ? -offset : 0;
    int   release_at = offset > 0 ? offset : 0;
    while (!u_flash.idle()) wait_for_progress("the input stream");
    fork
      begin
        repeat (write_at) @(posedge clk);
        u_apb.write(12'(addr), 32'(data), 4'hF, wait_states, error);
      end
      begin
        repeat (release_at) @(posedge clk);
        #1;
        u_flash.release_items(item);
      end
    join
    check(!error, $sformatf("timed write of %03h was refused", addr));
    while (!u_flash.idle()) wait_for_progress("the timed stray beat");
    settle();
    $display("[%0d] stray beat taken %0d cycles after the first access cycle of the write to %03h",
             cycle, u_sb.last_stray_cycle - u_sb.last_access_cycle, addr);
  endtask

  // The irq line, where the unsettled STATE bit could change it
  function automatic void check_irq_line();
    logic [6:0] status = {u_sb.irq_status[6], u_sb.state_irq == 1, u_sb.irq_status[4:0]};
    logic [6:0] known = u_sb.irq_known_mask();
    logic low = |(status & known & u_sb.irq_enable);
    logic high = |((status | ~known) & u_sb.irq_enable);
    check(irq == low || irq == high, $sformatf(
          "irq %0d with status %02h (known %02h) and enable %02h", irq, status, known, u_sb.irq_enable
          ));
  endfunction

  task automatic do_poll(input int addr, input int value, input int mask, input int timeout,
                         input int wait_states);
    logic [31:0] data;
    logic error;
    longint start = longint'(cycle);
    forever begin
      u_apb.read(12'(addr), wait_states, data, error);
      if ((data & 32'(mask)) == (32'(value) & 32'(mask))) break;
      if (longint'(cycle) - start > longint'(timeout)) break;
    end
    check((data & 32'(mask)) == (32'(value) & 32'(mask)), $sformatf(
          "poll of %03h: %08h after %0d cycles, waiting for %08h under %08h",
          addr,
          data,
          longint'(cycle) - start,
          value,
          mask
          ));
    $display("[%0d] poll of %03h done after %0d cycles", cycle, addr, longint'(cycle) - start);
  endtask

  // Cycle in which the script reached the last timed write
  longint timed_step_reached;

  // Waits for the cycle offset cycles after an event of the job, and returns the event's cycle.
  // We settle after every edge, because the scoreboard takes the event at the same edge as we wake
  // on, and the simulator may run us first.
  task automatic wait_after_event(input int job, input int event_kind, input int offset,
                                  output longint origin);
    timed_step_reached = longint'(cycle);
    if (offset < 1) begin
      $fatal(1, "a timed write %0d cycles after event %0d of job %0d", offset, event_kind, job);
    end
    settle();
    case (event_kind)
      AFTER_CLOSE: begin
        while (!u_sb.s_closed[job]) begin
          wait_for_progress($sformatf("the passes of job %0d", job));
          settle();
        end
        origin = u_sb.s_close_cycle[job];
      end
      AFTER_OUTPUT: begin
        while (!u_sb.s_presented[job]) begin
          wait_for_progress($sformatf("the output of job %0d", job));
          settle();
        end
        origin = u_sb.s_present_cycle[job];
      end
      default: begin
        while (!u_sb.s_completed[job]) begin
          wait_for_progress($sformatf("the completion of job %0d", job));
          settle();
        end
        origin = u_sb.s_complete_cycle[job];
      end
    endcase
    while (longint'(cycle) < origin + longint'(offset)) begin
      @(posedge clk);
      settle();
    end
  endtask

  // The setup phase of a timed write is offset cycles after the event, so its only access cycle,
  // in which the write acts, is one cycle later
  task automatic check_timed_access(input int addr, input int data, input int job,
                                    input int event_kind, input int offset, input longint origin);
    longint lag;
    settle();
    lag = u_sb.last_access_cycle - origin;
    $display("[%0d] write %08h to %03h, access cycle %0d cycles after event %0d of job %0d", cycle,
             data, addr, lag, event_kind, job);
    check(lag == longint'(offset) + 1, $sformatf(
          {"timed write of %03h: access cycle %0d cycles after event %0d of job %0d, not %0d ",
           "(the script reached the step %0d cycles after the event)"},
          addr,
          lag,
          event_kind,
          job,
          offset + 1,
          timed_step_reached - origin
          ));
  endtask

  // A STATE_INJECT write whose setup phase starts offset cycles after an event of the job
  task automatic do_state_inject_at(input int value, input int job, input int event_kind,
                                    input int offset);
    longint origin;
    logic   error;
    wait_after_event(job, event_kind, offset, origin);
    u_apb.write(REG_STATE_INJECT, 32'(value), 4'hF, 0, error);
    check(!error, $sformatf("timed STATE_INJECT %08h was refused", value));
    check_timed_access(int'(REG_STATE_INJECT), value, job, event_kind, offset, origin);
  endtask

  // A write with no wait states whose setup phase starts offset cycles after an event of the job
  task automatic do_write_at(input int addr, input int data, input int job, input int event_kind,
                             input int offset);
    longint origin;
    logic   error;
    wait_after_event(job, event_kind, offset, origin);
    u_apb.write(12'(addr), 32'(data), 4'hF, 0, error);
    check(!error, $sformatf("timed write of %08h to %03h was refused", data, addr));
    check_timed_access(addr, data, job, event_kind, offset, origin);
  endtask

  // Rising edges of irq. A pending commit's flip shows on irq only, and we find it there with
  // COMMIT enabled alone, from the lag that a DONE event gives.
  longint irq_rise = -1;
  logic   irq_before = 1'b0;
  int     irq_lag = -1;
  int     flip_lag = -1;

  always @(posedge clk) begin
    if (rst_n && irq && !irq_before) irq_rise = longint'(cycle);
    irq_before = rst_n && irq;
  end

  // The held completion of job, with irq low before it is released
  task automatic wait_held(input int job, input string what);
    do wait_for_progress("a held completion"); while (!cpl_valid);
    settle();
    check(int'(cpl_tag) == u_sb.j_tag[job], $sformatf(
          "%s: the held completion has tag %0d, not the tag %0d of job %0d",
          what,
          cpl_tag,
          u_sb.j_tag[job],
          job
          ));
    repeat (2) @(posedge clk);
    settle();
    check(!irq, $sformatf("%s: irq is high before the completion of job %0d", what, job));
    irq_rise = -1;
  endtask

  task automatic release_held(input int event_at);
    repeat (event_at) @(posedge clk);
    #1;
    cpl_force = 1'b1;
    @(posedge clk);
    #1;
    cpl_force = 1'b0;
  endtask

  // Cycles from the handshake cycle of job's completion to the first cycle of irq high
  task automatic irq_after_completion(input int job, input string what, output int lag);
    longint handshake = u_sb.s_complete_cycle[job];
    repeat (16) begin
      if (irq_rise >= 0) break;
      @(posedge clk);
      settle();
    end
    lag = irq_rise >= 0 ? int'(irq_rise - handshake) : -1;
    check(lag >= 0, $sformatf("%s: irq stays low for 16 cycles after the completion of job %0d", what,
                              job));
  endtask

  // An event sets its IRQ_STATUS bit for reads from the next cycle, and the registered irq follows
  // the register one cycle later, so a DONE event puts irq high two cycles after the handshake
  task automatic do_irq_lag(input int job);
    wait_held(job, "irq lag");
    release_held(0);
    settle();
    irq_after_completion(job, "irq lag", irq_lag);
    $display("[%0d] IRQ_LAG cycles=%0d from the completion handshake of job %0d", cycle, irq_lag, job);
    check(irq_lag == 2, $sformatf("DONE at a completion handshake raised irq %0d cycles later, not 2",
                                  irq_lag));
  endtask

  task automatic do_flip_lag(input int job);
    int lag;
    check(irq_lag >= 0, "FLIP_LAG before IRQ_LAG");
    wait_held(job, "flip lag");
    release_held(0);
    settle();
    irq_after_completion(job, "flip lag", lag);
    flip_lag = lag - irq_lag;
    $display("[%0d] FLIP_LAG cycles=%0d from the completion handshake of job %0d to the flip", cycle,
             flip_lag, job);
    check(flip_lag >= 0 && flip_lag <= 2, $sformatf(
          "the pending commit flipped %0d cycles after the completion handshake of job %0d", flip_lag,
          job));
  endtask

  // A profile access whose setup phase is offset cycles after the flip, which the release of the
  // held completion brings flip_lag cycles after its handshake. The flip is found again from irq
  // and must be where we aimed.
  task automatic do_flip_access(input int kind, input int data, input int job, input int value,
                                input int expect_code);
    logic   [11:0] addr = kind[11:0];
    logic          write = kind[12];
    logic   [ 3:0] strb = kind[19:16];
    int            offset = (expect_code & 'hFF) - DELTA_BIAS;
    int            expected_error = (expect_code >> 8) & 3;
    int            access_after;
    int            event_at;
    int            setup_at;
    int            lag;
    logic   [31:0] seen;
    logic          error;
    longint        setup_cycle;
    longint        flip_cycle;
    string         what;
    check(flip_lag >= 0, "FLIP_ACCESS before FLIP_LAG");
    wait_held(job, "access at a flip");
    access_after = flip_lag + offset + 1;
    event_at = access_after >= 1 ? 0 : 1 - access_after;
    setup_at = event_at + access_after - 1;
    fork
      begin
        repeat (setup_at) @(posedge clk);
        if (write) u_apb.write(addr, 32'(data), strb, 0, error);
        else u_apb.read(addr, 0, seen, error);
      end
      release_held(event_at);
    join
    settle();
    setup_cycle = u_sb.last_access_cycle - 1;
    irq_after_completion(job, "access at a flip", lag);
    flip_cycle = u_sb.s_complete_cycle[job] + longint'(lag) - longint'(irq_lag);
    what = write ? $sformatf("write of %08h to %03h with strobes %0h", data, addr, strb) :
        $sformatf("read of %03h", addr);
    $display("[%0d] %s, setup phase %0d cycles after the flip, %s %08h, PSLVERR %0d", cycle, what,
             setup_cycle - flip_cycle, write ? "data" : "read", write ? 32'(data) : seen, error);
    check(setup_cycle - flip_cycle == longint'(offset), $sformatf(
          "%s: setup phase %0d cycles after the flip, not %0d", what, setup_cycle - flip_cycle,
          offset));
    void'(check_error(expected_error, error, $sformatf("%s at the flip", what)));
    if (!write) begin
      check(seen == 32'(value), $sformatf("%s at the flip: %08h, expected %08h", what, seen, value));
    end
  endtask

  // Stored offset bits, each forced by a process of its own because a force names a constant bit.
  // The bit is held at the inverse of its value in the first forced cycle and released before the
  // last forced cycle ends, so the tracker rewrites it at that edge.
  int   force_slot = -1;
  int   force_bit = -1;
  int   force_cycles = 0;
  event force_start;
  event force_done;

  // A netlist has no offset_code_q, so a gate-level build defines ACF_TB_NETLIST, leaves these
  // processes out and fails any FORCE_OFFSET step.
`ifndef ACF_TB_NETLIST
  for (genvar slot = 0; slot < OFFSET_SLOTS; slot++) begin : g_offset_force
    for (genvar code_bit = 0; code_bit < OFFSET_CODE_BITS; code_bit++) begin : g_bit
      logic forced_value;

      initial begin
        forever begin
          @(force_start);
          if (force_slot == slot && force_bit == code_bit) begin
            forced_value = !u_dut.u_out.u_track.offset_code_q[slot][code_bit];
            force u_dut.u_out.u_track.offset_code_q[slot][code_bit] = forced_value;
            for (int held = 0; held < force_cycles; held++) begin
              #1;
              check(
                  u_dut.u_out.u_track.offset_code_q[slot][code_bit] == forced_value, $sformatf(
                  "stored offset bit %0d of slot %0d does not hold its forced value", code_bit, slot
                  ));
              if (held + 1 < force_cycles) @(posedge clk);
            end
            @(negedge clk);
            release u_dut.u_out.u_track.offset_code_q[slot][code_bit];
            ->force_done;
          end
        end
      end
    end
  end
`endif

  // One stored offset bit flipped for cycles cycles, from now or from offset cycles after the
  // completion handshake of a job
  task automatic do_force_offset(input int slot, input int code_bit, input int cycles,
                                 input int job, input int offset);
    longint origin;
`ifdef ACF_TB_NETLIST
    $fatal(1, "FORCE_OFFSET names a stored offset bit of the RTL, which the netlist does not have");
`endif
    if (slot >= OFFSET_SLOTS || code_bit >= OFFSET_CODE_BITS || cycles < 1) begin
      $fatal(1, "FORCE_OFFSET of bit %0d of slot %0d for %0d cycles", code_bit, slot, cycles);
    end
    if (job != NONE) begin
      if (offset < 1) $fatal(1, "FORCE_OFFSET %0d cycles after a completion handshake", offset);
      // Settled after every edge, so that the completion is seen in the cycle after its handshake
      settle();
      while (!u_sb.s_completed[job]) begin
        wait_for_progress($sformatf("the completion of job %0d", job));
        settle();
      end
      origin = u_sb.s_complete_cycle[job];
      while (longint'(cycle) < origin + longint'(offset)) begin
        @(posedge clk);
        settle();
      end
      check(longint'(cycle) == origin + longint'(offset), $sformatf(
            "FORCE_OFFSET starts %0d cycles after the completion of job %0d, not %0d",
            longint'(cycle) - origin,
            job,
            offset
            ));
    end else begin
      settle();
    end
    $display("[%0d] stored offset bit %0d of slot %0d forced for %0d cycles", cycle, code_bit,
             slot, cycles);
    force_slot = slot;
    force_bit = code_bit;
    force_cycles = cycles;
    ->force_start;
    @(force_done);
  endtask

  // Working LLR ring slots deposited by FORCE_LLR. A force names a constant slot, so each slot has
  // a process of its own. The force is released on the falling edge, and the ring then moves or
  // holds the deposited word at the next rising edge as if an upset had written it.
  int         llr_force_context = -1;
  int         llr_force_slot = -1;
  logic [6:0] llr_force_data;
  logic       llr_force_parity;
  event       llr_force_start;
  event       llr_force_done;

  // A netlist has no ring slots by these names, so a gate-level build fails any FORCE_LLR step
`ifndef ACF_TB_NETLIST
  for (genvar slot = 0; slot < LLR_RING_SLOTS; slot++) begin : g_llr_force
    initial begin
      forever begin
        @(llr_force_start);
        if (llr_force_slot == slot) begin
          case (llr_force_context)
            0: begin
              force u_dut.u_mem.u_rings.g_context[0].u_llr_ring.slots[slot] = llr_force_data;
              force u_dut.u_mem.u_rings.g_context[0].u_llr_ring.parity[slot] = llr_force_parity;
            end
            1: begin
              force u_dut.u_mem.u_rings.g_context[1].u_llr_ring.slots[slot] = llr_force_data;
              force u_dut.u_mem.u_rings.g_context[1].u_llr_ring.parity[slot] = llr_force_parity;
            end
            default: begin
              force u_dut.u_mem.u_rings.g_context[2].u_llr_ring.slots[slot] = llr_force_data;
              force u_dut.u_mem.u_rings.g_context[2].u_llr_ring.parity[slot] = llr_force_parity;
            end
          endcase
          @(negedge clk);
          case (llr_force_context)
            0: begin
              release u_dut.u_mem.u_rings.g_context[0].u_llr_ring.slots[slot];
              release u_dut.u_mem.u_rings.g_context[0].u_llr_ring.parity[slot];
            end
            1: begin
              release u_dut.u_mem.u_rings.g_context[1].u_llr_ring.slots[slot];
              release u_dut.u_mem.u_rings.g_context[1].u_llr_ring.parity[slot];
            end
            default: begin
              release u_dut.u_mem.u_rings.g_context[2].u_llr_ring.slots[slot];
              release u_dut.u_mem.u_rings.g_context[2].u_llr_ring.parity[slot];
            end
          endcase
          ->llr_force_done;
        end
      end
    end
  end

  // Parity and data of one working LLR ring slot
  function automatic logic [7:0] llr_ring_word(input int ring, input int slot);
    case (ring)
      0:
      return {
        u_dut.u_mem.u_rings.g_context[0].u_llr_ring.parity[slot],
        u_dut.u_mem.u_rings.g_context[0].u_llr_ring.slots[slot]
      };
      1:
      return {
        u_dut.u_mem.u_rings.g_context[1].u_llr_ring.parity[slot],
        u_dut.u_mem.u_rings.g_context[1].u_llr_ring.slots[slot]
      };
      default:
      return {
        u_dut.u_mem.u_rings.g_context[2].u_llr_ring.parity[slot],
        u_dut.u_mem.u_rings.g_context[2].u_llr_ring.slots[slot]
      };
    endcase
  endfunction
`endif

  // One working LLR slot of a context deposited with a word and a parity bit of the case's choice,
  // in the cycle right after the ring's moves-th move counted from this step. The ports show no
  // move, so a cycle in which any slot of the ring changes counts as one. A ring of the job's own
  // ring only moves with that job's phases, and no phase leaves every slot unchanged.
  task automatic do_force_llr(input int ring, input int slot, input int value,
                              input int moves);
`ifdef ACF_TB_NETLIST
    $fatal(1, "FORCE_LLR names a working LLR ring slot of the RTL, which the netlist does not have");
`else
    logic   [7:0] previous[LLR_RING_SLOTS];
    logic   [7:0] word;
    logic         moved;
    int           seen = 0;
    int           quiet = 0;
    if (ring >= LLR_CONTEXTS || slot >= LLR_RING_SLOTS || moves < 1) begin
      $fatal(1, "FORCE_LLR of slot %0d of context %0d after %0d moves", slot, ring, moves);
    end
    settle();
    for (int index = 0; index < LLR_RING_SLOTS; index++) begin
      previous[index] = llr_ring_word(ring, index);
    end
    while (seen < moves) begin
      @(posedge clk);
      settle();
      moved = 1'b0;
      for (int index = 0; index < LLR_RING_SLOTS; index++) begin
        word = llr_ring_word(ring, index);
        if (word !== previous[index]) moved = 1'b1;
        previous[index] = word;
      end
      if (moved) begin
        seen++;
        quiet = 0;
      end else if (++quiet > LLR_MOVE_TIMEOUT) begin
        fail($sformatf("FORCE_LLR: the ring of context %0d moved %0d of %0d times", ring, seen,
                       moves));
        return;
      end
    end
    $display("[%0d] working LLR slot %0d of context %0d, holding %02h, deposited with %02h and parity %0d after %0d moves",
             cycle, slot, ring, previous[slot], value & 'h7F, (value >> 8) & 1, moves);
    llr_force_context = ring;
    llr_force_slot = slot;
    llr_force_data = 7'(value);
    llr_force_parity = 1'((value >> 8) & 1);
    u_dut.u_mem.u_rings.u_chk.upset_note[u_dut.u_mem.u_rings.u_chk.LLR_RING+ring] = 1'b1;
    ->llr_force_start;
    @(llr_force_done);
    check(llr_ring_word(ring, slot) === {llr_force_parity, llr_force_data}, $sformatf(
          "working LLR slot %0d of context %0d does not hold its deposited word", slot, ring));
    @(posedge clk);
    settle();
    u_dut.u_mem.u_rings.u_chk.upset_note[u_dut.u_mem.u_rings.u_chk.LLR_RING+ring] = 1'b0;
`endif
  endtask

  // read_offset now, against the tracker, and against a value from the case in mode 1
  function automatic void check_offset(input int slot, input int mode, input int value);
    int wanted = int'(signed'(8'(value)));
    for (int index = 0; index < OFFSET_SLOTS; index++) begin
      int seen;
      if (slot != EVERY_SLOT && index != slot) continue;
      seen = int'(signed'(read_offset[8*index+:8]));
      check(seen == u_sb.u_tracker.offset[index], $sformatf(
            "read_offset of slot %0d is %0d, the tracker holds %0d",
            index,
            seen,
            u_sb.u_tracker.offset[index]
            ));
      if (mode == 1) begin
        check(seen == wanted && u_sb.u_tracker.offset[index] == wanted, $sformatf(
              "read_offset of slot %0d is %0d with %0d in the tracker, the test expects %0d",
              index,
              seen,
              u_sb.u_tracker.offset[index],
              wanted
              ));
      end
    end
  endfunction

  // An accepted write whose first access cycle is offset cycles after the completion handshake or
  // the command handshake of a job. The held completion is released, or the command presented, so
  // that its handshake falls right.
  task automatic do_timed_write(input int addr, input int data, input int job, input int event_kind,
                                input int offset);
    logic   error;
    int     wait_states = wait_states_of(addr);
    int     event_at;
    int     setup_at;
    longint origin;
    if (event_kind == AFTER_COMPLETION) begin
      // The handshake falls in the cycle in which cpl_ready is forced high
      do wait_for_progress("a held completion"); while (!cpl_valid);
      settle();
      check(int'(cpl_tag) == u_sb.j_tag[job], $sformatf(
            "timed write: the held completion has tag %0d, not the tag %0d of job %0d",
            cpl_tag,
            u_sb.j_tag[job],
            job
            ));
      event_at = offset >= 1 ? 0 : 1 - offset;
      setup_at = event_at + offset - 1;
      fork
        begin
          repeat (setup_at) @(posedge clk);
          u_apb.write(12'(addr), 32'(data), 4'hF, wait_states, error);
        end
        release_held(event_at);
      join
      origin = u_sb.s_complete_cycle[job];
    end else if (event_kind == AFTER_ADMISSION) begin
      // A command presented in cycle p is taken in cycle p + 1
      while (!u_cmd.idle()) wait_for_progress("the command port");
      settle();
      event_at = offset >= 0 ? 0 : -offset;
      setup_at = event_at + offset;
      fork
        begin
          repeat (setup_at) @(posedge clk);
          u_apb.write(12'(addr), 32'(data), 4'hF, wait_states, error);
        end
        begin
          repeat (event_at) @(posedge clk);
          #1;
          present_command(job);
        end
      join
      while (!u_sb.job_admitted(job)) wait_for_progress("the command of a timed write");
      origin = u_sb.s_admit_cycle[job];
    end else begin
      $fatal(1, "TIMED_WRITE counts from event %0d, which it does not know", event_kind);
    end
    settle();
    check(!error, $sformatf("timed write of %08h to %03h was refused", data, addr));
    check(u_sb.last_access_cycle - origin == longint'(offset), $sformatf(
          "timed write of %03h: first access cycle %0d cycles after event %0d of job %0d, not %0d",
          addr,
          u_sb.last_access_cycle - origin,
          event_kind,
          job,
          offset
          ));
    $display("[%0d] write %08h to %03h, first access cycle %0d cycles after event %0d of job %0d",
             cycle, data, addr, u_sb.last_access_cycle - origin, event_kind, job);
  endtask

  // Steps of a slot since the last reset, and its offset now
  function automatic void check_steps(input int slot, input int least_up, input int least_down,
                                      input int lowest, input int highest);
    int offset = u_sb.u_tracker.offset[slot];
    int up = u_sb.u_tracker.steps_up[slot];
    int down = u_sb.u_tracker.steps_down[slot];
    $display("TRACKING slot=%0d steps_up=%0d steps_down=%0d clamped=%0d offset=%0d", slot, up,
             down, u_sb.u_tracker.clamped[slot], offset);
    check(up >= least_up && down >= least_down, $sformatf(
          "slot %0d stepped up %0d and down %0d times, the test asks for %0d and %0d",
          slot,
          up,
          down,
          least_up,
          least_down
          ));
    check(offset >= int'(signed'(8'(lowest))) && offset <= int'(signed'(8'(highest))), $sformatf(
          "slot %0d offset %0d is outside %0d to %0d",
          slot,
          offset,
          int'(signed'(8'(lowest))),
          int'(signed'(8'(highest)))
          ));
  endfunction

  // The flash model reads each job at an offset from the records the scoreboard loaded
  function automatic void share_case();
    for (int job = 0; job < u_sb.job_count; job++) begin
      u_flash.set_job(job, u_sb.j_slot[job], u_sb.j_op[job], u_sb.j_invalid[job],
                      u_sb.j_record_base[job], u_sb.j_records[job]);
    end
    for (int record = 0; record < u_sb.record_count; record++) begin
      u_flash.set_record(record, u_sb.t_offset[record], u_sb.t_image[record]);
    end
  endfunction

  // The next part of a long case, which the sequencer runs from its first step
  function automatic void next_part(input int part);
    string dir = $sformatf("%s/part%0d", case_dir, part);
    check(u_cmd.idle() && u_flash.idle() && u_sb.all_done(), $sformatf(
          "part %0d of the case starts while jobs are outstanding", part));
    load_script(dir);
    u_sb.load(dir);
    u_flash.load(dir);
    share_case();
    part_loaded = 1'b1;
  endfunction

  task automatic run_step(input int index, output logic done);
    logic error;
    int   a = step_arg[index][0];
    int   b = step_arg[index][1];
    int   c = step_arg[index][2];
    int   d = step_arg[index][3];
    int   e = step_arg[index][4];
    done = 1'b0;
    case (step_code[index])
      STEP_CMD: push_command(a);
      STEP_SEND: u_flash.release_items(b);
      STEP_WAIT_CMD: while (!u_sb.job_admitted(a)) wait_for_progress($sformatf("command %0d", a));
      STEP_WAIT_CPL: while (!u_sb.job_finished(a)) wait_for_progress($sformatf("job %0d", a));
      STEP_WAIT_IDLE: wait_idle();
      STEP_WRITE: do_write(a, b, c, d, e);
      STEP_READ: do_read(a, b, c, d, e);
      STEP_DELAY: repeat (a) @(posedge clk);
      STEP_RESET: do_reset(a, b, c, d, e);
      STEP_KNOBS: begin
        in_gap = a;
        out_stall = b;
        cpl_stall = c;
        cmd_gap = d;
      end
      STEP_COMMIT: begin
        u_sb.set_meta(b, 0);
        do_write(int'(REG_COMMIT), a, d, c, 0);
      end
      STEP_INJECT: begin
        u_sb.set_meta(b, c);
        do_write(int'(REG_PARITY_INJECT), a, e, d, 0);
      end
      STEP_ABORT: do_write(int'(REG_ABORT), a, b, c, 0);
      STEP_HOLD_CPL: begin
        #1;
        cpl_hold  = a != 0;
        cpl_force = 1'b0;
      end
      STEP_SYNC_CMD: do_sync_command(a, b, c - DELTA_BIAS);
      STEP_CLEAR_SYNC: do_clear_sync(a, b, c);
      STEP_CHECK_IRQ: begin
        repeat (2) @(posedge clk);
        settle();
        check_irq_line();
      end
      STEP_MARK: begin
        if (a == 0) u_sb.mark_start();
        else do_throughput(b, c);
      end
      STEP_COMMIT_SYNC: begin
        u_sb.set_meta(b, 0);
        do_write_sync(int'(REG_COMMIT), a, c, d - DELTA_BIAS, error);
        check(!error, $sformatf("timed COMMIT of slot %0d was refused", a));
      end
      STEP_ABORT_SYNC: begin
        do_write_sync(int'(REG_ABORT), a, b, c - DELTA_BIAS, error);
        check(!error, $sformatf("timed ABORT of tag %0d was refused", a));
      end
      STEP_CHECK_PENDING: begin
        settle();
        check(u_sb.commit_pending[a] == (b != 0), $sformatf(
              "slot %0d: commit pending %0d, the test expects %0d", a, u_sb.commit_pending[a], b));
      end
      STEP_LOST_WINDOW: begin
        window_kind.push_back(a);
        window_first.push_back(b);
        window_last.push_back(c);
      end
      STEP_LOST_CHECK: lost_check();
      STEP_STRAY_SYNC: do_stray_sync(a, b, c, d - DELTA_BIAS, e);
      STEP_WAIT_INPUT: begin
        if (a != 0) begin
          while (!u_flash.first_beats_shown()) wait_for_progress("the first beats on the input");
        end else begin
          while (!u_flash.idle()) wait_for_progress("the input stream");
        end
        settle();
      end
      STEP_LATENCY: lone_latency(a, b, c, d, e);
      STEP_ITERATIVE_THROUGHPUT: iterative_throughput(a, b, c, d, e);
      STEP_RESTART_COST: restart_cost(a, b, c, d, e);
      STEP_POLL: do_poll(a, b, c, d, e);
      STEP_STATE_INJECT_AT: do_state_inject_at(a, b, c, d);
      STEP_WRITE_AT: do_write_at(a, b, c, d, e);
      STEP_NEXT_PART: next_part(a);
      STEP_FORCE_OFFSET: do_force_offset(a, b, c, d, e - DELTA_BIAS);
      STEP_FORCE_LLR: do_force_llr(a, b, c, d);
      STEP_CHECK_OFFSET: begin
        settle();
        check_offset(a, b, c);
      end
      STEP_TIMED_WRITE: do_timed_write(a, b, c, d, e - DELTA_BIAS);
      STEP_FLIP_ACCESS: do_flip_access(a, b, c, d, e);
      STEP_IRQ_LAG: do_irq_lag(a);
      STEP_FLIP_LAG: do_flip_lag(a);
      STEP_FIRST_ACCESS: begin
        first_armed = 1'b1;
        first_addr  = a[11:0];
        first_write = a[12];
        first_strb  = a[19:16];
        first_late  = a[20];
        first_data  = 32'(b);
        first_value = 32'(c);
        first_error = d;
      end
      STEP_CHECK_STEPS: begin
        settle();
        check_steps(a, b, c, d, e);
      end
      STEP_CHECK_ADMITTED: begin
        settle();
        check(u_sb.job_admitted(a) == (b != 0), $sformatf(
              "command %0d: admitted %0d, the test expects %0d", a, u_sb.job_admitted(a), b));
      end
      STEP_END: begin
        wait_idle();
        if ((u_sb.cover_hits & a) != a) begin
          fail($sformatf("timed collisions reached %02h of %02h", u_sb.cover_hits & a, a));
        end
        u_sb.report_completions();
        $display("CYCLES %0d timed_collisions=%02h", cycle, u_sb.cover_hits);
        done = 1'b1;
      end
      default: $fatal(1, "unknown script step %0h", step_code[index]);
    endcase
  endtask

  // Sequencer
  initial begin : sequencer
    logic done;
    int   total_checks;
    int   total_errors;
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "+TEST=<name> is required");
    if (!$value$plusargs("CASES=%s", case_dir)) $fatal(1, "+CASES=<dir> is required");
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    load_script(case_dir);
    u_sb.load(case_dir);
    u_flash.load(case_dir);
    share_case();

    u_clock.begin_reset();
    repeat (5) @(posedge clk);
    u_clock.end_reset();
    @(posedge clk);

    done = 1'b0;
    for (int index = 0; index < step_count && !done; index++) begin
      run_step(index, done);
      if (part_loaded) begin
        part_loaded = 1'b0;
        index = -1;
      end
    end
    if (!done) fail("the script has no END step");

    total_checks = checks + u_sb.checks + u_apb.checks;
    total_errors = errors + u_sb.errors + u_apb.errors + u_flash.errors + u_ports.errors +
        u_sb.u_tracker.errors;
    if (total_errors == 0 && total_checks > 0) begin
      $display("TEST PASSED %s checks=%0d", test_name, total_checks);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED %s: %0d errors in %0d checks", test_name, total_errors, total_checks);
    end
  end

  always @(posedge clk) begin
    if (longint'(cycle) > max_cycles) $fatal(1, "simulation passed %0d cycles", max_cycles);
  end

endmodule

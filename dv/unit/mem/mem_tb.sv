// Unit testbench of acf_mem: soft staging packers and their shared write port, the channel LLR
// memory path to acf_vnu, and the two readers of read buffer bank 0

// The bench keeps its bookkeeping in integers, so width warnings are off in this file
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module mem_tb;
  import acf_pkg::*;

  localparam int CLOCK_HALF = 5;
  localparam int SETTLE = 2;
  localparam int REGION_WORDS = FLIGHT_COUNT * MAX_WORDS;
  localparam int DRAIN_CYCLES = 8;
  localparam int SHARE_CYCLES = 3_000;
  localparam int TIMEOUT = 5_000;

  typedef struct {
    int          code;
    int          shortening;
    int          words;
    int          steps;
    int          llr[$][16];
    logic [15:0] read0[$];
    logic [15:0] data[$];
    logic [31:0] staging[$];
  } mem_case_t;

  typedef struct {
    logic [31:0] data;
    int          reader;
    string       what;
  } read_t;

  typedef struct {
    int          llr[16];
    logic [15:0] read0;
    group_t      group;
    word_meta_t  meta;
    longint      due;
  } chan_read_t;

  logic clk;
  logic rst_n;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  string phase_name = "reset";

  acf_sram_wr_if #(.ADDR_WIDTH(PASS_WIDTH + REGION_ADDR_WIDTH)) read_buffer_wr ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) read0_rd ();
  acf_sram_wr_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) hard_wr ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) hard_rd ();
  acf_sram_wr_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) enc_wr ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) enc_rd ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) soft_rd ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) load0_rd ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) load1_rd ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) load2_rd ();
  acf_chan_if load_chan ();
  acf_phase_if line_phase ();
  acf_phase_if bit_phase ();
  acf_tap_if line_taps ();
  acf_msg_if line_msg ();
  acf_msg_tap_if bit_taps ();
  acf_chan_if vnu_chan ();
  acf_llr_if vnu_llr ();
  acf_inject_if inject ();

  acf_mem u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .read_buffer_wr(read_buffer_wr.memory),
      .read0_rd      (read0_rd.memory),
      .hard_wr       (hard_wr.memory),
      .hard_rd       (hard_rd.memory),
      .enc_wr        (enc_wr.memory),
      .enc_rd        (enc_rd.memory),
      .soft_rd       (soft_rd.memory),
      .load0_rd      (load0_rd.memory),
      .load1_rd      (load1_rd.memory),
      .load2_rd      (load2_rd.memory),
      .load_chan     (load_chan.sink),
      .line_phase    (line_phase.ring),
      .bit_phase     (bit_phase.ring),
      .line_taps     (line_taps.ring),
      .line_msg      (line_msg.sink),
      .bit_taps      (bit_taps.ring),
      .vnu_chan      (vnu_chan.source),
      .vnu_llr       (vnu_llr.sink),
      .inject        (inject.sink)
  );

  mem_case_t cases[$];

  initial begin
    clk = 1'b0;
    forever #CLOCK_HALF clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string what);
    errors++;
    $error("[%0d] %s: %s", cycle, phase_name, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // Vector file of the soft loader's cases
  task automatic read_cases(string path);
    int file = $fopen(path, "r");
    int total;
    if (file == 0) $fatal(1, "cannot open vectors %s", path);
    void'($fscanf(file, "%d", total));
    for (int index = 0; index < total; index++) begin
      mem_case_t item;
      int unused[4];
      int map_entry;
      void'($fscanf(
          file,
          "%d %d %d %d %d %d %d %d",
          item.code,
          item.shortening,
          unused[0],
          unused[1],
          unused[2],
          item.words,
          item.steps,
          unused[3]
      ));
      for (int entry = 0; entry < 10; entry++) void'($fscanf(file, "%d", map_entry));
      for (int word = 0; word < 4 * item.words; word++) begin
        logic [31:0] value;
        void'($fscanf(file, "%h", value));
        if (word >= 3 * item.words) item.staging.push_back(value);
      end
      for (int step = 0; step < item.steps; step++) begin
        int llrs[16];
        logic [15:0] read0;
        logic [15:0] data;
        for (int lane = 0; lane < LANE_COUNT; lane++) void'($fscanf(file, "%d", llrs[lane]));
        void'($fscanf(file, "%h %h", read0, data));
        item.llr.push_back(llrs);
        item.read0.push_back(read0);
        item.data.push_back(data);
      end
      cases.push_back(item);
    end
    $fclose(file);
    if (cases.size() < 2) $fatal(1, "too few vectors in %s", path);
  endtask

  // Loader groups carry the code and shortening and zero in the other job fields. Groups of the
  // bit update carry every field of their phase.
  function automatic group_t case_group(mem_case_t item, int step, int job, bit from_vnu);
    group_t group;
    group = '0;
    group.code = code_e'(item.code);
    group.shortening = item.shortening;
    if (from_vnu) begin
      group.context_id = $urandom_range(CONTEXT_COUNT - 1);
      group.job = job;
      group.attempt = $urandom;
      group.algorithm = algorithm_e'($urandom_range(1));
      group.tau8 = $urandom;
      group.lambda8 = $urandom;
    end
    group.step = step;
    group.first = step == 0;
    group.last = step == item.steps - 1;
    group.group_base = step_base(code_e'(item.code), step);
    group.lane_valid = step_lanes(step);
    return group;
  endfunction

  function automatic word_meta_t case_meta(mem_case_t item, int job, group_t group);
    word_meta_t meta;
    meta.job = job;
    meta.attempt = group.attempt;
    meta.code = code_e'(item.code);
    meta.shortening = item.shortening;
    return meta;
  endfunction

  // Group drivers, one group a cycle with optional gaps
  task automatic drive_load(int index, int job, int gap_pct);
    mem_case_t item = cases[index];
    for (int step = 0; step < item.steps; step++) begin
      while ($urandom_range(
          99
      ) < gap_pct) begin
        load_chan.valid = 1'b0;
        @(negedge clk);
      end
      load_chan.valid = 1'b1;
      load_chan.group = case_group(item, step, job, 1'b0);
      load_chan.meta  = case_meta(item, job, load_chan.group);
      for (int lane = 0; lane < LANE_COUNT; lane++) load_chan.llr[lane] = item.llr[step][lane];
      load_chan.read0 = item.read0[step];
      @(negedge clk);
    end
    load_chan.valid = 1'b0;
  endtask

  task automatic drive_vnu(int index, int job, int delay, int gap_pct);
    mem_case_t item = cases[index];
    repeat (delay) @(negedge clk);
    drive_vnu_groups(index, job, gap_pct);
    vnu_llr.valid = 1'b0;
  endtask

  // One bit phase's groups, leaving the last one on the interface
  task automatic drive_vnu_groups(int index, int job, int gap_pct);
    mem_case_t item = cases[index];
    for (int step = 0; step < item.steps; step++) begin
      while ($urandom_range(
          99
      ) < gap_pct) begin
        vnu_llr.valid = 1'b0;
        @(negedge clk);
      end
      vnu_llr.valid = 1'b1;
      vnu_llr.group = case_group(item, step, job, 1'b1);
      vnu_llr.meta  = case_meta(item, job, vnu_llr.group);
      for (int lane = 0; lane < LANE_COUNT; lane++) begin
        vnu_llr.hard[lane] = item.data[step][LANE_COUNT-1-lane];
        vnu_llr.llr[lane]  = $urandom;
      end
      @(negedge clk);
    end
  endtask

  // Soft staging reads, checked in order
  read_t soft_expect[$];

  always @(posedge clk) begin
    if (rst_n && soft_rd.rvalid) begin
      if (soft_expect.size() == 0) begin
        fail("soft staging data without a read");
      end else begin
        read_t want;
        want = soft_expect.pop_front();
        check(soft_rd.rdata == want.data, $sformatf(
              "%s: %08h, expected %08h", want.what, soft_rd.rdata, want.data));
      end
    end
  end

  // The tail word is left out when s + 1 leaves more than 16 bits in it, since it then holds only
  // parity bits past the information words that acf_out reads
  function automatic int staged_words(mem_case_t item);
    int shift = (item.shortening + 1) % 32;
    return shift > 16 ? item.words - 1 : item.words;
  endfunction

  function automatic int info_words(mem_case_t item);
    int k = item.code == 0 ? 45 : item.code == 1 ? 191 : 813;
    return (k - item.shortening + 31) / 32;
  endfunction

  task automatic read_staging(int index, int job, string who);
    mem_case_t item = cases[index];
    check(info_words(item) <= staged_words(item), $sformatf(
          "case %0d: an information word would not be staged", index));
    for (int word = 0; word < staged_words(item); word++) begin
      read_t want;
      want.data = item.staging[word];
      want.what = $sformatf("%s case %0d job %0d word %0d", who, index, job, word);
      soft_rd.req = 1'b1;
      soft_rd.addr = job * MAX_WORDS + word;
      soft_expect.push_back(want);
      @(negedge clk);
      soft_rd.req = 1'b0;
      if ($urandom_range(3) == 0) @(negedge clk);
    end
  endtask

  // Channel LLR reads for the bit phase, checked exactly two cycles later
  chan_read_t chan_expect[$];
  int chan_words = 0;

  always @(posedge clk) begin
    if (rst_n && vnu_chan.valid) begin
      if (chan_expect.size() == 0) begin
        fail("channel word without a read");
      end else begin
        chan_read_t want;
        want = chan_expect.pop_front();
        chan_words++;
        check(cycle == want.due, $sformatf("channel word at %0d, expected at %0d", cycle, want.due
              ));
        check(vnu_chan.group == want.group && vnu_chan.meta == want.meta, $sformatf(
              "channel word group or meta wrong at step %0d", want.group.step));
        check(vnu_chan.parity == '0, $sformatf(
              "channel word of step %0d carries parity %04h", want.group.step, vnu_chan.parity));
        check(vnu_chan.read0 == want.read0, $sformatf(
              "channel read 0 %04h, expected %04h", vnu_chan.read0, want.read0));
        for (int lane = 0; lane < LANE_COUNT; lane++) begin
          check($signed(vnu_chan.llr[lane]) == want.llr[lane], $sformatf(
                "channel LLR step %0d lane %0d: %0d, expected %0d",
                want.group.step,
                lane,
                $signed(
                    vnu_chan.llr[lane]
                ),
                want.llr[lane]
                ));
        end
      end
    end
  end

  task automatic read_channel(int index, int job);
    mem_case_t item = cases[index];
    for (int step = 0; step < item.steps; step++) begin
      chan_read_t want;
      group_t group = case_group(item, step, job, 1'b1);
      want.llr = item.llr[step];
      want.read0 = item.read0[step];
      want.group = group;
      want.meta = case_meta(item, job, group);
      u_dut.u_rings.drive_en = 1'b1;
      u_dut.u_rings.drive_addr = {2'(job), 6'(step)};
      u_dut.u_rings.drive_group = group;
      #1;
      want.due = cycle + SRAM_READ_LATENCY;
      chan_expect.push_back(want);
      @(negedge clk);
      u_dut.u_rings.drive_en = 1'b0;
      u_dut.u_rings.drive_group = $urandom;
      if ($urandom_range(4) == 0) @(negedge clk);
    end
  endtask

  // One loader case and one bit phase case at once, then both read back
  task automatic run_pair(int load_index, int vnu_index, int load_job, int vnu_job, int delay,
                          int gap_pct);
    fork
      drive_load(load_index, load_job, gap_pct);
      drive_vnu(vnu_index, vnu_job, delay, gap_pct);
    join
    repeat (DRAIN_CYCLES) @(negedge clk);
    read_staging(load_index, load_job, "loader");
    read_staging(vnu_index, vnu_job, "bit update");
    read_channel(load_index, load_job);
    repeat (DRAIN_CYCLES) @(negedge clk);
    check(soft_expect.size() == 0 && chan_expect.size() == 0, "reads left unanswered");
  endtask

  task automatic test_packers();
    int pairs = cases.size() / 2;
    phase_name = "packers";
    for (int pair = 0; pair < pairs; pair++) begin
      int load_index = 2 * pair;
      int vnu_index = 2 * pair + 1;
      int delay;
      int gap_pct = 0;
      // Mostly the two streams end in the same cycle or within two of each other
      delay = cases[load_index].steps - cases[vnu_index].steps + $urandom_range(4) - 2;
      if (delay < 0) delay = 0;
      if (pair % 4 == 3) gap_pct = 30;
      run_pair(load_index, vnu_index, pair % 2, 2 + pair % 2, delay, gap_pct);
    end
    $display("[%0d] phase packers: %0d pairs, %0d channel words", cycle, pairs, chan_words);
  endtask

  // Bit phases of three jobs back to back with no gap, each with its own code and shortening,
  // beside the loader's groups of a fourth job, then every staged word read back
  int mixed_neighbours = 0;

  task automatic test_back_to_back();
    int rounds = cases.size() / 4;
    phase_name = "back-to-back bit phases";
    for (int round = 0; round < rounds; round++) begin
      int load_index = 4 * round;
      int first_index = 4 * round + 1;
      int gap_pct = round % 3 == 2 ? 30 : 0;
      fork
        drive_load(load_index, 0, gap_pct);
        begin
          for (int job = 1; job < FLIGHT_COUNT; job++) begin
            drive_vnu_groups(first_index + job - 1, job, 0);
          end
          vnu_llr.valid = 1'b0;
        end
      join
      for (int job = 2; job < FLIGHT_COUNT; job++) begin
        if (cases[first_index+job-1].code != cases[first_index+job-2].code ||
            cases[first_index+job-1].shortening != cases[first_index+job-2].shortening) begin
          mixed_neighbours++;
        end
      end
      repeat (DRAIN_CYCLES) @(negedge clk);
      read_staging(load_index, 0, "loader");
      for (int job = 1; job < FLIGHT_COUNT; job++) begin
        read_staging(first_index + job - 1, job, "bit update");
      end
      read_channel(load_index, 0);
      repeat (DRAIN_CYCLES) @(negedge clk);
      check(soft_expect.size() == 0 && chan_expect.size() == 0, "reads left unanswered");
    end
    check(mixed_neighbours > 0, "no two neighbouring bit phases differed in code or shortening");
    $display("[%0d] phase back-to-back: %0d rounds, %0d neighbours of another code or shortening",
             cycle, rounds, mixed_neighbours);
  endtask

  // Read buffer: every bank written through the ingress port, then four readers at once
  logic [WORD_WIDTH-1:0] buffer[PASS_COUNT][REGION_WORDS];
  read_t bank_expect[4][$];
  int grants[4];
  int longest_wait[4];
  int share_pct[4];

  task automatic fill_read_buffer();
    for (int bank = 0; bank < PASS_COUNT; bank++) begin
      for (int addr = 0; addr < REGION_WORDS; addr++) begin
        buffer[bank][addr]   = $urandom;
        read_buffer_wr.valid = 1'b1;
        read_buffer_wr.addr  = {2'(bank), 7'(addr)};
        read_buffer_wr.data  = buffer[bank][addr];
        @(negedge clk);
      end
    end
    read_buffer_wr.valid = 1'b0;
  endtask

  task automatic bank_reader(int reader, int cycles);
    int bank = reader == 0 ? 0 : reader - 1;
    int waited = 0;
    repeat (cycles) begin
      bit asking = $urandom_range(99) < share_pct[reader];
      int addr = $urandom_range(REGION_WORDS - 1);
      if (!asking) begin
        @(negedge clk);
        continue;
      end
      case (reader)
        0: begin
          read0_rd.req  = 1'b1;
          read0_rd.addr = addr;
        end
        1: begin
          load0_rd.req  = 1'b1;
          load0_rd.addr = addr;
        end
        2: begin
          load1_rd.req  = 1'b1;
          load1_rd.addr = addr;
        end
        default: begin
          load2_rd.req  = 1'b1;
          load2_rd.addr = addr;
        end
      endcase
      waited = 0;
      forever begin
        bit granted;
        #1;
        case (reader)
          0: granted = read0_rd.gnt;
          1: granted = load0_rd.gnt;
          2: granted = load1_rd.gnt;
          default: granted = load2_rd.gnt;
        endcase
        if (granted) break;
        waited++;
        @(negedge clk);
      end
      if (waited > longest_wait[reader]) longest_wait[reader] = waited;
      grants[reader]++;
      bank_expect[reader].push_back('{data: buffer[bank][addr], reader: reader, what: ""});
      @(negedge clk);
      case (reader)
        0: read0_rd.req = 1'b0;
        1: load0_rd.req = 1'b0;
        2: load1_rd.req = 1'b0;
        default: load2_rd.req = 1'b0;
      endcase
    end
  endtask

  function automatic void take_bank_data(int reader, logic valid, logic [WORD_WIDTH-1:0] data);
    if (!valid) return;
    if (bank_expect[reader].size() == 0) begin
      fail($sformatf("reader %0d got data without a read", reader));
    end else begin
      read_t want = bank_expect[reader].pop_front();
      check(data == want.data, $sformatf("reader %0d: %08h, expected %08h", reader, data, want.data
            ));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      take_bank_data(0, read0_rd.rvalid, read0_rd.rdata);
      take_bank_data(1, load0_rd.rvalid, load0_rd.rdata);
      take_bank_data(2, load1_rd.rvalid, load1_rd.rdata);
      take_bank_data(3, load2_rd.rvalid, load2_rd.rdata);
    end
  end

  task automatic test_bank_sharing(string name, int out_pct, int load_pct);
    phase_name = name;
    share_pct = '{out_pct, load_pct, load_pct, load_pct};
    grants = '{0, 0, 0, 0};
    longest_wait = '{0, 0, 0, 0};
    fork
      bank_reader(0, SHARE_CYCLES);
      bank_reader(1, SHARE_CYCLES);
      bank_reader(2, SHARE_CYCLES);
      bank_reader(3, SHARE_CYCLES);
    join
    repeat (DRAIN_CYCLES) @(negedge clk);
    for (int reader = 0; reader < 4; reader++) begin
      check(bank_expect[reader].size() == 0, $sformatf("reader %0d missing data", reader));
      check(longest_wait[reader] <= 1, $sformatf(
            "reader %0d waited %0d cycles", reader, longest_wait[reader]));
    end
    $display("[%0d] phase %s: grants acf_out %0d, loader banks %0d %0d %0d, longest waits %0d %0d",
             cycle, name, grants[0], grants[1], grants[2], grants[3], longest_wait[0],
             longest_wait[1]);
  endtask

  // A reset with words still queued in the packers, then a clean pair
  task automatic test_reset();
    int stray = 0;
    phase_name = "reset in mid-traffic";
    fork
      drive_load(0, 0, 0);
      drive_vnu(1, 2, 0, 0);
    join_none
    repeat (cases[0].steps / 2 + 1) @(negedge clk);
    disable fork;
    rst_n = 1'b0;
    idle();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (DRAIN_CYCLES) begin
      #SETTLE;
      if (u_dut.soft_write || vnu_chan.valid || read0_rd.gnt || load0_rd.gnt) stray++;
      @(negedge clk);
    end
    check(stray == 0, "activity after reset with nothing driven");
    phase_name = "after reset";
    run_pair(2, 3, 1, 3, 0, 0);
    $display("[%0d] phase reset in mid-traffic", cycle);
  endtask

  // STATE_INJECT reaches the rings unchanged and in its own cycle
  task automatic test_inject();
    phase_name = "injection";
    for (int pulse = 0; pulse < 24; pulse++) begin
      int unsigned pulses_before;
      logic [CONTEXT_WIDTH+STORE_WIDTH+POS_WIDTH:0] sent;
      inject.valid = 1'b1;
      inject.at_once = pulse[0];
      inject.context_id = (pulse / 2) % 4;
      inject.store = store_e'(pulse % 3);
      inject.index = $urandom_range(MAX_N - 1);
      sent = {inject.at_once, inject.context_id, inject.store, inject.index};
      pulses_before = u_dut.u_rings.inject_pulses;
      @(negedge clk);
      inject.valid = 1'b0;
      check(u_dut.u_rings.inject_pulses == pulses_before + 1 && u_dut.u_rings.inject_seen == sent,
            $sformatf(
            "injection %0d reached the rings as %h, sent %h", pulse, u_dut.u_rings.inject_seen, sent
            ));
      repeat ($urandom_range(2)) @(negedge clk);
    end
    $display("[%0d] phase injection", cycle);
  endtask

  task automatic idle();
    read_buffer_wr.valid = 1'b0;
    read_buffer_wr.addr = '0;
    read_buffer_wr.data = '0;
    hard_wr.valid = 1'b0;
    hard_wr.addr = '0;
    hard_wr.data = '0;
    enc_wr.valid = 1'b0;
    enc_wr.addr = '0;
    enc_wr.data = '0;
    read0_rd.req = 1'b0;
    read0_rd.addr = '0;
    hard_rd.req = 1'b0;
    hard_rd.addr = '0;
    enc_rd.req = 1'b0;
    enc_rd.addr = '0;
    soft_rd.req = 1'b0;
    soft_rd.addr = '0;
    load0_rd.req = 1'b0;
    load0_rd.addr = '0;
    load1_rd.req = 1'b0;
    load1_rd.addr = '0;
    load2_rd.req = 1'b0;
    load2_rd.addr = '0;
    load_chan.valid = 1'b0;
    load_chan.group = '0;
    load_chan.meta = '0;
    load_chan.llr = '0;
    load_chan.parity = '0;
    load_chan.read0 = '0;
    vnu_llr.valid = 1'b0;
    vnu_llr.group = '0;
    vnu_llr.meta = '0;
    vnu_llr.llr = '0;
    vnu_llr.parity = '0;
    vnu_llr.hard = '0;
    line_phase.start = 1'b0;
    line_phase.context_id = '0;
    line_phase.job = '0;
    line_phase.attempt = '0;
    line_phase.from_channel = 1'b0;
    line_phase.code = CODE_63_45;
    line_phase.shortening = '0;
    line_phase.algorithm = ALGORITHM_MINSUM;
    line_phase.tau8 = '0;
    line_phase.lambda8 = '0;
    bit_phase.start = 1'b0;
    bit_phase.context_id = '0;
    bit_phase.job = '0;
    bit_phase.attempt = '0;
    bit_phase.from_channel = 1'b0;
    bit_phase.code = CODE_63_45;
    bit_phase.shortening = '0;
    bit_phase.algorithm = ALGORITHM_MINSUM;
    bit_phase.tau8 = '0;
    bit_phase.lambda8 = '0;
    line_msg.valid = 1'b0;
    line_msg.group = '0;
    line_msg.msg = '0;
    line_msg.parity = '0;
    inject.valid = 1'b0;
    inject.at_once = 1'b0;
    inject.context_id = '0;
    inject.store = STORE_CHAN;
    inject.index = '0;
    u_dut.u_rings.drive_en = 1'b0;
    soft_expect.delete();
    chan_expect.delete();
    for (int reader = 0; reader < 4; reader++) bank_expect[reader].delete();
  endtask

  initial begin
    string path;
    if (!$value$plusargs("load_vectors=%s", path)) $fatal(1, "+load_vectors=FILE is required");
    read_cases(path);
    rst_n = 1'b0;
    idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_packers();
    test_back_to_back();
    fill_read_buffer();
    test_bank_sharing("bank 0 shared, both always asking", 100, 100);
    test_bank_sharing("bank 0 shared, random", 60, 50);
    test_bank_sharing("bank 0 loader alone", 0, 100);
    test_reset();
    test_inject();

    $display("%0d checks, %0d assertion failures", checks, u_dut.u_chk.failures);
    if (errors == 0 && checks > 0 && u_dut.u_chk.failures == 0) $display("TEST PASSED mem_tb");
    else $display("TEST FAILED mem_tb: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    #(CLOCK_HALF * 2 * 400_000);
    $fatal(1, "mem_tb watchdog");
  end

endmodule
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC

// Loader side of the acf_soft testbench: the read buffer banks with a competing acf_out reader on
// bank 0, the load request driver and the group checker

// The bench keeps its bookkeeping in integers, so width warnings are off in this file
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module soft_tb_load
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    acf_load_if.scheduler load,
    acf_sram_rd_if.memory load0_rd,
    acf_sram_rd_if.memory load1_rd,
    acf_sram_rd_if.memory load2_rd,
    acf_chan_if.sink      load_chan,
    acf_word_if.sink      load_words
);

  localparam int REGION_WORDS = FLIGHT_COUNT * MAX_WORDS;
  localparam int LOAD_TIMEOUT = 2_000;
  // A (1023,813) load takes S + 6 cycles from the request handshake to the last group
  localparam int LOAD_OVERHEAD = 6;

  typedef struct {
    int          code;
    int          shortening;
    bit          three;
    int          job;
    int          contention;
    int          words;
    int          steps;
    int          count;
    int          up;
    int          map[10];
    logic [31:0] bank[3][$];
    logic [31:0] staging[$];
    int          llr[$][16];
    logic [15:0] read0[$];
    logic [15:0] data[$];
  } load_case_t;

  typedef struct {
    int          llr[16];
    logic [15:0] read0;
    logic [15:0] data;
    int          step;
    int          job;
    int          attempt;
    int          code;
    int          shortening;
    bit          last;
    int          count;
    int          up;
    int          case_index;
  } load_group_t;

  load_case_t cases[$];
  load_group_t expect_groups[$];

  int errors = 0;
  int checks = 0;
  int groups_seen = 0;
  int out_reads = 0;
  int out_refused = 0;
  int contention = 0;
  longint cycle = 0;
  longint take_cycle[$];
  longint last_cycle[$];
  int load_cycles[$];
  string phase_name = "load";

  logic [WORD_WIDTH-1:0] banks[PASS_COUNT][REGION_WORDS];

  function automatic void fail(string what);
    errors++;
    $error("[%0d] %s: %s", cycle, phase_name, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Vector file
  task automatic read_cases(string path);
    int file = $fopen(path, "r");
    int total;
    if (file == 0) $fatal(1, "cannot open load vectors %s", path);
    void'($fscanf(file, "%d", total));
    for (int index = 0; index < total; index++) begin
      load_case_t item;
      int three;
      void'($fscanf(
          file,
          "%d %d %d %d %d %d %d %d",
          item.code,
          item.shortening,
          three,
          item.job,
          item.contention,
          item.words,
          item.steps,
          item.count
      ));
      item.three = three != 0;
      for (int entry = 0; entry < 10; entry++) void'($fscanf(file, "%d", item.map[entry]));
      for (int bank = 0; bank < PASS_COUNT; bank++) begin
        for (int word = 0; word < item.words; word++) begin
          logic [31:0] value;
          void'($fscanf(file, "%h", value));
          item.bank[bank].push_back(value);
        end
      end
      for (int word = 0; word < item.words; word++) begin
        logic [31:0] value;
        void'($fscanf(file, "%h", value));
        item.staging.push_back(value);
      end
      // A negative channel LLR over a read 0 bit of 0 is an up error. Shortened positions and the
      // masked lane come as +15 with read 0 clear, so they never count.
      item.up = 0;
      for (int step = 0; step < item.steps; step++) begin
        int llrs[16];
        logic [15:0] read0;
        logic [15:0] data;
        for (int lane = 0; lane < LANE_COUNT; lane++) void'($fscanf(file, "%d", llrs[lane]));
        void'($fscanf(file, "%h %h", read0, data));
        for (int lane = 0; lane < LANE_COUNT; lane++) item.up += llrs[lane] < 0 && !read0[lane];
        item.llr.push_back(llrs);
        item.read0.push_back(read0);
        item.data.push_back(data);
      end
      cases.push_back(item);
    end
    $fclose(file);
    if (cases.size() == 0) $fatal(1, "no load vectors in %s", path);
  endtask

  // Read buffer banks 1 and 2: always granted, data two cycles later
  logic [1:0][SRAM_READ_LATENCY-1:0] upper_valid;
  logic [1:0][SRAM_READ_LATENCY-1:0][WORD_WIDTH-1:0] upper_data;

  assign load1_rd.gnt = rst_n;
  assign load2_rd.gnt = rst_n;
  assign load1_rd.rvalid = upper_valid[0][SRAM_READ_LATENCY-1];
  assign load1_rd.rdata = upper_data[0][SRAM_READ_LATENCY-1];
  assign load2_rd.rvalid = upper_valid[1][SRAM_READ_LATENCY-1];
  assign load2_rd.rdata = upper_data[1][SRAM_READ_LATENCY-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      upper_valid <= '0;
    end else begin
      upper_valid[0] <= {upper_valid[0][0], load1_rd.req && load1_rd.gnt};
      upper_valid[1] <= {upper_valid[1][0], load2_rd.req && load2_rd.gnt};
      upper_data[0]  <= {upper_data[0][0], banks[1][load1_rd.addr]};
      upper_data[1]  <= {upper_data[1][0], banks[2][load2_rd.addr]};
    end
  end

  // Bank 0 with the output unit's reader: the reader asks on a share of cycles, keeps asking until
  // granted, and the two take turns when both ask
  logic                                         out_req;
  logic [REGION_ADDR_WIDTH-1:0]                 out_addr;
  logic                                         out_gnt;
  logic                                         load_served_last;
  logic [SRAM_READ_LATENCY-1:0]                 bank0_valid;
  logic [SRAM_READ_LATENCY-1:0]                 bank0_loader;
  logic [SRAM_READ_LATENCY-1:0][WORD_WIDTH-1:0] bank0_data;

  assign out_gnt = rst_n && out_req && (!load0_rd.req || load_served_last);
  assign load0_rd.gnt = rst_n && load0_rd.req && (!out_req || !load_served_last);
  assign load0_rd.rvalid = bank0_valid[SRAM_READ_LATENCY-1] && bank0_loader[SRAM_READ_LATENCY-1];
  assign load0_rd.rdata = bank0_data[SRAM_READ_LATENCY-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      out_req <= 1'b0;
      load_served_last <= 1'b0;
      bank0_valid <= '0;
    end else begin
      if (out_gnt || load0_rd.gnt) load_served_last <= load0_rd.gnt;
      bank0_valid  <= {bank0_valid[0], out_gnt || load0_rd.gnt};
      bank0_loader <= {bank0_loader[0], load0_rd.gnt};
      bank0_data   <= {bank0_data[0], banks[0][load0_rd.gnt?load0_rd.addr : out_addr]};
      if (out_gnt) out_reads++;
      if (out_req && !out_gnt) out_refused++;
      if (!out_req || out_gnt) begin
        out_req  <= $urandom_range(99) < contention;
        out_addr <= $urandom_range(REGION_WORDS - 1);
      end
    end
  end

  // The remainder unit's load engine is always ready
  assign load_words.ready = 1'b1;

  // Group checker
  always @(posedge clk) begin
    if (rst_n) begin
      check(load_chan.valid == load_words.valid, "load_chan and load_words valid differ");
      if (load_chan.valid) begin
        load_group_t want;
        groups_seen++;
        if (expect_groups.size() == 0) begin
          fail($sformatf("unexpected group, step %0d", load_chan.group.step));
        end else begin
          want = expect_groups.pop_front();
          check(
              load_chan.group.step == want.step && load_chan.meta.job == want.job
                && load_chan.meta.attempt == want.attempt
                && load_chan.group.job == want.job && load_chan.group.attempt == want.attempt
                && load_chan.meta.code == want.code && load_chan.meta.shortening == want.shortening
                && load_chan.group.first == (want.step == 0) && load_chan.group.last == want.last
                && load_words.first == (want.step == 0) && load_words.last == want.last
                && load_words.meta == load_chan.meta,
              $sformatf(
              "case %0d step %0d: group fields job %0d attempt %0d step %0d last %0b",
              want.case_index,
              want.step,
              load_chan.meta.job,
              load_chan.meta.attempt,
              load_chan.group.step,
              load_chan.group.last
              ));
          // Groups go to the shared channel ring: the job's code and shortening, and no context,
          // channel read or scale factor
          check(
              load_chan.group.code == code_e'(want.code)
                && load_chan.group.shortening == POS_WIDTH'(want.shortening)
                && load_chan.group.context_id == '0 && !load_chan.group.from_channel
                && load_chan.group.tau8 == '0 && load_chan.group.lambda8 == '0,
              $sformatf(
              "case %0d step %0d: group code %0d shortening %0d context %0d from channel %0b tau %0d lambda %0d",
              want.case_index,
              want.step,
              load_chan.group.code,
              load_chan.group.shortening,
              load_chan.group.context_id,
              load_chan.group.from_channel,
              load_chan.group.tau8,
              load_chan.group.lambda8
              ));
          check(load_chan.group.group_base == step_base(code_e'(want.code), want.step
                ) && load_chan.group.lane_valid == step_lanes(want.step), $sformatf(
                "case %0d step %0d: base or lanes wrong", want.case_index, want.step));
          for (int lane = 0; lane < LANE_COUNT; lane++) begin
            check($signed(load_chan.llr[lane]) == want.llr[lane], $sformatf(
                  "case %0d step %0d lane %0d: LLR %0d, expected %0d",
                  want.case_index,
                  want.step,
                  lane,
                  $signed(
                      load_chan.llr[lane]
                  ),
                  want.llr[lane]
                  ));
            // Even parity of the expected LLR in its 5-bit form
            check(load_chan.parity[lane] == ^CHAN_LLR_WIDTH'(want.llr[lane]), $sformatf(
                  "case %0d step %0d lane %0d: parity %0b with LLR %0d",
                  want.case_index,
                  want.step,
                  lane,
                  load_chan.parity[lane],
                  want.llr[lane]
                  ));
          end
          check(load_chan.read0 == want.read0, $sformatf(
                "case %0d step %0d: read 0 %04h, expected %04h",
                want.case_index,
                want.step,
                load_chan.read0,
                want.read0
                ));
          check(load_words.data == want.data && load_words.raw == want.data, $sformatf(
                "case %0d step %0d: hard word %04h, expected %04h",
                want.case_index,
                want.step,
                load_words.data,
                want.data
                ));
          check(load_words.count == (want.last ? want.count : 0), $sformatf(
                "case %0d step %0d: count %0d, expected %0d",
                want.case_index,
                want.step,
                load_words.count,
                want.last ? want.count : 0
                ));
          check(load_words.up == (want.last ? want.up : 0), $sformatf(
                "case %0d step %0d: up %0d, expected %0d",
                want.case_index,
                want.step,
                load_words.up,
                want.last ? want.up : 0
                ));
          if (want.last) last_cycle.push_back(cycle);
        end
      end
    end
  end

  // Put a case's passes into its region and queue its groups
  function automatic void preload(int index);
    load_case_t item = cases[index];
    for (int bank = 0; bank < PASS_COUNT; bank++) begin
      for (int word = 0; word < MAX_WORDS; word++) begin
        banks[bank][item.job*MAX_WORDS+word] = word < item.words ? item.bank[bank][word] : $urandom;
      end
    end
  endfunction

  function automatic void expect_case(int index, int attempt);
    load_case_t item = cases[index];
    for (int step = 0; step < item.steps; step++) begin
      load_group_t group;
      group.llr = item.llr[step];
      group.read0 = item.read0[step];
      group.data = item.data[step];
      group.step = step;
      group.job = item.job;
      group.attempt = attempt;
      group.code = item.code;
      group.shortening = item.shortening;
      group.last = step == item.steps - 1;
      group.count = item.count;
      group.up = item.up;
      group.case_index = index;
      expect_groups.push_back(group);
    end
  endfunction

  task automatic idle();
    load.valid = 1'b0;
    load.job = '0;
    load.attempt = '0;
    load.code = CODE_63_45;
    load.shortening = '0;
    load.three_reads = 1'b0;
    load.map1 = '0;
    load.map3 = '0;
  endtask

  // Present one request at a falling edge and hold it until the handshake. A negative attempt
  // number picks one at random.
  task automatic request(int index, int attempt = -1);
    load_case_t item = cases[index];
    if (attempt < 0) attempt = $urandom_range((1 << ATTEMPT_WIDTH) - 1);
    load.valid = 1'b1;
    load.job = item.job;
    load.attempt = attempt;
    load.code = code_e'(item.code);
    load.shortening = item.shortening;
    load.three_reads = item.three;
    for (int entry = 0; entry < MAP1_ENTRIES; entry++) load.map1[entry] = item.map[entry];
    for (int entry = 0; entry < MAP3_ENTRIES; entry++) load.map3[entry] = item.map[2+entry];
    @(posedge clk);
    begin
      longint start = cycle;
      while (!load.ready) begin
        if (cycle - start > LOAD_TIMEOUT) begin
          $fatal(1, "[%0d] %s: loader not ready for %0d cycles", cycle, phase_name, LOAD_TIMEOUT);
        end
        @(posedge clk);
      end
    end
    take_cycle.push_back(cycle);
    expect_case(index, attempt);
    @(negedge clk);
    idle();
  endtask

  task automatic wait_drained();
    longint start = cycle;
    while (expect_groups.size() != 0 && cycle - start < LOAD_TIMEOUT) @(negedge clk);
    check(expect_groups.size() == 0, $sformatf("%0d groups missing", expect_groups.size()));
  endtask

  // Every case once, with the contention its vector names, back to back or with gaps
  task automatic run_cases(string name);
    int worst_idle = 0;
    int worst_busy = 0;
    phase_name = name;
    take_cycle.delete();
    last_cycle.delete();
    foreach (cases[index]) begin
      if ($urandom_range(2) == 0) repeat ($urandom_range(12)) @(negedge clk);
      preload(index);
      contention = cases[index].contention;
      request(index);
      // Lone loads for the timing figure: wait for this one to finish
      if (cases[index].contention == 0 || cases[index].contention == 100) wait_drained();
    end
    wait_drained();
    contention = 0;
    check(take_cycle.size() == cases.size() && last_cycle.size() == cases.size(),
          "not every load finished");
    foreach (cases[index]) begin
      if (index < last_cycle.size()) begin
        int cycles = last_cycle[index] - take_cycle[index] + 1;
        int limit = cases[index].steps + LOAD_OVERHEAD;
        if (cases[index].contention == 0) begin
          check(cycles <= limit, $sformatf(
                "case %0d: load took %0d cycles, limit %0d", index, cycles, limit));
          if (cases[index].code == 2) worst_idle = cycles > worst_idle ? cycles : worst_idle;
        end
        if (cases[index].contention == 100) begin
          check(cycles <= limit + 2, $sformatf(
                "case %0d: load took %0d cycles under contention", index, cycles));
          if (cases[index].code == 2) worst_busy = cycles > worst_busy ? cycles : worst_busy;
        end
      end
    end
    $display("[%0d] phase %s: %0d loads, %0d groups, %0d output-unit reads (%0d refused cycles)",
             cycle, name, cases.size(), groups_seen, out_reads, out_refused);
    $display("  (1023,813) load, request to last group: %0d cycles idle, %0d with bank 0 contended",
             worst_idle, worst_busy);
  endtask

  // Restarts: a job loaded again from its unchanged region under the next attempt number, right
  // after its first load or after another job's load
  task automatic run_restarts(string name);
    int restarts = 0;
    phase_name = name;
    take_cycle.delete();
    last_cycle.delete();
    foreach (cases[index]) begin
      int attempt = $urandom_range((1 << ATTEMPT_WIDTH) - 1);
      int other;
      if (index % 4 != 0) continue;
      preload(index);
      request(index, attempt);
      if ($urandom_range(1) == 0) begin
        other = (index + 1) % cases.size();
        // A job index other than the restarted one, so its preload leaves that region alone
        if (cases[other].job != cases[index].job) begin
          preload(other);
          request(other);
        end
      end else if ($urandom_range(1) == 0) begin
        wait_drained();
        repeat ($urandom_range(6)) @(negedge clk);
      end
      for (int again = 1; again <= 1 + $urandom_range(1); again++) begin
        request(index, (attempt + again) % (1 << ATTEMPT_WIDTH));
        restarts++;
      end
      // The next restarted case reuses this job index, so its preload waits for these loads
      wait_drained();
    end
    check(restarts > 0, "no restart was loaded");
    $display("[%0d] phase %s: %0d restarts, %0d groups in all", cycle, name, restarts, groups_seen);
  endtask

  // Loads cut by a reset leave nothing behind
  function automatic void flush();
    expect_groups.delete();
    take_cycle.delete();
    last_cycle.delete();
  endfunction

  initial idle();

endmodule
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC

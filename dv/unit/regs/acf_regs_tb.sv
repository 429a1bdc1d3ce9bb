// Unit testbench for acf_regs
module acf_regs_tb;
  import acf_pkg::*;

  // Time units are left to the simulator, the test counts cycles only
  localparam int HALF_PERIOD = 5;

  // Register map
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_STATUS = 12'h004;
  localparam logic [11:0] ADDR_ABORT = 12'h008;
  localparam logic [11:0] ADDR_COMMIT = 12'h00C;
  localparam logic [11:0] ADDR_COMMIT_STATUS = 12'h010;
  localparam logic [11:0] ADDR_PARITY_INJECT = 12'h014;
  localparam logic [11:0] ADDR_DROP_COUNT = 12'h018;
  localparam logic [11:0] ADDR_RESTART_LIMIT = 12'h01C;
  localparam logic [11:0] ADDR_STATE_INJECT = 12'h020;
  localparam logic [11:0] ADDR_CONTEXTS = 12'h024;
  localparam logic [11:0] ADDR_TRACK_BOUND = 12'h028;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h400;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h404;

  localparam logic [31:0] ID_VALUE = 32'h4143_4631;
  localparam logic [31:0] RESET_CFG = 32'h7445_0002;
  localparam logic [31:0] RESET_MAP1 = 32'h0000_1A06;
  localparam logic [31:0] RESET_MAP3_LO = 32'h1C04_040C;
  localparam logic [31:0] RESET_MAP3_HI = 32'h141C_1C04;

  localparam int STORE_BANK0 = 0;
  localparam int STORE_BANK1 = 1;
  localparam int STORE_STAGING = 2;

  // STATE_INJECT stores and their index limits
  localparam int STATE_CHAN = 0;
  localparam int STATE_LLR = 1;
  localparam int STATE_MSG = 2;
  localparam int STATE_BUNDLE = 3;
  localparam int RING_LIMIT = 1023;
  localparam int BUNDLE_LIMIT = 33;
  localparam int CONTEXT_LIMIT = 3;

  // The stand-in for the output unit refuses this part of its range
  localparam logic [11:0] OUT_ERROR_BASE = 12'h600;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle = 0;

  always #(HALF_PERIOD) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // APB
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

  acf_admit_if admit ();
  acf_profile_if profile ();
  acf_abort_if abort ();
  acf_pass_if pass ();
  acf_stat_if stat ();
  acf_inject_if state_inject ();
  acf_track_if track ();

  acf_regs dut (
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
      .admit   (admit.regs),
      .profile (profile.regs),
      .abort   (abort.source),
      .pass_mon(pass.monitor),
      .stat    (stat.regs),
      .inject  (state_inject.source),
      .track   (track.regs)
  );

  // Pin drivers. Tasks set these right after a rising edge and the pins follow at the falling edge,
  // so a task that ends and one that starts in the same time step need no ordering between them.
  logic        drive_rst_n = 1'b0;
  logic [11:0] drive_paddr = '0;
  logic        drive_psel = 1'b0;
  logic        drive_penable = 1'b0;
  logic        drive_pwrite = 1'b0;
  logic [31:0] drive_pwdata = '0;
  logic [ 3:0] drive_pstrb = '0;
  logic        drive_admit_valid = 1'b0;
  logic [ 2:0] drive_admit_slot = '0;
  logic        drive_release_valid = 1'b0;
  logic [ 2:0] drive_release_slot = '0;
  logic        drive_release_bank = 1'b0;
  logic [ 4:0] drive_pending_count = '0;
  logic [ 2:0] drive_flight_count = '0;
  logic        drive_req_valid = 1'b0;
  logic [ 2:0] drive_req_slot = '0;
  logic        drive_req_bank = 1'b0;
  logic        drive_drop = 1'b0;

  always @(negedge clk) begin
    rst_n = drive_rst_n;
    paddr = drive_paddr;
    psel = drive_psel;
    penable = drive_penable;
    pwrite = drive_pwrite;
    pwdata = drive_pwdata;
    pstrb = drive_pstrb;
    admit.admit_valid = drive_admit_valid;
    admit.admit_slot = drive_admit_slot;
    admit.release_valid = drive_release_valid;
    admit.release_slot = drive_release_slot;
    admit.release_bank = drive_release_bank;
    admit.pending_count = drive_pending_count;
    admit.flight_count = drive_flight_count;
    profile.req_valid = drive_req_valid;
    profile.req_slot = drive_req_slot;
    profile.req_bank = drive_req_bank;
    pass.drop = drive_drop;
  end

  // Checks
  int unsigned checks = 0;
  int unsigned failures = 0;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      failures++;
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  task automatic check_value(input logic [31:0] actual, input logic [31:0] expected,
                             input string what);
    check(actual === expected, $sformatf("%s: read %08h, expected %08h", what, actual, expected));
  endtask

  // Expected state, kept from the register description
  logic        [31:0] exp_staging      [8] [4];
  bit                 exp_staging_bad  [8] [4];
  logic        [31:0] exp_bank         [8] [2] [4];
  bit                 exp_bank_bad     [8] [2] [4];
  bit                 exp_admission    [8];
  bit                 exp_pending      [8];
  int                 exp_live         [8] [2];
  int unsigned        exp_aborts;
  int                 exp_limit = 1;
  int                 exp_contexts = 3;
  int                 exp_bound = 127;

  function automatic logic [31:0] reset_word(input int word);
    case (word)
      0: return RESET_CFG;
      1: return RESET_MAP1;
      2: return RESET_MAP3_LO;
      default: return RESET_MAP3_HI;
    endcase
  endfunction

  function automatic void model_reset();
    for (int slot = 0; slot < 8; slot++) begin
      for (int word = 0; word < 4; word++) begin
        exp_staging[slot][word] = reset_word(word);
        exp_staging_bad[slot][word] = 1'b0;
        for (int bank = 0; bank < 2; bank++) begin
          exp_bank[slot][bank][word] = reset_word(word);
          exp_bank_bad[slot][bank][word] = 1'b0;
        end
      end
      exp_admission[slot] = 1'b0;
      exp_pending[slot]   = 1'b0;
      exp_live[slot][0]   = 0;
      exp_live[slot][1]   = 0;
    end
  endfunction

  function automatic void model_copy(input int slot);
    bit other;
    other = !exp_admission[slot];
    for (int word = 0; word < 4; word++) begin
      exp_bank[slot][other][word] = exp_staging[slot][word];
      exp_bank_bad[slot][other][word] = exp_staging_bad[slot][word];
    end
    exp_admission[slot] = other;
    exp_pending[slot]   = 1'b0;
  endfunction

  // Profile word rules: field ranges, reserved bits and the -16 map entry
  function automatic bit profile_word_ok(input int word, input logic [31:0] value);
    int code;
    int shortening;
    int entries;
    logic [7:0] field;
    if (word == 0) begin
      if ((value & 32'h0000_C00C) != 0) return 1'b0;
      code = int'(value[1:0]);
      shortening = int'(value[13:4]);
      if (code == 3) return 1'b0;
      if (shortening >= (code == 0 ? 45 : code == 1 ? 191 : 813)) return 1'b0;
      if (value[19:16] < 1 || value[19:16] > 8) return 1'b0;
      if (value[23:20] < 1 || value[23:20] > 8) return 1'b0;
      if (value[27:24] < 1 || value[27:24] > 8) return 1'b0;
      return 1'b1;
    end
    entries = word == 1 ? 2 : 4;
    // The upper half of the one-read map word is the tracking limit, 0 to 1023
    if (word == 1) begin
      if (value[31:16] > 16'd1023) return 1'b0;
      value[31:16] = '0;
    end
    for (int entry = 0; entry < 4; entry++) begin
      field = value[entry*8+:8];
      if (entry >= entries && field != 0) return 1'b0;
      if (field[7:5] != 0 || field[4:0] == 5'b10000) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      result[byte_index*8+:8] = strb[byte_index] ? data[byte_index*8+:8] : old[byte_index*8+:8];
    end
    return result;
  endfunction

  function automatic logic [11:0] staging_addr(input int slot, input int word);
    return 12'(32'h100 + slot * 32'h40 + word * 4);
  endfunction

  function automatic logic [11:0] bank_addr(input int slot, input int bank, input int word);
    return 12'(32'h110 + slot * 32'h40 + bank * 32'h10 + word * 4);
  endfunction

  function automatic logic [11:0] live_addr(input int slot);
    return 12'(32'h040 + slot * 4);
  endfunction

  // Monitors
  typedef struct {
    int unsigned cycle;
    logic [7:0]  tag;
  } abort_event_t;

  typedef struct {
    int unsigned cycle;
    logic        write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
  } stat_event_t;

  typedef struct {
    int unsigned cycle;
    bit          at_once;
    int          context_id;
    int          store;
    int          index;
  } inject_event_t;

  abort_event_t        aborts               [$];
  inject_event_t       injects              [$];
  stat_event_t         forwards             [$];
  int unsigned         commit_events        [$];
  int unsigned         drop_events = 0;
  int unsigned         drops_sent = 0;
  logic                profile_req_q = 1'b0;
  logic                in_reset_q = 1'b0;
  logic                access_commit_event;
  logic                access_bound_write;
  logic          [6:0] access_bound_value;
  int unsigned         bound_writes = 0;
  logic                release_commit_event;

  always @(posedge clk) begin
    if (rst_n) begin
      if (abort.valid) aborts.push_back('{cycle: cycle, tag: abort.tag});
      if (state_inject.valid) begin
        injects.push_back('{cycle: cycle, at_once: state_inject.at_once,
                          context_id: int'(state_inject.context_id),
                          store: int'(state_inject.store), index: int'(state_inject.index)});
      end
      if (stat.event_commit) commit_events.push_back(cycle);
      if (stat.event_drop) drop_events++;
      check(stat.event_drop == pass.drop, "event_drop differs from the drop input");
      check(profile.rsp_valid == profile_req_q, "profile response not one cycle after its request");
      if (track.bound_write) bound_writes++;
    end else begin
      check(!pready && !pslverr, "PREADY or PSLVERR high in reset");
      if (in_reset_q) begin
        check(!abort.valid && !stat.req && !profile.rsp_valid && !state_inject.valid,
              "output valid high in reset");
        check(admit.restart_limit == 2'd1, "RESTART_LIMIT not 1 in reset");
        check(admit.contexts == 2'd3, "CONTEXTS not 3 in reset");
        check(track.bound == 7'd127 && !track.bound_write,
              "TRACK_BOUND not 127 or written in reset");
      end
    end
    profile_req_q <= rst_n && profile.req_valid;
    in_reset_q <= !rst_n;
  end

  // Output unit stand-in: registered answer one cycle after the request
  logic [31:0] out_registers[logic [11:0]];

  always @(posedge clk) begin
    if (stat.req) begin
      forwards.push_back('{cycle: cycle, write: stat.write, addr: stat.addr, wdata: stat.wdata,
                         strb: stat.strb});
      stat.error <= stat.addr >= OUT_ERROR_BASE;
      if (stat.write) begin
        out_registers[stat.addr] = stat.wdata;
        stat.rdata <= '0;
      end else if (out_registers.exists(stat.addr)) begin
        stat.rdata <= out_registers[stat.addr];
      end else begin
        stat.rdata <= {20'hC0DE0, stat.addr};
      end
    end
  end

  // APB master
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output logic [31:0] rdata, output logic error,
                              output int unsigned done_cycle);
    int unsigned waits;
    int unsigned expected_waits;
    expected_waits = (addr >= 12'h400 && addr < 12'h800) ? 1 : 0;
    drive_psel = 1'b1;
    drive_penable = 1'b0;
    drive_pwrite = write;
    drive_paddr = addr;
    drive_pwdata = data;
    drive_pstrb = write ? strb : 4'h0;
    @(posedge clk);
    check(!pready, "PREADY high in a setup phase");
    drive_penable = 1'b1;
    waits = 0;
    @(posedge clk);
    while (!pready) begin
      check(!pslverr, "PSLVERR without PREADY");
      waits++;
      if (waits > 4) $fatal(1, "APB access to %03h never completed", addr);
      @(posedge clk);
    end
    rdata = prdata;
    error = pslverr;
    done_cycle = cycle;
    access_commit_event = stat.event_commit;
    access_bound_write = track.bound_write;
    access_bound_value = track.bound_value;
    check(waits == expected_waits, $sformatf("access to %03h took %0d wait states", addr, waits));
    drive_psel = 1'b0;
    drive_penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data, input bit expect_error,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic error;
    int unsigned done_cycle;
    apb_transfer(1'b1, addr, data, strb, rdata, error, done_cycle);
    check(error == expect_error, $sformatf(
          "write %08h to %03h strobes %h: PSLVERR %0b, expected %0b",
          data,
          addr,
          strb,
          error,
          expect_error
          ));
  endtask

  task automatic read_reg(input logic [11:0] addr, input logic [31:0] expected,
                          input bit expect_error = 1'b0);
    logic [31:0] rdata;
    logic error;
    int unsigned done_cycle;
    apb_transfer(1'b0, addr, 32'h0, 4'h0, rdata, error, done_cycle);
    check(error == expect_error, $sformatf(
          "read of %03h: PSLVERR %0b, expected %0b", addr, error, expect_error));
    if (!expect_error) check_value(rdata, expected, $sformatf("read of %03h", addr));
  endtask

  // Profile accesses with the expected outcome taken from the model
  task automatic write_staging(input int slot, input int word, input logic [31:0] data,
                               input logic [3:0] strb = 4'hF);
    logic [31:0] merged;
    bit expect_error;
    merged = merge(exp_staging[slot][word], data, strb);
    expect_error = exp_pending[slot] || !profile_word_ok(word, merged);
    write_reg(staging_addr(slot, word), data, expect_error, strb);
    if (!expect_error) begin
      exp_staging[slot][word] = merged;
      exp_staging_bad[slot][word] = 1'b0;
    end
  endtask

  task automatic write_profile(input int slot, input logic [31:0] words[4]);
    for (int word = 0; word < 4; word++) begin
      write_staging(slot, word, words[word]);
    end
  endtask

  // A directed write whose outcome is stated by hand as well
  task automatic directed(input int slot, input int word, input logic [31:0] data,
                          input logic [3:0] strb, input bit accepted);
    check(profile_word_ok(word, merge(exp_staging[slot][word], data, strb)) == accepted, $sformatf(
          "word rules disagree with the stated outcome for %08h", data));
    write_staging(slot, word, data, strb);
  endtask

  task automatic inject(input int slot, input int store, input int word,
                        input logic [3:0] strb = 4'hF);
    bit expect_error;
    expect_error = store == 3 || strb != 4'hF;
    write_reg(ADDR_PARITY_INJECT, 32'(slot) | (32'(store) << 4) | (32'(word) << 8), expect_error,
              strb);
    if (!expect_error) begin
      if (store == STORE_STAGING) exp_staging_bad[slot][word] = !exp_staging_bad[slot][word];
      else exp_bank_bad[slot][store][word] = !exp_bank_bad[slot][store][word];
    end
  endtask

  // A profile word with bad parity still returns its data
  task automatic read_profile_word(input logic [11:0] addr, input logic [31:0] expected,
                                   input bit parity_bad);
    logic [31:0] rdata;
    logic error;
    int unsigned done_cycle;
    apb_transfer(1'b0, addr, 32'h0, 4'h0, rdata, error, done_cycle);
    check(error == parity_bad, $sformatf(
          "read of %03h: PSLVERR %0b, expected %0b", addr, error, parity_bad));
    check_value(rdata, expected, $sformatf("read of %03h", addr));
  endtask

  task automatic check_profile_apb(input int slot);
    for (int word = 0; word < 4; word++) begin
      read_profile_word(staging_addr(slot, word), exp_staging[slot][word],
                        exp_staging_bad[slot][word]);
      for (int bank = 0; bank < 2; bank++) begin
        read_profile_word(bank_addr(slot, bank, word), exp_bank[slot][bank][word],
                          exp_bank_bad[slot][bank][word]);
      end
    end
  endtask

  // Dispatch reads, one request per cycle over all sixteen banks
  task automatic check_profile_port();
    int requests;
    int slot;
    int bank;
    bit ok;
    requests = 16;
    for (int index = 0; index <= requests; index++) begin
      if (index < requests) begin
        drive_req_valid = 1'b1;
        drive_req_slot  = 3'(index / 2);
        drive_req_bank  = 1'(index % 2);
      end else begin
        drive_req_valid = 1'b0;
      end
      @(posedge clk);
      if (index > 0) begin
        slot = (index - 1) / 2;
        bank = (index - 1) % 2;
        ok   = 1'b1;
        for (int word = 0; word < 4; word++) begin
          check_value(profile.rsp_words[word], exp_bank[slot][bank][word], $sformatf(
                      "profile port slot %0d bank %0d word %0d", slot, bank, word));
          ok = ok && !exp_bank_bad[slot][bank][word];
        end
        check(profile.rsp_parity_ok == ok, $sformatf(
              "profile port slot %0d bank %0d: parity ok %0b, expected %0b",
              slot,
              bank,
              profile.rsp_parity_ok,
              ok
              ));
      end
    end
  endtask

  task automatic check_all_profiles();
    for (int slot = 0; slot < 8; slot++) check_profile_apb(slot);
    check_profile_port();
  endtask

  task automatic check_commit_status();
    logic [31:0] expected;
    expected = '0;
    for (int slot = 0; slot < 8; slot++) begin
      expected[slot]   = exp_pending[slot];
      expected[8+slot] = exp_admission[slot];
    end
    read_reg(ADDR_COMMIT_STATUS, expected);
  endtask

  task automatic check_live();
    for (int slot = 0; slot < 8; slot++) begin
      read_reg(live_addr(slot), 32'(exp_live[slot][0]) | (32'(exp_live[slot][1]) << 8));
    end
  endtask

  // Job queue stand-in
  task automatic admit_job(input int slot, output bit bank);
    bank = exp_admission[slot];
    drive_admit_valid = 1'b1;
    drive_admit_slot = 3'(slot);
    @(posedge clk);
    check(admit.admission_bank[slot] == bank, $sformatf(
          "slot %0d admits into bank %0b", slot, admit.admission_bank[slot]));
    check(!admit.slot_hold[slot], $sformatf("slot %0d admitted while held", slot));
    drive_admit_valid = 1'b0;
    exp_live[slot][bank]++;
  endtask

  task automatic release_job(input int slot, input bit bank, output int unsigned release_cycle);
    drive_release_valid = 1'b1;
    drive_release_slot  = 3'(slot);
    drive_release_bank  = bank;
    @(posedge clk);
    release_cycle = cycle;
    release_commit_event = stat.event_commit;
    drive_release_valid = 1'b0;
    exp_live[slot][bank]--;
  endtask

  task automatic commit(input int slot, output int unsigned done_cycle);
    logic [31:0] rdata;
    logic error;
    bit expect_error;
    bit at_once;
    expect_error = exp_pending[slot];
    at_once = !exp_pending[slot] && exp_live[slot][!exp_admission[slot]] == 0;
    apb_transfer(1'b1, ADDR_COMMIT, 32'(slot), 4'hF, rdata, error, done_cycle);
    check(error == expect_error, $sformatf(
          "COMMIT %0d: PSLVERR %0b, expected %0b", slot, error, expect_error));
    if (at_once) model_copy(slot);
    else if (!expect_error) exp_pending[slot] = 1'b1;
  endtask

  // Waits for the flip that ends a pending commit, at most two cycles after the last release
  task automatic expect_drain_flip(input int slot, input int unsigned release_cycle);
    bit new_bank;
    bit event_seen;
    int unsigned flip_cycle;
    new_bank   = !exp_admission[slot];
    flip_cycle = 0;
    event_seen = release_commit_event;
    while (cycle < release_cycle + 3 && flip_cycle == 0) begin
      @(posedge clk);
      if (admit.admission_bank[slot] == new_bank) flip_cycle = cycle;
      else event_seen = stat.event_commit;
    end
    check(flip_cycle != 0 && flip_cycle <= release_cycle + 2, $sformatf(
          "slot %0d did not flip within two cycles of the release in cycle %0d", slot, release_cycle
          ));
    check(!admit.slot_hold[slot], $sformatf("slot %0d still held after its flip", slot));
    check(event_seen, $sformatf("no commit event with the flip of slot %0d", slot));
    model_copy(slot);
  endtask

  task automatic pulse_drops(input int count);
    for (int index = 0; index < count; index++) begin
      drive_drop = 1'b1;
      @(posedge clk);
      if (index % 3 == 2) begin
        drive_drop = 1'b0;
        @(posedge clk);
      end
    end
    drive_drop = 1'b0;
    drops_sent += count;
  endtask

  // The bus keeps a write in its access phase throughout the reset, which must have no effect
  task automatic apply_reset(input int cycles, input logic [11:0] bus_addr = ADDR_COMMIT,
                             input logic [31:0] bus_data = 32'h1);
    drive_rst_n = 1'b0;
    drive_psel = 1'b1;
    drive_penable = 1'b1;
    drive_paddr = bus_addr;
    drive_pwrite = 1'b1;
    drive_pwdata = bus_data;
    drive_pstrb = 4'hF;
    drive_req_valid = 1'b1;
    drive_drop = 1'b1;
    repeat (cycles) @(posedge clk);
    drive_rst_n = 1'b1;
    drive_psel = 1'b0;
    drive_penable = 1'b0;
    drive_req_valid = 1'b0;
    drive_drop = 1'b0;
    drive_admit_valid = 1'b0;
    drive_release_valid = 1'b0;
    model_reset();
    commit_events.delete();
    exp_limit = 1;
    exp_contexts = 3;
    exp_bound = 127;
  endtask

  task automatic check_reset_state();
    read_reg(ADDR_COMMIT_STATUS, 32'h0);
    read_reg(ADDR_DROP_COUNT, 32'h0);
    read_reg(ADDR_RESTART_LIMIT, 32'h1);
    check(admit.restart_limit == 2'd1, "restart limit not reset to 1");
    read_reg(ADDR_CONTEXTS, 32'h3);
    check(admit.contexts == 2'd3, "context count not reset to 3");
    read_reg(ADDR_TRACK_BOUND, 32'd127);
    check(track.bound == 7'd127, "tracking bound not reset to 127");
    check_live();
    check(admit.admission_bank == '0 && admit.slot_hold == '0, "commit state not reset");
    check_all_profiles();
  endtask

  // Tests
  task automatic test_reset_values();
    drive_pending_count = 5'd5;
    drive_flight_count  = 3'd3;
    read_reg(ADDR_ID, ID_VALUE);
    read_reg(ADDR_STATUS, 32'h0000_0305);
    drive_pending_count = 5'd16;
    drive_flight_count  = 3'd4;
    read_reg(ADDR_STATUS, 32'h0000_0410);
    drive_pending_count = '0;
    drive_flight_count  = '0;
    read_reg(ADDR_STATUS, 32'h0);
    read_reg(ADDR_ABORT, 32'h0);
    read_reg(ADDR_COMMIT, 32'h0);
    read_reg(ADDR_PARITY_INJECT, 32'h0);
    read_reg(ADDR_STATE_INJECT, 32'h0);
    check_reset_state();
    check(aborts.size() == 0 && forwards.size() == 0 && injects.size() == 0,
          "abort, injection or forward after reset reads");
  endtask

  task automatic test_unmapped_and_read_only();
    logic [11:0] unmapped[13] = '{
        12'h02C,
        12'h030,
        12'h03C,
        12'h060,
        12'h0FC,
        12'h130,
        12'h13C,
        12'h2F0,
        12'h300,
        12'h3FC,
        12'h800,
        12'h002,
        12'h101
    };
    foreach (unmapped[index]) begin
      read_reg(unmapped[index], 32'h0, 1'b1);
      write_reg(unmapped[index], 32'h0, 1'b1);
    end
    write_reg(ADDR_ID, 32'h0, 1'b1);
    write_reg(ADDR_STATUS, 32'h0, 1'b1);
    write_reg(ADDR_COMMIT_STATUS, 32'hFFFF, 1'b1);
    write_reg(live_addr(2), 32'h1F1F, 1'b1);
    read_reg(ADDR_ID, ID_VALUE);
    check_commit_status();
    check_live();
    check(forwards.size() == 0, "local address forwarded to the output unit");
  endtask

  task automatic test_profile_writes();
    logic [31:0] good[4] = '{32'h3786_0BC1, 32'h0000_0F11, 32'h0F11_0101, 32'h0103_0507};

    // Bounds of every CFG field
    directed(1, 0, 32'h7445_02C0, 4'hF, 1'b1);
    directed(1, 0, 32'h7445_02D0, 4'hF, 1'b0);
    directed(1, 0, 32'h7445_0BE1, 4'hF, 1'b1);
    directed(1, 0, 32'h7445_0BF1, 4'hF, 1'b0);
    directed(1, 0, 32'h7445_32C2, 4'hF, 1'b1);
    directed(1, 0, 32'h7445_32D2, 4'hF, 1'b0);
    directed(1, 0, 32'h7445_0003, 4'hF, 1'b0);
    directed(1, 0, 32'h7440_0002, 4'hF, 1'b0);
    directed(1, 0, 32'h7448_0002, 4'hF, 1'b1);
    directed(1, 0, 32'h7449_0002, 4'hF, 1'b0);
    directed(1, 0, 32'h7405_0002, 4'hF, 1'b0);
    directed(1, 0, 32'h7485_0002, 4'hF, 1'b1);
    directed(1, 0, 32'h7495_0002, 4'hF, 1'b0);
    directed(1, 0, 32'h7045_0002, 4'hF, 1'b0);
    directed(1, 0, 32'h7845_0002, 4'hF, 1'b1);
    directed(1, 0, 32'h7945_0002, 4'hF, 1'b0);
    directed(1, 0, 32'hF445_0002, 4'hF, 1'b1);
    directed(1, 0, 32'h8445_0002, 4'hF, 1'b1);
    directed(1, 0, 32'h8405_0002, 4'hF, 1'b0);
    directed(1, 0, 32'h0445_0002, 4'hF, 1'b1);

    // Reserved bits, also beside ALGORITHM
    directed(1, 0, 32'h7445_0006, 4'hF, 1'b0);
    directed(1, 0, 32'h7445_000A, 4'hF, 1'b0);
    directed(1, 0, 32'h7445_4002, 4'hF, 1'b0);
    directed(1, 0, 32'hF445_8002, 4'hF, 1'b0);
    directed(1, 1, 32'h0000_0020, 4'hF, 1'b0);
    directed(1, 2, 32'h0000_00E0, 4'hF, 1'b0);
    directed(1, 3, 32'h8000_0000, 4'hF, 1'b0);

    // Map entries, -16 refused and -15 accepted
    directed(1, 1, 32'h0000_100F, 4'hF, 1'b0);
    directed(1, 1, 32'h0000_1010, 4'hF, 1'b0);
    directed(1, 1, 32'h0000_1111, 4'hF, 1'b1);
    directed(1, 2, 32'h1011_1111, 4'hF, 1'b0);
    directed(1, 2, 32'h1111_1111, 4'hF, 1'b1);
    directed(1, 3, 32'h1111_1110, 4'hF, 1'b0);
    directed(1, 3, 32'h0F0F_0F0F, 4'hF, 1'b1);

    // Tracking limit in the upper half of the one-read map word, 0 to 1023
    directed(1, 1, 32'h0001_0000, 4'hF, 1'b1);
    directed(1, 1, 32'h03FF_1111, 4'hF, 1'b1);
    directed(1, 1, 32'h0400_1111, 4'hF, 1'b0);
    directed(1, 1, 32'hFFFF_1111, 4'hF, 1'b0);
    directed(1, 1, 32'h8000_0000, 4'hF, 1'b0);
    directed(1, 1, 32'h0400_1010, 4'hF, 1'b0);
    directed(1, 1, 32'h0000_1111, 4'hF, 1'b1);

    // The check applies to the word after merging the strobes
    directed(2, 0, 32'h7445_3202, 4'hF, 1'b1);
    directed(2, 0, 32'hFFFF_FF00, 4'b0001, 1'b0);
    directed(2, 0, 32'hFFFF_FF22, 4'b0001, 1'b1);
    directed(2, 0, 32'h0000_0000, 4'b0001, 1'b0);
    directed(2, 0, 32'h00F0_0000, 4'b0100, 1'b0);
    directed(2, 0, 32'h0085_0000, 4'b0100, 1'b1);
    directed(2, 0, 32'hF000_0000, 4'b1000, 1'b0);
    directed(2, 0, 32'hF400_0000, 4'b1000, 1'b1);
    directed(2, 0, 32'h7400_0000, 4'b1000, 1'b1);
    directed(2, 0, 32'hFFFF_FFFF, 4'b0000, 1'b1);
    directed(2, 1, 32'hFFFF_10FF, 4'b0010, 1'b0);
    directed(2, 1, 32'hFFFF_11FF, 4'b0010, 1'b1);
    directed(2, 1, 32'h0400_0000, 4'b1000, 1'b0);
    directed(2, 1, 32'h0003_0000, 4'b0100, 1'b1);
    directed(2, 1, 32'h0400_0000, 4'b1000, 1'b0);
    directed(2, 1, 32'h0300_0000, 4'b1000, 1'b1);
    directed(2, 1, 32'hFFFF_FFFF, 4'b1000, 1'b0);

    // Bank words never take a write
    for (int bank = 0; bank < 2; bank++) begin
      for (int word = 0; word < 4; word++) begin
        write_reg(bank_addr(3, bank, word), good[word], 1'b1);
      end
    end
    write_profile(3, good);
    check(
        exp_staging[1][0] == 32'h0445_0002 && exp_staging[2][0] == 32'h7485_3222 &&
          exp_staging[1][1] == 32'h0000_1111 && exp_staging[2][1] == 32'h0303_1106 &&
          exp_staging[3][0] == good[0],
        "directed staging sequence ended in an unexpected state");
    check_all_profiles();
  endtask

  localparam int RESERVED_INJECT_BITS[7] = '{10, 11, 14, 15, 18, 21, 31};

  // Random staging writes against the field rules
  localparam int RESERVED_CFG_BITS[4] = '{2, 3, 14, 15};

  function automatic logic [31:0] random_value(input int word);
    logic [31:0] value;
    int code;
    int limit;
    if (word == 0) begin
      code = $urandom_range(0, 2);
      limit = code == 0 ? 45 : code == 1 ? 191 : 813;
      value = 32'(code);
      value[13:4] = 10'($urandom_range(0, 9) == 0 ? $urandom_range(0, 1023) : $urandom_range(0, 3)
                        == 0 ? limit - 2 + $urandom_range(0, 3) : $urandom_range(0, limit - 1));
      value[19:16] = 4'($urandom_range(0, 7) == 0 ? $urandom_range(0, 15) : $urandom_range(1, 8));
      value[23:20] = 4'($urandom_range(0, 7) == 0 ? $urandom_range(0, 15) : $urandom_range(1, 8));
      value[27:24] = 4'($urandom_range(0, 7) == 0 ? $urandom_range(0, 15) : $urandom_range(1, 8));
      value[30:28] = 3'($urandom_range(0, 7));
      value[31] = 1'($urandom_range(0, 1));
      if ($urandom_range(0, 9) == 0) value[1:0] = 2'd3;
      if ($urandom_range(0, 9) == 0) value[RESERVED_CFG_BITS[$urandom_range(0, 3)]] = 1'b1;
    end else begin
      value = '0;
      for (int entry = 0; entry < 4; entry++) begin
        if (word > 1 || entry < 2 || $urandom_range(0, 9) == 0) begin
          value[entry*8+:5] = 5'($urandom_range(0, 31));
        end
        if ($urandom_range(0, 19) == 0) value[entry*8+5+:3] = 3'($urandom_range(1, 7));
      end
      if (word == 1) begin
        case ($urandom_range(
            0, 4
        ))
          0: value[31:16] = '0;
          1: value[31:16] = 16'($urandom_range(1022, 1025));
          2: value[31:16] = 16'($urandom_range(1024, 65535));
          default: value[31:16] = 16'($urandom_range(1, 1023));
        endcase
      end
    end
    return value;
  endfunction

  task automatic test_random_staging(input int writes);
    int slot;
    int word;
    int accepted;
    int refused;
    logic [31:0] value;
    logic [3:0] strb;
    accepted = 0;
    refused  = 0;
    for (int index = 0; index < writes; index++) begin
      slot  = $urandom_range(0, 7);
      word  = $urandom_range(0, 3);
      strb  = $urandom_range(0, 1) != 0 ? 4'hF : 4'($urandom_range(0, 15));
      value = random_value(word);
      if (profile_word_ok(word, merge(exp_staging[slot][word], value, strb))) accepted++;
      else refused++;
      write_staging(slot, word, value, strb);
      read_profile_word(staging_addr(slot, word), exp_staging[slot][word], 1'b0);
    end
    $display("random staging writes: %0d accepted, %0d refused", accepted, refused);
    check(accepted > writes / 10 && refused > writes / 10, "random writes missed one outcome");
  endtask

  task automatic test_commit_at_once();
    logic [31:0] profile_a[4] = '{32'h1385_02C0, 32'h0000_0C04, 32'h0C04_0404, 32'h1C1C_1414};
    int unsigned done_cycle;
    bit bank;
    bit first_bank;

    // Commit with an admission in the same access cycle
    write_profile(3, profile_a);
    fork
      commit(3, done_cycle);
      begin
        @(posedge clk);
        admit_job(3, first_bank);
      end
    join
    check(first_bank == 1'b0, "admission in the commit cycle did not bind the old bank");
    check(access_commit_event, "no commit event in the access cycle of the commit");
    admit_job(3, bank);
    check(bank == 1'b1, "admission after the commit did not bind the new bank");
    check_commit_status();
    check_live();
    check_profile_apb(3);
    check_profile_port();
  endtask

  task automatic test_pending_commit();
    logic [31:0] profile_b[4] = '{32'h5123_0001, 32'h0000_0F0F, 32'h0101_0101, 32'h1F1F_1F1F};
    logic [31:0] profile_c[4] = '{32'h3888_0011, 32'h0000_0102, 32'h0304_0506, 32'h0708_090A};
    int unsigned done_cycle;
    int unsigned release_cycle;
    int unsigned events_before;
    bit bank;

    // Slot 3 has one live job in each bank, bank 1 admitting
    check(exp_live[3][0] == 1 && exp_live[3][1] == 1 && exp_admission[3] == 1'b1,
          "pending commit test starts from the wrong state");
    write_profile(3, profile_b);
    events_before = commit_events.size();
    commit(3, done_cycle);
    check(exp_pending[3], "second commit before the drain not expected pending");
    @(posedge clk);
    check(admit.slot_hold[3] && admit.admission_bank[3] == 1'b1, "slot 3 not held while pending");
    check_commit_status();

    // Refused while pending
    commit(3, done_cycle);
    write_reg(ADDR_COMMIT, 32'h3, 1'b1, 4'b0111);
    write_staging(3, 0, 32'h7445_0002);
    write_staging(3, 2, 32'h0101_0101, 4'b0001);
    inject(3, 3, 0);
    check_commit_status();
    check_profile_apb(3);

    // Other slots carry on
    write_profile(4, profile_c);
    commit(4, done_cycle);
    check(access_commit_event, "no commit event for slot 4");
    admit_job(4, bank);
    check(bank == 1'b1, "slot 4 admission after its commit");

    // Releasing the admitting bank's job does not end the hold
    release_job(3, 1'b1, release_cycle);
    repeat (4) @(posedge clk);
    check(admit.slot_hold[3] && admit.admission_bank[3] == 1'b1,
          "hold ended by a release of the admitting bank");
    check(commit_events.size() == events_before + 1, "unexpected commit event while pending");

    // The last job of the old bank completes
    release_job(3, 1'b0, release_cycle);
    expect_drain_flip(3, release_cycle);
    check_commit_status();
    check_live();
    check_profile_apb(3);
    check_profile_port();
    admit_job(3, bank);
    check(bank == 1'b0, "admission after the drain did not bind the new bank");

    // A commit in the cycle of the last release is pending, then flips
    commit(3, done_cycle);
    check(!exp_pending[3] && exp_admission[3] == 1'b1, "slot 3 commit with bank 1 drained");
    write_profile(3, profile_c);
    fork
      commit(3, done_cycle);
      begin
        @(posedge clk);
        release_job(3, 1'b0, release_cycle);
      end
    join
    check(exp_pending[3], "commit in the release cycle not expected pending");
    expect_drain_flip(3, release_cycle);
    check_commit_status();
    check_profile_apb(3);

    // Drain the remaining jobs
    release_job(4, 1'b1, release_cycle);
    check_live();
  endtask

  task automatic test_live_counters();
    int unsigned release_cycle;
    bit bank_a;
    bit bank_b;
    bit bank_c;
    admit_job(6, bank_a);
    admit_job(6, bank_b);
    admit_job(7, bank_c);
    check_live();

    // Admission and release of the same counter in one cycle
    drive_admit_valid = 1'b1;
    drive_admit_slot = 3'd6;
    drive_release_valid = 1'b1;
    drive_release_slot = 3'd6;
    drive_release_bank = bank_a;
    @(posedge clk);
    drive_release_slot = 3'd7;
    drive_release_bank = bank_c;
    @(posedge clk);
    drive_admit_valid   = 1'b0;
    drive_release_valid = 1'b0;
    exp_live[6][bank_a] += 1;
    exp_live[7][bank_c] -= 1;
    check_live();

    // Twenty live jobs on one bank, the most the queue can hold
    for (int index = 0; index < 17; index++) admit_job(6, bank_a);
    check(exp_live[6][bank_a] == 20, "live count setup");
    check_live();
    for (int index = 0; index < 20; index++) release_job(6, bank_a, release_cycle);
    check_live();
  endtask

  task automatic test_parity_injection();
    int unsigned done_cycle;
    bit bank;

    // Staging word: read keeps the data and reports PSLVERR, a second flip repairs it
    inject(5, STORE_STAGING, 1);
    check_profile_apb(5);
    inject(5, STORE_STAGING, 1);
    read_reg(staging_addr(5, 1), exp_staging[5][1]);

    // Bank word, seen by APB and by the profile port
    inject(5, STORE_BANK0, 2);
    inject(5, STORE_BANK1, 3);
    check_profile_apb(5);
    check_profile_port();
    inject(5, STORE_BANK0, 2);
    inject(5, STORE_BANK1, 3);

    // A corrupted staging word keeps its bad parity through a commit
    inject(5, STORE_STAGING, 0);
    commit(5, done_cycle);
    check_profile_apb(5);
    check_profile_port();

    // Injection on a bank with live jobs
    admit_job(5, bank);
    inject(5, int'(bank), 1);
    check_profile_port();

    // A fresh staging write stores correct parity
    write_staging(5, 0, 32'h7445_0001);
    read_reg(staging_addr(5, 0), 32'h7445_0001);

    // Refused injections
    inject(5, 3, 0);
    inject(5, STORE_BANK0, 0, 4'b1110);
    inject(5, STORE_STAGING, 1, 4'b0000);
    check_profile_apb(5);
  endtask

  task automatic test_abort();
    logic [31:0] rdata;
    logic error;
    int unsigned done_cycle;
    int unsigned first;
    first = aborts.size();

    apb_transfer(1'b1, ADDR_ABORT, 32'h0000_00A7, 4'hF, rdata, error, done_cycle);
    check(!error, "ABORT write refused");
    repeat (3) @(posedge clk);
    check(aborts.size() == first + 1, "ABORT write did not give exactly one pulse");
    if (aborts.size() == first + 1) begin
      check(aborts[first].cycle == done_cycle + 1 && aborts[first].tag == 8'hA7, $sformatf(
            "abort pulse in cycle %0d with tag %02h, access phase ended in cycle %0d",
            aborts[first].cycle,
            aborts[first].tag,
            done_cycle
            ));
    end

    // Partial strobes are refused, upper data bits are ignored
    write_reg(ADDR_ABORT, 32'h0000_0011, 1'b1, 4'b0001);
    write_reg(ADDR_ABORT, 32'h0000_0012, 1'b1, 4'b1110);
    apb_transfer(1'b1, ADDR_ABORT, 32'hFFFF_FF3C, 4'hF, rdata, error, done_cycle);
    check(!error, "ABORT write refused");

    // Back to back
    apb_transfer(1'b1, ADDR_ABORT, 32'h0000_0001, 4'hF, rdata, error, done_cycle);
    apb_transfer(1'b1, ADDR_ABORT, 32'h0000_0002, 4'hF, rdata, error, done_cycle);
    repeat (2) @(posedge clk);
    check(aborts.size() == first + 4, "abort pulse count");
    if (aborts.size() == first + 4) begin
      check(aborts[first+1].tag == 8'h3C, "abort tag from the low byte only");
      check(
          aborts[first+2].tag == 8'h01 && aborts[first+3].tag == 8'h02 &&
            aborts[first+3].cycle == done_cycle + 1,
          "back-to-back abort pulses");
    end
    exp_aborts += 4;
  endtask

  task automatic test_drop_count();
    logic [31:0] rdata;
    logic error;
    int unsigned done_cycle;

    pulse_drops(5);
    read_reg(ADDR_DROP_COUNT, 32'd5);
    write_reg(ADDR_DROP_COUNT, 32'h0000_0000, 1'b0, 4'b0001);
    read_reg(ADDR_DROP_COUNT, 32'd0);
    pulse_drops(3);
    read_reg(ADDR_DROP_COUNT, 32'd3);

    // A clear in the same cycle as a drop wins
    fork
      apb_transfer(1'b1, ADDR_DROP_COUNT, 32'hFFFF_FFFF, 4'hF, rdata, error, done_cycle);
      begin
        @(posedge clk);
        drive_drop = 1'b1;
        @(posedge clk);
        drive_drop = 1'b0;
        drops_sent++;
      end
    join
    read_reg(ADDR_DROP_COUNT, 32'd0);

    // Saturation at 0xFFFF
    pulse_drops(65_540);
    read_reg(ADDR_DROP_COUNT, 32'h0000_FFFF);
    write_reg(ADDR_DROP_COUNT, 32'h0, 1'b0);
    read_reg(ADDR_DROP_COUNT, 32'd0);
    check(drop_events == drops_sent, $sformatf(
          "%0d drop events for %0d drops", drop_events, drops_sent));
  endtask

  // RESTART_LIMIT, with the value on the admission port from the cycle after the access

  task automatic write_limit(input logic [31:0] data, input logic [3:0] strb, input bit refused,
                             input bit changes);
    logic [31:0] rdata;
    logic error;
    int unsigned done_cycle;
    int old_limit;
    old_limit = exp_limit;
    apb_transfer(1'b1, ADDR_RESTART_LIMIT, data, strb, rdata, error, done_cycle);
    check(
        error == refused, $sformatf(
        "RESTART_LIMIT write %08h strobes %h: PSLVERR %0b, expected %0b", data, strb, error, refused
        ));
    check(admit.restart_limit == 2'(old_limit), "restart limit changed in the access cycle");
    if (changes) exp_limit = int'(data[1:0]);
    @(posedge clk);
    check(admit.restart_limit == 2'(exp_limit), $sformatf(
          "restart limit %0d after write %08h strobes %h, expected %0d",
          admit.restart_limit,
          data,
          strb,
          exp_limit
          ));
    read_reg(ADDR_RESTART_LIMIT, exp_limit);
  endtask

  task automatic test_restart_limit();
    read_reg(ADDR_RESTART_LIMIT, 32'h1);
    write_limit(32'h0, 4'hF, 1'b0, 1'b1);
    write_limit(32'h3, 4'hF, 1'b0, 1'b1);
    write_limit(32'h2, 4'h1, 1'b0, 1'b1);

    // Reserved bits in a written byte
    write_limit(32'h0000_0004, 4'hF, 1'b1, 1'b0);
    write_limit(32'h0000_0081, 4'h1, 1'b1, 1'b0);
    write_limit(32'h0000_0100, 4'h3, 1'b1, 1'b0);
    write_limit(32'h8000_0001, 4'hF, 1'b1, 1'b0);

    // Bytes without a strobe are not written, so their bits are ignored
    write_limit(32'hFFFF_FF01, 4'h1, 1'b0, 1'b1);

    // No pstrb[0]: nothing changes and nothing is refused
    write_limit(32'h0000_0003, 4'hE, 1'b0, 1'b0);
    write_limit(32'hFFFF_FFFF, 4'hE, 1'b0, 1'b0);
    write_limit(32'h0000_0002, 4'h0, 1'b0, 1'b0);
    write_limit(32'h0, 4'hF, 1'b0, 1'b1);
    check(injects.size() == 0 && aborts.size() == exp_aborts, "restart limit writes gave pulses");
  endtask

  // CONTEXTS, with the value on the admission port from the cycle after the access
  task automatic write_contexts(input logic [31:0] data, input logic [3:0] strb, input bit refused,
                                input bit changes);
    logic [31:0] rdata;
    logic error;
    int unsigned done_cycle;
    int old_contexts;
    old_contexts = exp_contexts;
    apb_transfer(1'b1, ADDR_CONTEXTS, data, strb, rdata, error, done_cycle);
    check(error == refused, $sformatf(
          "CONTEXTS write %08h strobes %h: PSLVERR %0b, expected %0b", data, strb, error, refused));
    check(admit.contexts == 2'(old_contexts), "context count changed in the access cycle");
    if (changes) exp_contexts = int'(data[1:0]);
    @(posedge clk);
    check(admit.contexts == 2'(exp_contexts), $sformatf(
          "context count %0d after write %08h strobes %h, expected %0d",
          admit.contexts,
          data,
          strb,
          exp_contexts
          ));
    read_reg(ADDR_CONTEXTS, exp_contexts);
  endtask

  task automatic test_contexts();
    read_reg(ADDR_CONTEXTS, 32'h3);
    write_contexts(32'h2, 4'hF, 1'b0, 1'b1);
    write_contexts(32'h3, 4'hF, 1'b0, 1'b1);
    write_contexts(32'h2, 4'h1, 1'b0, 1'b1);

    // Values below two
    write_contexts(32'h0, 4'hF, 1'b1, 1'b0);
    write_contexts(32'h1, 4'hF, 1'b1, 1'b0);
    write_contexts(32'h1, 4'h1, 1'b1, 1'b0);
    write_contexts(32'hFFFF_FF00, 4'h1, 1'b1, 1'b0);

    // Reserved bits in a written byte
    write_contexts(32'h0000_0007, 4'hF, 1'b1, 1'b0);
    write_contexts(32'h0000_0083, 4'h1, 1'b1, 1'b0);
    write_contexts(32'h0000_0103, 4'h3, 1'b1, 1'b0);
    write_contexts(32'h8000_0003, 4'hF, 1'b1, 1'b0);
    write_contexts(32'h0001_0002, 4'h5, 1'b1, 1'b0);

    // Bytes without a strobe are not written, so their bits are ignored
    write_contexts(32'hFFFF_FF03, 4'h1, 1'b0, 1'b1);
    write_contexts(32'h0000_0102, 4'h1, 1'b0, 1'b1);

    // No pstrb[0]: nothing changes and nothing is refused, whatever the value
    write_contexts(32'h0000_0003, 4'hE, 1'b0, 1'b0);
    write_contexts(32'h0000_0000, 4'hE, 1'b0, 1'b0);
    write_contexts(32'h0000_0001, 4'h0, 1'b0, 1'b0);
    write_contexts(32'hFFFF_FFFF, 4'hE, 1'b0, 1'b0);
    write_contexts(32'h3, 4'hF, 1'b0, 1'b1);

    // The restart limit and the context count are separate fields
    write_limit(32'h2, 4'hF, 1'b0, 1'b1);
    write_contexts(32'h2, 4'hF, 1'b0, 1'b1);
    read_reg(ADDR_RESTART_LIMIT, 32'h2);
    write_limit(32'h0, 4'hF, 1'b0, 1'b1);
    read_reg(ADDR_CONTEXTS, 32'h2);
    check(injects.size() == 0 && aborts.size() == exp_aborts, "context count writes gave pulses");
  endtask

  // TRACK_BOUND: the output unit sees the written value in the access cycle, and the register
  // holds it from the next cycle on
  task automatic write_bound(input logic [31:0] data, input logic [3:0] strb, input bit refused,
                             input bit changes);
    logic [31:0] rdata;
    logic error;
    int unsigned done_cycle;
    int old_bound;
    int first;
    old_bound = exp_bound;
    first = bound_writes;
    apb_transfer(1'b1, ADDR_TRACK_BOUND, data, strb, rdata, error, done_cycle);
    check(error == refused, $sformatf(
          "TRACK_BOUND write %08h strobes %h: PSLVERR %0b, expected %0b", data, strb, error, refused
          ));
    check(track.bound == 7'(old_bound), "tracking bound changed in the access cycle");
    check(access_bound_write == changes, $sformatf(
          "bound write pulse %0b in the access cycle of %08h strobes %h, expected %0b",
          access_bound_write,
          data,
          strb,
          changes
          ));
    if (changes) begin
      exp_bound = int'(data[6:0]);
      check(access_bound_value == 7'(exp_bound), $sformatf(
            "bound write carries %0d, expected %0d", access_bound_value, exp_bound));
    end
    @(posedge clk);
    check(bound_writes == first + int'(changes), "bound write pulses outside the access cycle");
    check(track.bound == 7'(exp_bound), $sformatf(
          "tracking bound %0d after write %08h strobes %h, expected %0d",
          track.bound,
          data,
          strb,
          exp_bound
          ));
    read_reg(ADDR_TRACK_BOUND, exp_bound);
  endtask

  task automatic test_track_bound();
    int first;
    first = bound_writes;
    read_reg(ADDR_TRACK_BOUND, 32'd127);
    write_bound(32'd0, 4'hF, 1'b0, 1'b1);
    write_bound(32'd5, 4'hF, 1'b0, 1'b1);
    write_bound(32'd127, 4'hF, 1'b0, 1'b1);
    write_bound(32'h40, 4'h1, 1'b0, 1'b1);
    write_bound(32'd1, 4'hF, 1'b0, 1'b1);

    // Reserved bits in a written byte, 128 and above included
    write_bound(32'h0000_0080, 4'hF, 1'b1, 1'b0);
    write_bound(32'h0000_00FF, 4'h1, 1'b1, 1'b0);
    write_bound(32'h0000_0100, 4'h3, 1'b1, 1'b0);
    write_bound(32'h0001_0005, 4'h5, 1'b1, 1'b0);
    write_bound(32'h8000_0001, 4'hF, 1'b1, 1'b0);
    write_bound(32'hFFFF_FFFF, 4'hF, 1'b1, 1'b0);

    // Bytes without a strobe are not written, so their bits are ignored
    write_bound(32'hFFFF_FF07, 4'h1, 1'b0, 1'b1);
    write_bound(32'h0000_017E, 4'h1, 1'b0, 1'b1);

    // No pstrb[0]: nothing changes and nothing is refused, whatever the value
    write_bound(32'h0000_0003, 4'hE, 1'b0, 1'b0);
    write_bound(32'hFFFF_FFFF, 4'hE, 1'b0, 1'b0);
    write_bound(32'h0000_0002, 4'h0, 1'b0, 1'b0);

    // The bound, the restart limit and the context count are separate fields
    write_bound(32'd9, 4'hF, 1'b0, 1'b1);
    write_limit(32'h3, 4'hF, 1'b0, 1'b1);
    write_contexts(32'h2, 4'hF, 1'b0, 1'b1);
    read_reg(ADDR_TRACK_BOUND, 32'd9);
    write_bound(32'd127, 4'hF, 1'b0, 1'b1);
    read_reg(ADDR_RESTART_LIMIT, 32'h3);
    read_reg(ADDR_CONTEXTS, 32'h2);
    write_limit(32'h1, 4'hF, 1'b0, 1'b1);
    write_contexts(32'h3, 4'hF, 1'b0, 1'b1);
    check(bound_writes == first + 9, $sformatf(
          "%0d bound write pulses for 9 accepted writes", bound_writes - first));
    check(injects.size() == 0 && aborts.size() == exp_aborts && forwards.size() == 0,
          "tracking bound writes gave pulses or forwards");
  endtask

  // The limit field travels with the one-read map word into the bank and to job tracking
  task automatic test_limit_commit();
    int unsigned done_cycle;
    int slot;
    slot = -1;
    for (int index = 7; index >= 0; index--) begin
      if (!exp_pending[index] && exp_live[index][0] == 0 && exp_live[index][1] == 0) slot = index;
    end
    check(slot >= 0, "no drained slot for the limit commit test");
    if (slot < 0) return;
    write_staging(slot, 1, 32'h0155_0C04);
    write_staging(slot, 1, 32'h0400_0C04);
    check(exp_staging[slot][1] == 32'h0155_0C04, "limit 1024 was taken by the model");
    commit(slot, done_cycle);
    check(exp_bank[slot][exp_admission[slot]][1] == 32'h0155_0C04,
          "committed limit missing from the model");
    write_staging(slot, 1, 32'h03FF_0000);
    commit(slot, done_cycle);
    check(exp_bank[slot][exp_admission[slot]][1] == 32'h03FF_0000,
          "second committed limit missing from the model");
    check_profile_apb(slot);
    check_profile_port();
  endtask

  // ALGORITHM through staging, commit, binding and the drain of the old bank. The profile port
  // must show each bank's own algorithm to job tracking for as long as that bank has a live job.
  task automatic check_bank_algorithm(input int slot, input int bank, input algorithm_e expected);
    profile_t unpacked;
    drive_req_valid = 1'b1;
    drive_req_slot  = 3'(slot);
    drive_req_bank  = 1'(bank);
    @(posedge clk);
    drive_req_valid = 1'b0;
    @(posedge clk);
    unpacked = profile_unpack(profile.rsp_words);
    check(unpacked.cfg.algorithm == expected && profile.rsp_words[0] == exp_bank[slot][bank][0],
          $sformatf("slot %0d bank %0d reads ALGORITHM %0d in CFG %08h, expected %0d", slot,
                    bank, unpacked.cfg.algorithm, profile.rsp_words[0], expected));
  endtask

  localparam logic [31:0] TABLE_CFG = 32'hC445_02C1;
  localparam logic [31:0] MINSUM_CFG = 32'h4445_02C1;
  localparam logic [31:0] TABLE_CFG_NEXT = 32'hC475_02C1;

  task automatic test_algorithm_commit();
    int unsigned done_cycle;
    int unsigned release_cycle;
    int slot;
    bit table_bank;
    bit minsum_bank;
    bit bank;
    slot = -1;
    for (int index = 7; index >= 0; index--) begin
      if (!exp_pending[index] && exp_live[index][0] == 0 && exp_live[index][1] == 0) slot = index;
    end
    check(slot >= 0, "no drained slot for the ALGORITHM commit test");
    if (slot < 0) return;

    // Written, read back, committed at once and bound
    write_staging(slot, 0, TABLE_CFG);
    read_profile_word(staging_addr(slot, 0), TABLE_CFG, 1'b0);
    check(exp_staging[slot][0] == TABLE_CFG, "CFG word with ALGORITHM set was refused");
    commit(slot, done_cycle);
    table_bank = exp_admission[slot];
    read_profile_word(bank_addr(slot, table_bank, 0), TABLE_CFG, 1'b0);
    admit_job(slot, bank);
    check(bank == table_bank, "job not bound to the bank that holds the table profile");
    check_bank_algorithm(slot, table_bank, ALGORITHM_TABLE);

    // Back to min-sum while the table job is live: the commit flips at once into the other bank,
    // and the table bank stays as it was
    write_staging(slot, 0, MINSUM_CFG);
    commit(slot, done_cycle);
    minsum_bank = exp_admission[slot];
    check(minsum_bank != table_bank, "min-sum commit did not flip the admission bank");
    admit_job(slot, bank);
    check(bank == minsum_bank, "job after the min-sum commit not bound to the new bank");
    check_bank_algorithm(slot, table_bank, ALGORITHM_TABLE);
    check_bank_algorithm(slot, minsum_bank, ALGORITHM_MINSUM);

    // A third commit waits for the table job and then replaces its bank
    write_staging(slot, 0, TABLE_CFG_NEXT);
    commit(slot, done_cycle);
    check(exp_pending[slot], "commit over a live bank did not wait");
    check_bank_algorithm(slot, table_bank, ALGORITHM_TABLE);
    check_value(profile.rsp_words[0], TABLE_CFG, "table bank while its job is live");
    release_job(slot, table_bank, release_cycle);
    expect_drain_flip(slot, release_cycle);
    check_bank_algorithm(slot, table_bank, ALGORITHM_TABLE);
    check_value(profile.rsp_words[0], TABLE_CFG_NEXT, "table bank after the drain");
    check_bank_algorithm(slot, minsum_bank, ALGORITHM_MINSUM);
    release_job(slot, minsum_bank, release_cycle);
    check_commit_status();
    check_live();
    check_profile_apb(slot);
    check_profile_port();
  endtask

  // STATE_INJECT: fields, refusals and the pulse in the cycle after the access
  function automatic logic [31:0] state_inject_word(input int store, input int index,
                                                    input int context_id, input bit next_write);
    return index | (store << 12) | (context_id << 16) | (32'(next_write) << 20);
  endfunction

  task automatic write_state_inject(input logic [31:0] data, input logic [3:0] strb,
                                    input bit refused);
    logic [31:0] rdata;
    logic error;
    int unsigned done_cycle;
    int first;
    first = injects.size();
    apb_transfer(1'b1, ADDR_STATE_INJECT, data, strb, rdata, error, done_cycle);
    check(
        error == refused, $sformatf(
        "STATE_INJECT write %08h strobes %h: PSLVERR %0b, expected %0b", data, strb, error, refused
        ));
    repeat (3) @(posedge clk);
    if (refused) begin
      check(injects.size() == first, $sformatf("refused STATE_INJECT %08h gave a pulse", data));
    end else begin
      check(injects.size() == first + 1, $sformatf(
            "STATE_INJECT %08h gave %0d pulses", data, injects.size() - first));
      if (injects.size() == first + 1) begin
        check(injects[first].cycle == done_cycle + 1, $sformatf(
              "injection pulse in cycle %0d, access phase ended in cycle %0d",
              injects[first].cycle,
              done_cycle
              ));
        check(
            injects[first].index == int'(data[9:0]) && injects[first].store == int'(data[13:12]) &&
              injects[first].context_id == int'(data[17:16]) && injects[first].at_once == !data[20],
            $sformatf(
            "injection fields index %0d store %0d context %0d at once %0b from %08h",
            injects[first].index,
            injects[first].store,
            injects[first].context_id,
            injects[first].at_once,
            data
            ));
      end
    end
  endtask

  task automatic test_state_inject();
    logic [31:0] rdata;
    logic error;
    int unsigned done_cycle;
    int first;

    // Every store, every context and both modes, at the ends of each range. Context 3 is refused
    // for every store, the shared channel ring included.
    for (int store = 0; store < 4; store++) begin
      int limit;
      limit = store == STATE_BUNDLE ? BUNDLE_LIMIT : RING_LIMIT;
      write_state_inject(state_inject_word(store, 0, 0, 1'b0), 4'hF, 1'b0);
      write_state_inject(state_inject_word(store, limit - 1, 1, 1'b1), 4'hF, 1'b0);
      write_state_inject(state_inject_word(store, limit - 1, 2, 1'b0), 4'hF, 1'b0);
      write_state_inject(state_inject_word(store, 0, 2, 1'b1), 4'hF, 1'b0);
      write_state_inject(state_inject_word(store, limit, 0, 1'b0), 4'hF, 1'b1);
      write_state_inject(state_inject_word(store, limit, 2, 1'b0), 4'hF, 1'b1);
      write_state_inject(state_inject_word(store, 1023, 1, 1'b1), 4'hF, 1'b1);
      write_state_inject(state_inject_word(store, 0, CONTEXT_LIMIT, 1'b0), 4'hF, 1'b1);
      write_state_inject(state_inject_word(store, 1, CONTEXT_LIMIT, 1'b1), 4'hF, 1'b1);
    end
    write_state_inject(state_inject_word(STATE_LLR, 517, 1, 1'b0), 4'hF, 1'b0);
    write_state_inject(state_inject_word(STATE_MSG, 64, 0, 1'b1), 4'hF, 1'b0);
    write_state_inject(state_inject_word(STATE_BUNDLE, 100, 0, 1'b0), 4'hF, 1'b1);

    // Reserved bits and partial strobes
    foreach (RESERVED_INJECT_BITS[index]) begin
      write_state_inject(state_inject_word(STATE_CHAN, 5, 0, 1'b0
                         ) | (32'h1 << RESERVED_INJECT_BITS[index]), 4'hF, 1'b1);
    end
    write_state_inject(state_inject_word(STATE_CHAN, 5, 0, 1'b0), 4'h7, 1'b1);
    write_state_inject(state_inject_word(STATE_CHAN, 5, 0, 1'b0), 4'h1, 1'b1);
    write_state_inject(state_inject_word(STATE_CHAN, 5, 0, 1'b0), 4'h0, 1'b1);

    // Write-only: reads return zero without an error and fire nothing
    first = injects.size();
    read_reg(ADDR_STATE_INJECT, 32'h0);
    check(injects.size() == first, "STATE_INJECT read gave a pulse");

    // Back to back, one pulse each
    apb_transfer(1'b1, ADDR_STATE_INJECT, state_inject_word(STATE_CHAN, 1, 0, 1'b0), 4'hF, rdata,
                 error, done_cycle);
    apb_transfer(1'b1, ADDR_STATE_INJECT, state_inject_word(STATE_BUNDLE, 2, 1, 1'b1), 4'hF, rdata,
                 error, done_cycle);
    repeat (2) @(posedge clk);
    check(injects.size() == first + 2, "back-to-back injection pulse count");
    if (injects.size() == first + 2) begin
      check(
          injects[first].index == 1 && injects[first+1].index == 2 &&
            injects[first+1].store == STATE_BUNDLE && injects[first+1].cycle == done_cycle + 1 &&
            injects[first+1].cycle == injects[first].cycle + 2,
          "back-to-back injection pulses");
    end
    check(aborts.size() == exp_aborts, "injection writes gave an abort pulse");
  endtask

  task automatic test_forwarding();
    logic [31:0] rdata;
    logic error;
    int unsigned done_cycle;
    int first;
    first = forwards.size();

    apb_transfer(1'b0, ADDR_IRQ_STATUS, 32'h0, 4'h0, rdata, error, done_cycle);
    check(!error && rdata == {20'hC0DE0, ADDR_IRQ_STATUS}, "forwarded read");
    check(forwards.size() == first + 1, "forwarded read not requested exactly once");
    if (forwards.size() == first + 1) begin
      check(
          forwards[first].cycle == done_cycle - 1 && !forwards[first].write &&
            forwards[first].addr == ADDR_IRQ_STATUS,
          "forwarded read request");
    end

    apb_transfer(1'b1, ADDR_IRQ_ENABLE, 32'h0000_001F, 4'b0011, rdata, error, done_cycle);
    check(!error, "forwarded write");
    check(forwards.size() == first + 2, "forwarded write not requested exactly once");
    if (forwards.size() == first + 2) begin
      check(
          forwards[first+1].cycle == done_cycle - 1 && forwards[first+1].write &&
            forwards[first+1].addr == ADDR_IRQ_ENABLE && forwards[first+1].wdata == 32'h1F &&
            forwards[first+1].strb == 4'b0011,
          "forwarded write request");
    end
    read_reg(ADDR_IRQ_ENABLE, 32'h0000_001F);
    read_reg(12'h544, {20'hC0DE0, 12'h544});
    read_reg(12'h7FC, 32'h0, 1'b1);
    write_reg(12'h600, 32'h1, 1'b1);

    // Back-to-back forwarded and local accesses
    read_reg(12'h500, {20'hC0DE0, 12'h500});
    read_reg(ADDR_ID, ID_VALUE);
    read_reg(12'h504, {20'hC0DE0, 12'h504});
    check(forwards.size() == first + 8, "forwarded request count");
  endtask

  // Sequence
  initial begin
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    admit.admit_valid = 1'b0;
    admit.admit_slot = '0;
    admit.release_valid = 1'b0;
    admit.release_slot = '0;
    admit.release_bank = 1'b0;
    admit.pending_count = '0;
    admit.flight_count = '0;
    profile.req_valid = 1'b0;
    profile.req_slot = '0;
    profile.req_bank = 1'b0;
    pass.drop = 1'b0;
    pass.close_valid = 1'b0;
    pass.close_job = '0;
    pass.close_pass = '0;
    pass.close_last = 1'b0;
    pass.close_framing_error = 1'b0;
    stat.rdata = '0;
    stat.error = 1'b0;
    exp_aborts = 0;
    model_reset();

    // An access in the first cycle after reset
    @(posedge clk);
    apply_reset(4);
    read_reg(ADDR_ID, ID_VALUE);

    test_reset_values();
    test_unmapped_and_read_only();
    test_profile_writes();
    test_random_staging(400);
    test_commit_at_once();
    test_pending_commit();
    test_live_counters();
    test_parity_injection();
    test_abort();
    test_drop_count();
    test_restart_limit();
    test_contexts();
    test_track_bound();
    test_limit_commit();
    test_algorithm_commit();
    test_state_inject();
    test_forwarding();
    check(aborts.size() == exp_aborts, "abort pulses without an ABORT write");

    // Reset in mid-traffic, with a pending commit, live jobs and corrupted parity
    begin
      int unsigned done_cycle;
      bit bank;
      admit_job(2, bank);
      commit(2, done_cycle);
      admit_job(2, bank);
      commit(2, done_cycle);
      inject(2, STORE_BANK1, 3);
      pulse_drops(2);
      check(exp_pending[2], "reset test setup");
    end
    apply_reset(2);
    write_reg(ADDR_COMMIT, 32'h2, 1'b0);
    model_copy(2);
    check_commit_status();
    apply_reset(1);
    check_reset_state();

    // A restart limit and injections written around a reset
    begin
      int first;
      write_limit(32'h3, 4'hF, 1'b0, 1'b1);
      first = injects.size();
      apply_reset(3, ADDR_STATE_INJECT, 32'h0000_1005);
      repeat (2) @(posedge clk);
      check(injects.size() == first, "STATE_INJECT held on the bus during reset gave a pulse");
      apply_reset(2, ADDR_RESTART_LIMIT, 32'h0000_0003);
      read_reg(ADDR_RESTART_LIMIT, 32'h1);
      write_contexts(32'h2, 4'hF, 1'b0, 1'b1);
      apply_reset(2, ADDR_CONTEXTS, 32'h0000_0002);
      read_reg(ADDR_CONTEXTS, 32'h3);
      check(admit.contexts == 2'd3, "context count not 3 after a reset with a write on the bus");
      write_bound(32'd4, 4'hF, 1'b0, 1'b1);
      apply_reset(2, ADDR_TRACK_BOUND, 32'h0000_0003);
      check(track.bound == 7'd127, "tracking bound not 127 after a reset with a write on the bus");
      read_reg(ADDR_TRACK_BOUND, 32'd127);
      write_state_inject(32'h0011_2020, 4'hF, 1'b0);
    end

    // A setup phase during reset and its access phase in the first cycle after it
    drive_rst_n = 1'b0;
    drive_psel = 1'b1;
    drive_penable = 1'b0;
    drive_pwrite = 1'b0;
    drive_paddr = ADDR_ID;
    repeat (2) @(posedge clk);
    drive_rst_n   = 1'b1;
    drive_penable = 1'b1;
    @(posedge clk);
    check(pready && !pslverr && prdata == ID_VALUE, "access in the first cycle after reset");
    drive_psel = 1'b0;
    drive_penable = 1'b0;
    @(posedge clk);

    repeat (4) @(posedge clk);
    if (failures == 0 && dut.u_chk.failures == 0 && checks > 0) begin
      $display("TEST PASSED acf_regs (%0d checks)", checks);
    end else begin
      $fatal(1, "TEST FAILED acf_regs: %0d of %0d checks and %0d assertions failed", failures,
             checks, dut.u_chk.failures);
    end
    $finish;
  end

endmodule

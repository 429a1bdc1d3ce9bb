// Unit testbench for acf_out_track, against a tracker of its own written from the tracking rules

// The reference tracker works in integers
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module track_tb;
  import acf_pkg::*;
  import acf_out_track_pkg::offset_encode;
  import acf_out_track_pkg::OFFSET_CODE_WIDTH;

  localparam int RANDOM_CYCLES = 40000;
  localparam int BOUND_MAX = (1 << BOUND_WIDTH) - 1;
  localparam int UPSET_SLOT = 5;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  logic cpl_handshake;
  status_e cpl_status;
  stage_e cpl_stage;
  logic [SLOT_WIDTH-1:0] cpl_slot;
  logic [LIMIT_WIDTH-1:0] cpl_limit;
  logic cpl_stale;
  logic [BIT_COUNT_WIDTH-1:0] cpl_corrected;
  logic [BIT_COUNT_WIDTH-1:0] cpl_up;
  logic offset_write;
  logic [SLOT_WIDTH-1:0] offset_write_slot;
  offset_t offset_write_value;
  offset_t [SLOT_COUNT-1:0] offset;
  accumulator_t [SLOT_COUNT-1:0] accumulator;
  logic [SLOT_COUNT-1:0] mark;
  logic at_bound;

  acf_track_if track ();

  acf_out_track u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cpl_handshake     (cpl_handshake),
      .cpl_status        (cpl_status),
      .cpl_stage         (cpl_stage),
      .cpl_slot          (cpl_slot),
      .cpl_limit         (cpl_limit),
      .cpl_stale         (cpl_stale),
      .cpl_corrected     (cpl_corrected),
      .cpl_up            (cpl_up),
      .offset_write      (offset_write),
      .offset_write_slot (offset_write_slot),
      .offset_write_value(offset_write_value),
      .track             (track.out),
      .offset            (offset),
      .accumulator       (accumulator),
      .mark              (mark),
      .at_bound          (at_bound)
  );

  // Bookkeeping
  int cycle = 0;
  int errors = 0;
  int checks = 0;

  function automatic void fail(string message);
    errors++;
    $error("[cycle %0d] %s", cycle, message);
  endfunction

  function automatic void expect_equal(string what, int actual, int expected);
    checks++;
    if (actual != expected) fail($sformatf("%s is %0d, expected %0d", what, actual, expected));
  endfunction

  // Reference tracker. The bound register is the bench's own, as acf_regs would hold it.
  int model_offset[SLOT_COUNT];
  int model_accumulator[SLOT_COUNT];
  int model_bound;

  // Jobs as job tracking would hold them. A job is live from its admission cycle up to and
  // including its completion handshake, and every accepted offset write of its slot in that time
  // makes it stale. The completion port carries the marks of the cycles before the handshake.
  typedef struct {
    int slot;
    bit stale;
    int writes;
    bit marked_at_admission;
  } job_t;

  localparam int JOB_LIMIT = 24;

  job_t live_jobs[$];
  int completing;
  int admitting_slot;

  // The completion of the cycle before, which the tracker acts on now
  bit event_valid;
  bit event_ok_decode;
  int event_slot;
  int event_limit;
  bit event_stale;
  int event_up;
  int event_corrected;

  // Cases reached, counted by the reference tracker
  int cover_step_up;
  int cover_step_down;
  int cover_clamp_high;
  int cover_clamp_low;
  int cover_bound_lowered_clamp;
  int cover_stale_dropped;
  int cover_write_meets_update;
  int cover_limit_zero;
  int cover_at_bound;
  int cover_upset_step;
  int cover_two_writes;
  int cover_write_at_handshake;
  int cover_write_at_admission;
  int upsets;
  int upset_cycles;

  // A stored bit held wrong by a force
  bit upset_held = 1'b0;
  logic upset_value;

  function automatic int clamp(int value, int range);
    if (value > range) return range;
    if (value < -range) return -range;
    return value;
  endfunction

  function automatic void model_reset();
    foreach (model_offset[slot]) begin
      model_offset[slot] = 0;
      model_accumulator[slot] = 0;
    end
    model_bound = int'(BOUND_RESET);
    event_valid = 1'b0;
    live_jobs.delete();
    completing = -1;
    admitting_slot = -1;
  endfunction

  // One clock edge of the tracker with the inputs of the cycle. Returns whether the cycle's step
  // ends on the bound, which is the interrupt pulse.
  function automatic bit model_edge();
    int cycle_bound;
    int sum;
    int old;
    bit pulse;
    pulse = 1'b0;
    cycle_bound = track.bound_write ? int'(track.bound_value) : model_bound;

    if (track.bound_write) begin
      foreach (model_offset[slot]) begin
        if (clamp(model_offset[slot], cycle_bound) != model_offset[slot])
          cover_bound_lowered_clamp++;
      end
    end

    // Completion of the cycle before
    if (event_valid && event_ok_decode) begin
      if (event_limit == 0) begin
        cover_limit_zero++;
      end else if (event_stale) begin
        cover_stale_dropped++;
      end else if (offset_write && int'(offset_write_slot) == event_slot) begin
        cover_write_meets_update++;
      end else begin
        sum = model_accumulator[event_slot] + event_up - (event_corrected - event_up);
        old = model_offset[event_slot];
        if (sum >= event_limit || sum <= -event_limit) begin
          model_offset[event_slot] = clamp(old + (sum > 0 ? 1 : -1), cycle_bound);
          model_accumulator[event_slot] = 0;
          pulse = model_offset[event_slot] == cycle_bound || model_offset[event_slot] == -cycle_bound;
          if (sum > 0) cover_step_up++;
          else cover_step_down++;
          if (sum > 0 && old >= cycle_bound) cover_clamp_high++;
          if (sum < 0 && old <= -cycle_bound) cover_clamp_low++;
          if (pulse) cover_at_bound++;
          if (event_slot == UPSET_SLOT && upset_held) cover_upset_step++;
        end else begin
          model_accumulator[event_slot] = sum;
        end
      end
    end

    // Software write, then the bound of the cycle
    if (offset_write) begin
      model_offset[offset_write_slot] = int'(offset_write_value);
      model_accumulator[offset_write_slot] = 0;
    end
    foreach (model_offset[slot]) model_offset[slot] = clamp(model_offset[slot], cycle_bound);
    if (track.bound_write) model_bound = int'(track.bound_value);

    // Jobs: the write marks every live job of its slot, the completing one and one admitted now
    // included, then the completing job leaves and the admitted one joins
    if (admitting_slot >= 0) begin
      live_jobs.push_back('{slot: admitting_slot, stale: 1'b0, writes: 0,
                          marked_at_admission: 1'b0});
      if (offset_write && int'(offset_write_slot) == admitting_slot) begin
        live_jobs[live_jobs.size()-1].marked_at_admission = 1'b1;
      end
    end
    if (offset_write) begin
      foreach (live_jobs[index]) begin
        if (live_jobs[index].slot == int'(offset_write_slot)) begin
          live_jobs[index].stale = 1'b1;
          live_jobs[index].writes++;
        end
      end
    end

    event_valid = cpl_handshake;
    if (cpl_handshake) begin
      event_ok_decode = cpl_status == STATUS_OK && cpl_stage != STAGE_NONE;
      event_slot = int'(cpl_slot);
      event_limit = int'(cpl_limit);
      event_stale = live_jobs[completing].stale;
      event_up = int'(cpl_up);
      event_corrected = int'(cpl_corrected);
      if (event_ok_decode && event_limit != 0) begin
        if (live_jobs[completing].writes >= 2) cover_two_writes++;
        if (offset_write && int'(offset_write_slot) == event_slot && !cpl_stale) begin
          cover_write_at_handshake++;
        end
        if (live_jobs[completing].marked_at_admission) cover_write_at_admission++;
      end
      live_jobs.delete(completing);
    end
    completing = -1;
    admitting_slot = -1;
    return pulse;
  endfunction

  // Outputs against the reference
  function automatic void check_outputs();
    foreach (model_offset[slot]) begin
      expect_equal($sformatf("offset %0d", slot), int'(offset[slot]), model_offset[slot]);
      expect_equal($sformatf("accumulator %0d", slot), int'(accumulator[slot]),
                   model_accumulator[slot]);
    end
  endfunction

  // Inputs idle
  function automatic void drive_idle();
    cpl_handshake = 1'b0;
    cpl_status = STATUS_OK;
    cpl_stage = STAGE_NONE;
    cpl_slot = '0;
    cpl_limit = '0;
    cpl_stale = 1'b0;
    cpl_corrected = '0;
    cpl_up = '0;
    offset_write = 1'b0;
    offset_write_slot = '0;
    offset_write_value = '0;
    track.bound = BOUND_WIDTH'(model_bound);
    track.bound_write = 1'b0;
    track.bound_value = '0;
  endfunction

  // Traffic mix, changed between phases
  int handshake_percent;
  int write_percent;
  int bound_write_percent;
  int admit_percent;
  int bound_low_max;
  int slot_bias[SLOT_COUNT];

  // A random completion of a live job. The slot's bias sets how many of its corrected bits are up
  // errors, so that offsets drift towards a bound.
  function automatic void drive_completion();
    int slot;
    int corrected;
    int up;
    int kind;
    int limit_kind;
    completing = $urandom_range(live_jobs.size() - 1);
    slot = live_jobs[completing].slot;
    kind = $urandom_range(99);
    cpl_handshake = 1'b1;
    cpl_slot = SLOT_WIDTH'(slot);
    cpl_stale = live_jobs[completing].stale;
    limit_kind = $urandom_range(9);
    case (limit_kind)
      0: cpl_limit = '0;
      1: cpl_limit = LIMIT_WIDTH'($urandom_range((1 << LIMIT_WIDTH) - 1));
      2: cpl_limit = LIMIT_WIDTH'(1);
      default: cpl_limit = LIMIT_WIDTH'($urandom_range(40, 1));
    endcase
    corrected = $urandom_range(99) < 5 ? $urandom_range(MAX_N) : $urandom_range(60);
    up = (corrected * slot_bias[slot] + $urandom_range(99)) / 100;
    if (up > corrected) up = corrected;
    cpl_stage = stage_e'($urandom_range(3, 1));
    if (kind < 80) begin
      cpl_status = STATUS_OK;
    end else if (kind < 90) begin
      cpl_status = STATUS_OK;
      cpl_stage = STAGE_NONE;
      corrected = 0;
      up = 0;
    end else begin
      cpl_status = status_e'($urandom_range(STATUS_STATE_ERROR, STATUS_UNCORRECTABLE));
      if (cpl_status != STATUS_UNCORRECTABLE) cpl_stage = STAGE_NONE;
      corrected = 0;
      up = 0;
    end
    cpl_corrected = BIT_COUNT_WIDTH'(corrected);
    cpl_up = BIT_COUNT_WIDTH'(up);
  endfunction

  // Random inputs of one cycle. Register accesses are serial, so an offset write and a bound
  // write never meet, and an offset write is within the bound register.
  function automatic void drive_random();
    drive_idle();
    if (live_jobs.size() < JOB_LIMIT && $urandom_range(99) < admit_percent) begin
      admitting_slot = $urandom_range(SLOT_COUNT - 1);
    end
    if (live_jobs.size() != 0 && $urandom_range(99) < handshake_percent) drive_completion();
    if ($urandom_range(99) < write_percent) begin
      offset_write = 1'b1;
      offset_write_slot = SLOT_WIDTH'($urandom_range(SLOT_COUNT - 1));
      offset_write_value = offset_t'($urandom_range(2 * model_bound) - model_bound);
    end else if ($urandom_range(999) < 10 * bound_write_percent) begin
      track.bound_write = 1'b1;
      track.bound_value = $urandom_range(99) < 5 ? BOUND_WIDTH'($urandom_range(BOUND_MAX)) :
          BOUND_WIDTH'($urandom_range(bound_low_max));
    end
  endfunction

  // One clock: outputs checked before the edge, the model stepped with it. The bound pulse belongs
  // to the cycle's inputs, so it is sampled before the edge and compared with the model's step.
  task automatic clock_cycle();
    logic pulse;
    #4;
    if (rst_n) check_outputs();
    if (upset_held && u_dut.offset_code_q[UPSET_SLOT] != offset_encode(offset[UPSET_SLOT])) begin
      upset_cycles++;
    end
    pulse = at_bound;
    @(posedge clk);
    cycle++;
    if (rst_n) expect_equal("at_bound", int'(pulse), int'(model_edge()));
    else model_reset();
    #1;
  endtask

  task automatic run_random(int cycles);
    repeat (cycles) begin
      drive_random();
      clock_cycle();
    end
    drive_idle();
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      drive_random();
      clock_cycle();
    end
    rst_n = 1'b1;
    drive_idle();
    foreach (offset[slot]) begin
      expect_equal($sformatf("offset %0d in reset", slot), int'(offset[slot]), 0);
    end
  endtask

  // One stored bit of UPSET_SLOT held wrong by a force while traffic runs. The force needs a
  // constant select, hence the case.
  task automatic hold_upset(int bit_index, int cycles);
    upset_value = ~u_dut.offset_code_q[UPSET_SLOT][bit_index];
    case (bit_index)
      0: force u_dut.offset_code_q[UPSET_SLOT][0] = upset_value;
      1: force u_dut.offset_code_q[UPSET_SLOT][1] = upset_value;
      2: force u_dut.offset_code_q[UPSET_SLOT][2] = upset_value;
      3: force u_dut.offset_code_q[UPSET_SLOT][3] = upset_value;
      4: force u_dut.offset_code_q[UPSET_SLOT][4] = upset_value;
      5: force u_dut.offset_code_q[UPSET_SLOT][5] = upset_value;
      6: force u_dut.offset_code_q[UPSET_SLOT][6] = upset_value;
      7: force u_dut.offset_code_q[UPSET_SLOT][7] = upset_value;
      8: force u_dut.offset_code_q[UPSET_SLOT][8] = upset_value;
      9: force u_dut.offset_code_q[UPSET_SLOT][9] = upset_value;
      10: force u_dut.offset_code_q[UPSET_SLOT][10] = upset_value;
      default: force u_dut.offset_code_q[UPSET_SLOT][11] = upset_value;
    endcase
    upset_held = 1'b1;
    upsets++;
    upset_cycles = 0;
    run_random(cycles);
    if (upset_cycles == 0)
      fail($sformatf("stored bit %0d of slot %0d was never wrong", bit_index, UPSET_SLOT));
    case (bit_index)
      0: release u_dut.offset_code_q[UPSET_SLOT][0];
      1: release u_dut.offset_code_q[UPSET_SLOT][1];
      2: release u_dut.offset_code_q[UPSET_SLOT][2];
      3: release u_dut.offset_code_q[UPSET_SLOT][3];
      4: release u_dut.offset_code_q[UPSET_SLOT][4];
      5: release u_dut.offset_code_q[UPSET_SLOT][5];
      6: release u_dut.offset_code_q[UPSET_SLOT][6];
      7: release u_dut.offset_code_q[UPSET_SLOT][7];
      8: release u_dut.offset_code_q[UPSET_SLOT][8];
      9: release u_dut.offset_code_q[UPSET_SLOT][9];
      10: release u_dut.offset_code_q[UPSET_SLOT][10];
      default: release u_dut.offset_code_q[UPSET_SLOT][11];
    endcase
    upset_held = 1'b0;
    run_random(2);
  endtask

  // Directed inputs of one cycle
  function automatic void admit_job(int slot);
    admitting_slot = slot;
  endfunction

  function automatic void write_offset(int slot, int value);
    offset_write = 1'b1;
    offset_write_slot = SLOT_WIDTH'(slot);
    offset_write_value = offset_t'(value);
  endfunction

  // An OK hard decode of the oldest live job
  function automatic void complete_oldest(int limit, int corrected, int up);
    completing = 0;
    cpl_handshake = 1'b1;
    cpl_status = STATUS_OK;
    cpl_stage = STAGE_HARD;
    cpl_slot = SLOT_WIDTH'(live_jobs[0].slot);
    cpl_stale = live_jobs[0].stale;
    cpl_limit = LIMIT_WIDTH'(limit);
    cpl_corrected = BIT_COUNT_WIDTH'(corrected);
    cpl_up = BIT_COUNT_WIDTH'(up);
  endfunction

  task automatic directed_cycles(int cycles);
    repeat (cycles) begin
      clock_cycle();
      drive_idle();
    end
  endtask

  task automatic expect_slot(string what, int slot, int expected_offset, int expected_accumulator);
    expect_equal($sformatf("%s: offset %0d", what, slot), int'(offset[slot]), expected_offset);
    expect_equal($sformatf("%s: accumulator %0d", what, slot), int'(accumulator[slot]),
                 expected_accumulator);
  endtask

  // Slots 6 and 7 start at offset 0 and accumulator 0 under the reset bound of 127. Every
  // completion has limit 4, and ten corrected bits all up (+10) or all down (-10) would step.
  task automatic stale_cases();
    drive_idle();

    // Two writes while job A of slot 6 is live, then job B admitted after them
    admit_job(6);
    directed_cycles(1);
    write_offset(6, 3);
    directed_cycles(1);
    write_offset(6, 1);
    directed_cycles(1);
    complete_oldest(4, 10, 10);
    directed_cycles(3);
    expect_slot("two writes, job A", 6, 1, 0);
    admit_job(6);
    directed_cycles(1);
    complete_oldest(4, 10, 10);
    directed_cycles(3);
    expect_slot("two writes, job B", 6, 2, 0);

    // A write of slot 6 in the admission cycle of job C, and job D admitted in the cycle after
    admit_job(6);
    write_offset(6, -2);
    directed_cycles(1);
    admit_job(6);
    directed_cycles(1);
    complete_oldest(4, 10, 0);
    directed_cycles(3);
    expect_slot("write at admission, job C", 6, -2, 0);
    complete_oldest(4, 10, 0);
    directed_cycles(3);
    expect_slot("admitted after the write, job D", 6, -3, 0);

    // Job E of slot 6 completes in the cycle of a write of its slot, and job F of slot 7 in the
    // cycle of another write of slot 6
    admit_job(6);
    directed_cycles(1);
    admit_job(7);
    directed_cycles(1);
    complete_oldest(4, 10, 10);
    write_offset(6, 5);
    directed_cycles(3);
    expect_slot("write at the handshake, job E", 6, 5, 0);
    complete_oldest(4, 4, 3);
    write_offset(6, 4);
    directed_cycles(3);
    expect_slot("write of another slot, job F", 7, 0, 2);
    expect_slot("write of another slot, job F", 6, 4, 0);
  endtask

  initial begin
    completing = -1;
    admitting_slot = -1;
    model_reset();
    drive_idle();
    foreach (slot_bias[slot]) slot_bias[slot] = slot < 4 ? 80 : 20;
    handshake_percent = 60;
    admit_percent = 60;
    write_percent = 1;
    bound_write_percent = 1;
    bound_low_max = 6;
    apply_reset(3);

    // Writes that meet live jobs, worked by hand from the stale rule
    stale_cases();

    // Drift at the reset bound, then under small bounds with writes and bound writes
    run_random(2000);
    run_random(RANDOM_CYCLES / 2);

    // Balanced slots, many writes, stale jobs and bound changes
    foreach (slot_bias[slot]) slot_bias[slot] = 50;
    write_percent = 10;
    bound_write_percent = 5;
    run_random(RANDOM_CYCLES / 4);

    // Every stored bit of one slot held wrong under traffic that steps it
    foreach (slot_bias[slot]) slot_bias[slot] = slot % 2 == 0 ? 90 : 10;
    write_percent = 0;
    bound_write_percent = 0;
    track.bound = BOUND_WIDTH'(model_bound);
    for (int bit_index = 0; bit_index < OFFSET_CODE_WIDTH; bit_index++) begin
      hold_upset(bit_index, 200);
    end

    // Reset with offsets away from zero, then traffic again
    write_percent = 2;
    bound_write_percent = 1;
    apply_reset(2);
    run_random(RANDOM_CYCLES / 4);

    finish_test();
  end

  task automatic finish_test();
    string missing = "";
    if (cover_step_up == 0) missing = {missing, " step_up"};
    if (cover_step_down == 0) missing = {missing, " step_down"};
    if (cover_clamp_high == 0) missing = {missing, " clamp_high"};
    if (cover_clamp_low == 0) missing = {missing, " clamp_low"};
    if (cover_bound_lowered_clamp == 0) missing = {missing, " bound_lowered_clamp"};
    if (cover_stale_dropped == 0) missing = {missing, " stale_dropped"};
    if (cover_write_meets_update == 0) missing = {missing, " write_meets_update"};
    if (cover_limit_zero == 0) missing = {missing, " limit_zero"};
    if (cover_at_bound == 0) missing = {missing, " at_bound"};
    if (cover_upset_step == 0) missing = {missing, " upset_step"};
    if (cover_two_writes == 0) missing = {missing, " two_writes"};
    if (cover_write_at_handshake == 0) missing = {missing, " write_at_handshake"};
    if (cover_write_at_admission == 0) missing = {missing, " write_at_admission"};
    if (missing != "") fail({"cases not reached:", missing});
    if (u_dut.u_chk.failures != 0) fail($sformatf("%0d assertion failures", u_dut.u_chk.failures));
    $display("track_tb: %0d checks, %0d errors, %0d upsets", checks, errors, upsets);
    $display("track_tb: steps %0d up, %0d down, clamps %0d high, %0d low, %0d by a lowered bound",
             cover_step_up, cover_step_down, cover_clamp_high, cover_clamp_low,
             cover_bound_lowered_clamp);
    $display("track_tb: %0d stale, %0d overridden by a write, %0d with limit zero",
             cover_stale_dropped, cover_write_meets_update, cover_limit_zero);
    $display("track_tb: %0d pulses at the bound, %0d steps under an upset", cover_at_bound,
             cover_upset_step);
    $display(
        "track_tb: stale OK decodes after two writes %0d, a write at the handshake %0d, %s %0d",
        cover_two_writes, cover_write_at_handshake, "a write at admission",
        cover_write_at_admission);
    if (errors == 0 && checks > 0) $display("TEST PASSED track");
    else $display("TEST FAILED track");
    $finish;
  endtask

endmodule

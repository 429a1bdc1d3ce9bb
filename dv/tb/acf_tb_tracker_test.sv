// Directed self-test of the scoreboard's tracker, with values worked out by hand
module acf_tb_tracker_test;

  int errors = 0;
  int checks = 0;

  acf_tb_tracker u_tracker ();

  function automatic void expect_state(input string what, input int slot, input int offset,
                                       input int accumulator);
    checks++;
    if (u_tracker.offset[slot] != offset || u_tracker.accumulator[slot] != accumulator) begin
      errors++;
      $error("%s: slot %0d offset %0d accumulator %0d, expected %0d and %0d", what, slot,
             u_tracker.offset[slot], u_tracker.accumulator[slot], offset, accumulator);
    end
  endfunction

  function automatic void expect_true(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  int next_job = 0;

  // A command handshake of the slot in the current cycle
  function automatic int admit(input int slot);
    u_tracker.admit(next_job, slot);
    return next_job++;
  endfunction

  // An OK decode completion handshake of the job in the current cycle
  function automatic void complete(input int job, input int slot, input int limit,
                                   input int corrected, input int up);
    u_tracker.complete(job, slot, 1'b1, limit, corrected, up);
  endfunction

  // One job of the slot admitted and completed with no write around it, then the update cycle
  function automatic void feed(input int slot, input int limit, input int corrected, input int up);
    int job = admit(slot);
    u_tracker.end_cycle();
    complete(job, slot, limit, corrected, up);
    u_tracker.end_cycle();
    u_tracker.end_cycle();
  endfunction

  initial begin
    int job;
    int first[3];
    int between;
    int later;

    // Reset state
    u_tracker.reset();
    expect_state("reset", 3, 0, 0);
    expect_true(u_tracker.bound == 127, "reset bound is not 127");

    // The update acts in the cycle after the handshake
    job = admit(0);
    u_tracker.end_cycle();
    complete(job, 0, 10, 4, 4);
    u_tracker.end_cycle();
    expect_state("handshake cycle", 0, 0, 0);
    u_tracker.end_cycle();
    expect_state("update cycle", 0, 0, 4);

    // 4 + 2 * 7 - 8 = 10 reaches L = 10: one step up and a fresh accumulator
    feed(0, 10, 8, 7);
    expect_state("step up", 0, 1, 0);
    expect_true(u_tracker.steps_up[0] == 1, "step up not counted");

    // 0 + 2 * 1 - 12 = -10: one step down
    feed(0, 10, 12, 1);
    expect_state("step down", 0, 0, 0);

    // A burst far beyond L still moves one step
    feed(0, 10, 300, 300);
    expect_state("burst", 0, 1, 0);

    // Below L either way only accumulates: 9, then 9 - 18 = -9
    feed(0, 10, 9, 9);
    expect_state("accumulate up", 0, 1, 9);
    feed(0, 10, 18, 0);
    expect_state("accumulate down", 0, 1, -9);

    // L = 0, a failed decode and an encode change nothing
    feed(0, 0, 100, 100);
    expect_state("limit zero", 0, 1, -9);
    job = admit(0);
    u_tracker.end_cycle();
    u_tracker.complete(job, 0, 1'b0, 10, 0, 0);
    u_tracker.end_cycle();
    u_tracker.end_cycle();
    expect_state("not fed", 0, 1, -9);
    expect_true(u_tracker.live_count(0) == 0, "completed jobs still live");

    // The widest sum: 1022 left by L = 1023, plus a job of 1023 up errors
    u_tracker.reset();
    feed(1, 1023, 1022, 1022);
    expect_state("largest accumulator", 1, 0, 1022);
    feed(1, 1023, 1023, 1023);
    expect_state("widest sum", 1, 1, 0);
    expect_true(u_tracker.largest_sum == 2045, "widest sum not seen");

    // Steps at the bound: the clamp keeps the offset and still raises the interrupt
    u_tracker.reset();
    u_tracker.write_bound(1);
    u_tracker.end_cycle();
    feed(2, 1, 1, 1);
    expect_state("onto the bound", 2, 1, 0);
    expect_true(u_tracker.total_clamped == 0, "a step onto the bound counted as clamped");
    feed(2, 1, 1, 1);
    expect_true(u_tracker.stepped && u_tracker.at_bound, "clamped step raised no interrupt");
    expect_state("clamped", 2, 1, 0);
    expect_true(u_tracker.clamped[2] == 1, "clamped step not counted");
    feed(2, 1, 1, 0);
    expect_true(u_tracker.stepped && !u_tracker.at_bound, "step to 0 within bound 1 at the bound");
    expect_state("down from the bound", 2, 0, 0);

    // With bound 0 every step is at the bound
    u_tracker.write_bound(0);
    u_tracker.end_cycle();
    feed(2, 1, 1, 0);
    expect_true(u_tracker.stepped && u_tracker.at_bound, "bound 0 step not at the bound");
    expect_state("bound 0", 2, 0, 0);

    // Offset write: the value and a clear accumulator from the next cycle
    u_tracker.reset();
    feed(3, 10, 5, 5);
    expect_state("before write", 3, 0, 5);
    expect_true(u_tracker.offset_write_refused(32'hFFFF_FFF6, 4'hF) == 1'b0, "-10 refused");
    expect_true(u_tracker.offset_write_refused(32'h0000_0080, 4'hF), "128 accepted");
    expect_true(u_tracker.offset_write_refused(32'h8000_0001, 4'hF), "huge negative accepted");
    expect_true(u_tracker.offset_write_refused(32'h0000_0001, 4'h7), "partial strobe accepted");
    u_tracker.write_offset(3, -10);
    u_tracker.end_cycle();
    expect_state("write", 3, -10, 0);
    expect_true(u_tracker.marked_now == 0, "write with no live job marked some");

    // Jobs live at a write are stale, those of other slots are not
    job = admit(3);
    u_tracker.end_cycle();
    later = admit(4);
    u_tracker.end_cycle();
    u_tracker.write_offset(3, -9);
    u_tracker.end_cycle();
    expect_true(u_tracker.marked_now == 1 && u_tracker.is_stale(job), "live job not marked");
    expect_true(!u_tracker.is_stale(later), "job of another slot marked");
    expect_true(!u_tracker.marked_admitted && !u_tracker.marked_completing,
                "mark of an older job taken as admitted or completing in the write cycle");
    complete(job, 3, 10, 20, 20);
    u_tracker.end_cycle();
    u_tracker.end_cycle();
    expect_state("stale", 3, -9, 0);
    expect_true(u_tracker.total_stale == 1 && !u_tracker.stepped, "stale completion fed");
    complete(later, 4, 10, 20, 20);
    u_tracker.end_cycle();
    u_tracker.end_cycle();
    expect_state("other slot", 4, 1, 0);

    // Two writes while jobs are live: the jobs from before the first, the one admitted between
    // the writes, and the ones completing between and after them all stay stale
    u_tracker.reset();
    u_tracker.write_offset(3, 1);
    u_tracker.end_cycle();
    foreach (first[index]) begin
      first[index] = admit(3);
      u_tracker.end_cycle();
    end
    u_tracker.write_offset(3, -2);
    u_tracker.end_cycle();
    expect_true(u_tracker.marked_now == 3 && !u_tracker.marked_again, "first write marks");
    complete(first[0], 3, 2, 6, 6);
    u_tracker.end_cycle();
    u_tracker.end_cycle();
    expect_state("completion between the writes", 3, -2, 0);
    between = admit(3);
    u_tracker.end_cycle();
    u_tracker.write_offset(3, 4);
    u_tracker.end_cycle();
    expect_true(u_tracker.marked_now == 3 && u_tracker.marked_again, "second write marks");
    expect_true(u_tracker.is_stale(first[1]) && u_tracker.is_stale(first[2]) &&
                u_tracker.is_stale(between), "job not stale after two writes");
    later = admit(3);
    u_tracker.end_cycle();
    expect_true(!u_tracker.is_stale(later), "job admitted after both writes is stale");
    complete(first[1], 3, 2, 6, 6);
    u_tracker.end_cycle();
    u_tracker.end_cycle();
    expect_state("first job after two writes", 3, 4, 0);
    complete(between, 3, 2, 0, 0);
    u_tracker.end_cycle();
    complete(first[2], 3, 2, 6, 0);
    u_tracker.end_cycle();
    expect_state("job admitted between the writes", 3, 4, 0);
    u_tracker.end_cycle();
    expect_state("last job after two writes", 3, 4, 0);
    expect_true(u_tracker.total_stale == 5 && u_tracker.steps_up[3] == 0 &&
                u_tracker.steps_down[3] == 0, "stale completions stepped");

    // Tracking resumes with the job admitted after the writes: 0 + 2 * 1 - 1 = +1, then a step
    complete(later, 3, 2, 1, 1);
    u_tracker.end_cycle();
    u_tracker.end_cycle();
    expect_state("resumed", 3, 4, 1);
    feed(3, 2, 1, 1);
    expect_state("resumed step", 3, 5, 0);
    expect_true(u_tracker.live_count(3) == 0, "jobs left live");

    // A command in the first access cycle of the write is marked; one a cycle later feeds
    job = admit(3);
    u_tracker.write_offset(3, 2);
    u_tracker.end_cycle();
    expect_true(u_tracker.marked_admitted && u_tracker.is_stale(job), "admission in the write cycle");
    later = admit(3);
    u_tracker.end_cycle();
    expect_true(!u_tracker.is_stale(later), "admission after the write cycle marked");
    complete(job, 3, 1, 3, 3);
    u_tracker.end_cycle();
    complete(later, 3, 1, 3, 0);
    u_tracker.end_cycle();
    expect_state("admitted in the write cycle", 3, 2, 0);
    u_tracker.end_cycle();
    expect_state("admitted after the write cycle", 3, 1, 0);
    expect_true(u_tracker.total_stale == 6, "admission in the write cycle fed");

    // A completion handshake in the first access cycle of the write: the job is live and marked,
    // so its update in the next cycle is dropped
    job = admit(3);
    u_tracker.end_cycle();
    complete(job, 3, 1, 3, 3);
    u_tracker.write_offset(3, -3);
    u_tracker.end_cycle();
    expect_true(u_tracker.marked_completing && u_tracker.live_count(3) == 0,
                "completion in the write cycle not marked, or still live");
    u_tracker.end_cycle();
    expect_state("handshake in the write cycle", 3, -3, 0);
    expect_true(!u_tracker.stepped && u_tracker.total_stale == 7, "handshake in the write cycle fed");

    // A completion handshake one cycle before the write: not marked, and the update is lost
    job = admit(3);
    u_tracker.end_cycle();
    complete(job, 3, 1, 3, 3);
    u_tracker.end_cycle();
    u_tracker.write_offset(3, 7);
    u_tracker.end_cycle();
    expect_state("write meets update", 3, 7, 0);
    expect_true(u_tracker.marked_now == 0 && !u_tracker.stepped && u_tracker.total_lost == 1,
                "update not lost to the write");

    // Another slot's update goes ahead in the cycle of a write
    job = admit(4);
    u_tracker.end_cycle();
    complete(job, 4, 10, 20, 20);
    u_tracker.end_cycle();
    u_tracker.write_offset(3, 2);
    u_tracker.end_cycle();
    expect_state("write of another slot", 4, 1, 0);
    expect_state("its own write", 3, 2, 0);

    // A job that feeds nothing is marked and leaves like any other
    job = admit(3);
    u_tracker.write_offset(3, 1);
    u_tracker.end_cycle();
    u_tracker.complete(job, 3, 1'b0, 1, 0, 0);
    u_tracker.end_cycle();
    u_tracker.end_cycle();
    expect_state("marked job that feeds nothing", 3, 1, 0);
    expect_true(u_tracker.live_count(3) == 0 && u_tracker.total_stale == 7,
                "job that feeds nothing counted as stale or left live");

    // Reset forgets live jobs and their marks
    job = admit(3);
    u_tracker.write_offset(3, 1);
    u_tracker.end_cycle();
    u_tracker.reset();
    expect_true(!u_tracker.is_live(job) && u_tracker.live_count(3) == 0, "reset left live jobs");

    // Lowering the bound clamps every offset at once and leaves the accumulators
    u_tracker.reset();
    u_tracker.write_offset(5, 6);
    u_tracker.end_cycle();
    u_tracker.write_offset(6, -6);
    u_tracker.end_cycle();
    feed(5, 10, 3, 3);
    u_tracker.write_bound(4);
    u_tracker.end_cycle();
    expect_state("clamp high", 5, 4, 3);
    expect_state("clamp low", 6, -4, 0);
    expect_true(!u_tracker.at_bound, "bound clamp raised the interrupt");
    expect_true(u_tracker.offset_write_refused(32'h0000_0005, 4'hF), "5 accepted with bound 4");

    // A step meeting a lower bound is clamped to it: -4 - 1 with bound 2 gives -2
    job = admit(6);
    u_tracker.end_cycle();
    complete(job, 6, 10, 10, 0);
    u_tracker.end_cycle();
    u_tracker.write_bound(2);
    u_tracker.end_cycle();
    expect_state("step meets bound", 6, -2, 0);
    expect_true(u_tracker.at_bound, "step onto the new bound raised no interrupt");

    // Bound writes: byte 0 rules
    expect_true(!u_tracker.bound_write_refused(32'h0000_007F, 4'h1), "127 refused");
    expect_true(u_tracker.bound_write_refused(32'h0000_0080, 4'h1), "bit 7 accepted");
    expect_true(u_tracker.bound_write_refused(32'h0000_0100, 4'h3), "bit 8 accepted");
    expect_true(!u_tracker.bound_write_refused(32'h0000_0100, 4'h1), "unstrobed bit 8 refused");
    expect_true(!u_tracker.bound_write_refused(32'hFFFF_FFFF, 4'hE),
                "write without byte 0 refused");

    // Reset clears everything, the bound included
    u_tracker.reset();
    expect_state("reset again", 6, 0, 0);
    expect_true(u_tracker.bound == 127 && u_tracker.live_count(6) == 0, "reset left state behind");

    if (errors == 0 && u_tracker.errors == 0) begin
      $display("TEST PASSED tracker checks=%0d", checks);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED tracker: %0d errors", errors + u_tracker.errors);
    end
  end

endmodule

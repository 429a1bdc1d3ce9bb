// Read-threshold tracker of the scoreboard, one call per event of a cycle
//
// The caller reports a cycle's events (command handshakes, an accepted offset or bound write, a
// completion handshake) and then calls end_cycle, which applies them at the edge that ends the
// cycle. A job is live from its command handshake to its completion handshake, both cycles
// included, and an offset write marks every live job of its slot stale at that edge. A completion
// is held for one cycle and acts in the cycle after its handshake, so its offset change shows from
// the cycle after that.
module acf_tb_tracker #(
    parameter int SLOTS = 8,
    parameter int BOUND_RESET = 127
);

  localparam int BOUND_MAX = 127;
  localparam int ACCUMULATOR_MAX = 2047;
  localparam int SUM_LIMIT = 2045;

  // State as the block holds it between edges
  int offset[SLOTS];
  int accumulator[SLOTS];
  int bound;

  // Live jobs in admission order, and whether each was admitted in this cycle
  int live_job[$];
  int live_slot[$];
  bit live_stale[$];
  bit live_new[$];

  // Completion handshaken in the last cycle, which acts in this one
  bit held_valid;
  bit held_decode_ok;
  int held_slot;
  int held_limit;
  bit held_stale;
  int held_corrected;
  int held_up;

  // Events of the current cycle
  bit next_valid;
  bit next_decode_ok;
  int next_job;
  int next_slot;
  int next_limit;
  int next_corrected;
  int next_up;
  bit write_valid;
  int write_slot;
  int write_value;
  bit bound_valid;
  int bound_value;

  // Outcome of the last end_cycle
  bit at_bound;
  bit stepped;
  int step_slot;
  int step_direction;
  int marked_now;
  bit marked_admitted;
  bit marked_completing;
  bit marked_again;

  // Tallies since the last reset, per slot, and over the whole run
  int steps_up[SLOTS];
  int steps_down[SLOTS];
  int clamped[SLOTS];
  int total_steps_up;
  int total_steps_down;
  int total_clamped;
  int total_stale;
  int total_marked;
  int total_lost;
  int total_limit_zero;
  int total_bound_clamps;
  int largest_sum;
  int errors;

  function automatic int clamp(input int value, input int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic void reset();
    for (int slot = 0; slot < SLOTS; slot++) begin
      offset[slot] = 0;
      accumulator[slot] = 0;
      steps_up[slot] = 0;
      steps_down[slot] = 0;
      clamped[slot] = 0;
    end
    bound = BOUND_RESET;
    live_job.delete();
    live_slot.delete();
    live_stale.delete();
    live_new.delete();
    held_valid = 1'b0;
    next_valid = 1'b0;
    write_valid = 1'b0;
    bound_valid = 1'b0;
    at_bound = 1'b0;
    stepped = 1'b0;
    clear_marks();
  endfunction

  function automatic void clear_marks();
    marked_now = 0;
    marked_admitted = 1'b0;
    marked_completing = 1'b0;
    marked_again = 1'b0;
  endfunction

  initial begin
    total_steps_up = 0;
    total_steps_down = 0;
    total_clamped = 0;
    total_stale = 0;
    total_marked = 0;
    total_lost = 0;
    total_limit_zero = 0;
    total_bound_clamps = 0;
    largest_sum = 0;
    errors = 0;
    reset();
  end

  // Queries of the state that shows in the current cycle
  function automatic int live_index(input int job);
    foreach (live_job[index]) begin
      if (live_job[index] == job) return index;
    end
    return -1;
  endfunction

  function automatic bit is_live(input int job);
    return live_index(job) >= 0;
  endfunction

  function automatic bit is_stale(input int job);
    int index = live_index(job);
    return index >= 0 && live_stale[index];
  endfunction

  function automatic int live_count(input int slot);
    int count = 0;
    foreach (live_slot[index]) count += int'(live_slot[index] == slot);
    return count;
  endfunction

  function automatic logic [31:0] offset_word(input int slot);
    return 32'(offset[slot]);
  endfunction

  function automatic logic [31:0] accumulator_word(input int slot);
    return 32'(accumulator[slot]);
  endfunction

  // An offset write is refused without full strobes or beyond the bound of its cycle. APB accesses
  // are serial, so no bound write shares that cycle.
  function automatic logic offset_write_refused(input logic [31:0] data, input logic [3:0] strb);
    int value = int'(signed'(data));
    return strb != 4'hF || value > bound || value < -bound;
  endfunction

  // TRACK_BOUND keeps its field in byte 0: without pstrb[0] nothing changes, and a reserved bit
  // in a strobed byte is refused
  function automatic logic bound_write_refused(input logic [31:0] data, input logic [3:0] strb);
    logic [31:0] strobed;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      strobed[8*byte_index+:8] = strb[byte_index] ? data[8*byte_index+:8] : 8'h00;
    end
    return strb[0] && (strobed & ~32'h7F) != 0;
  endfunction

  function automatic void write_offset(input int slot, input int value);
    if (write_valid) begin
      errors++;
      $error("tracker: two offset writes in one cycle");
    end
    write_valid = 1'b1;
    write_slot  = slot;
    write_value = value;
  endfunction

  function automatic void write_bound(input int value);
    if (value < 0 || value > BOUND_MAX) begin
      errors++;
      $error("tracker: bound %0d is out of range", value);
    end
    bound_valid = 1'b1;
    bound_value = value;
  endfunction

  // A command handshake, whatever the command
  function automatic void admit(input int job, input int slot);
    if (is_live(job)) begin
      errors++;
      $error("tracker: job %0d admitted while it is live", job);
      return;
    end
    live_job.push_back(job);
    live_slot.push_back(slot);
    live_stale.push_back(1'b0);
    live_new.push_back(1'b1);
  endfunction

  // A completion handshake: decode_ok marks an OK completion of a decode stage
  function automatic void complete(input int job, input int slot, input logic decode_ok,
                                   input int limit, input int corrected, input int up);
    int index = live_index(job);
    if (up < 0 || up > corrected) begin
      errors++;
      $error("tracker: slot %0d completion with up %0d of %0d corrected", slot, up, corrected);
    end
    if (index < 0 || live_slot[index] != slot) begin
      errors++;
      $error("tracker: completion of job %0d of slot %0d, which is not live on that slot", job,
             slot);
    end
    if (next_valid) begin
      errors++;
      $error("tracker: two completions in one cycle");
    end
    next_valid = 1'b1;
    next_decode_ok = decode_ok;
    next_job = job;
    next_slot = slot;
    next_limit = limit;
    next_corrected = corrected;
    next_up = up;
  endfunction

  // Step of the held completion, with the bound that holds at this edge
  function automatic void apply_held(input int edge_bound);
    int slot = held_slot;
    int sum;
    int moved;
    if (!held_decode_ok) return;
    if (held_limit == 0) begin
      total_limit_zero++;
      return;
    end
    if (held_stale) begin
      total_stale++;
      return;
    end

    // A write of the slot in this cycle wins, and the update with its interrupt is lost
    if (write_valid && write_slot == slot) begin
      total_lost++;
      return;
    end

    sum = accumulator[slot] + 2 * held_up - held_corrected;
    if (sum > largest_sum) largest_sum = sum;
    if (-sum > largest_sum) largest_sum = -sum;
    if (sum > SUM_LIMIT || sum < -SUM_LIMIT) begin
      errors++;
      $error("tracker: slot %0d sum %0d is beyond %0d", slot, sum, SUM_LIMIT);
    end
    if (sum < held_limit && sum > -held_limit) begin
      accumulator[slot] = sum;
      return;
    end

    step_direction = sum > 0 ? 1 : -1;
    moved = clamp(offset[slot] + step_direction, edge_bound);
    if (step_direction > 0) begin
      steps_up[slot]++;
      total_steps_up++;
    end else begin
      steps_down[slot]++;
      total_steps_down++;
    end
    if (moved == offset[slot]) begin
      clamped[slot]++;
      total_clamped++;
    end
    offset[slot] = moved;
    accumulator[slot] = 0;
    stepped = 1'b1;
    step_slot = slot;
    at_bound = moved == edge_bound || moved == -edge_bound;
  endfunction

  // Every job of the slot live in this cycle, the ones admitted and the one completing in it
  // included
  function automatic void mark(input int slot);
    foreach (live_job[index]) begin
      if (live_slot[index] != slot) continue;
      marked_now++;
      if (live_new[index]) marked_admitted = 1'b1;
      if (next_valid && live_job[index] == next_job) marked_completing = 1'b1;
      if (live_stale[index]) marked_again = 1'b1;
      live_stale[index] = 1'b1;
    end
    total_marked += marked_now;
  endfunction

  // The edge that ends the cycle
  function automatic void end_cycle();
    int edge_bound = bound_valid ? bound_value : bound;
    int index;
    at_bound = 1'b0;
    stepped  = 1'b0;
    clear_marks();
    if (held_valid) apply_held(edge_bound);

    if (write_valid) begin
      offset[write_slot] = write_value;
      accumulator[write_slot] = 0;
      mark(write_slot);
    end

    bound = edge_bound;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (clamp(offset[slot], bound) != offset[slot]) total_bound_clamps++;
      offset[slot] = clamp(offset[slot], bound);
      if (accumulator[slot] > ACCUMULATOR_MAX || accumulator[slot] < -ACCUMULATOR_MAX - 1) begin
        errors++;
        $error("tracker: slot %0d accumulator %0d overflows", slot, accumulator[slot]);
      end
    end

    // The completing job leaves with its mark
    held_stale = 1'b0;
    if (next_valid) begin
      index = live_index(next_job);
      if (index >= 0) begin
        held_stale = live_stale[index];
        live_job.delete(index);
        live_slot.delete(index);
        live_stale.delete(index);
        live_new.delete(index);
      end
    end
    foreach (live_new[each]) live_new[each] = 1'b0;

    held_valid = next_valid;
    held_decode_ok = next_decode_ok;
    held_slot = next_slot;
    held_limit = next_limit;
    held_corrected = next_corrected;
    held_up = next_up;
    next_valid = 1'b0;
    write_valid = 1'b0;
    bound_valid = 1'b0;
  endfunction

  function automatic void report();
    $display(
        "TRACKING steps_up=%0d steps_down=%0d clamped=%0d marked=%0d stale=%0d lost=%0d limit_zero=%0d",
        total_steps_up, total_steps_down, total_clamped, total_marked, total_stale, total_lost,
        total_limit_zero);
  endfunction

endmodule

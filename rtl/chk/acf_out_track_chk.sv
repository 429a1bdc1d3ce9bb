// Assertions for acf_out_track
module acf_out_track_chk
  import acf_pkg::*;
  import acf_out_track_pkg::*;
(
    input logic                                                         clk,
    input logic                                                         rst_n,
    input logic                                                         cpl_handshake,
    input status_e                                                      cpl_status,
    input stage_e                                                       cpl_stage,
    input logic            [     SLOT_WIDTH-1:0]                        cpl_slot,
    input logic            [    LIMIT_WIDTH-1:0]                        cpl_limit,
    input logic                                                         cpl_stale,
    input logic            [BIT_COUNT_WIDTH-1:0]                        cpl_corrected,
    input logic            [BIT_COUNT_WIDTH-1:0]                        cpl_up,
    input logic                                                         offset_write,
    input logic            [     SLOT_WIDTH-1:0]                        offset_write_slot,
    input offset_t                                                      offset_write_value,
          acf_track_if.out                                              track,
    input offset_t         [     SLOT_COUNT-1:0]                        offset,
    input accumulator_t    [     SLOT_COUNT-1:0]                        accumulator,
    input logic            [     SLOT_COUNT-1:0]                        mark,
    input logic                                                         at_bound,
    input logic            [     SLOT_COUNT-1:0][OFFSET_CODE_WIDTH-1:0] offset_code_q
);

  // An accumulator stays below the largest limit, and one job adds at most a wire length
  localparam int LIMIT_MAX = (1 << LIMIT_WIDTH) - 1;
  localparam int ACCUMULATOR_MAX = LIMIT_MAX - 1;
  localparam int SUM_MAX = ACCUMULATOR_MAX + MAX_N;

  // Failures seen, read by unit testbenches
  int unsigned failures = 0;

  function automatic int clamp(int value, int range);
    if (value > range) return range;
    if (value < -range) return -range;
    return value;
  endfunction

  // Every single-bit flip of a valid codeword decodes to its data
  function automatic logic flips_corrected(offset_code_t code);
    offset_t data;
    data = offset_decode(code);
    for (int unsigned i = 0; i < OFFSET_CODE_WIDTH; i++) begin
      if (offset_decode(code ^ (OFFSET_CODE_WIDTH'(1) << i)) != data) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic offset_outside(offset_t [SLOT_COUNT-1:0] offsets,
                                          logic [BOUND_WIDTH-1:0] range);
    for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
      if (clamp(int'(offsets[slot]), int'(range)) != int'(offsets[slot])) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The completion as the tracker sees it in the next cycle
  logic                       seen_valid;
  logic                       seen_ok_decode;
  logic [    LIMIT_WIDTH-1:0] seen_limit;
  logic [     SLOT_WIDTH-1:0] seen_slot;
  logic                       seen_stale;
  logic [BIT_COUNT_WIDTH-1:0] seen_up;
  logic [BIT_COUNT_WIDTH-1:0] seen_corrected;

  always_ff @(posedge clk) begin
    if (!rst_n) seen_valid <= 1'b0;
    else seen_valid <= cpl_handshake;
  end

  always_ff @(posedge clk) begin
    if (cpl_handshake) begin
      seen_ok_decode <= cpl_status == STATUS_OK && cpl_stage != STAGE_NONE;
      seen_limit <= cpl_limit;
      seen_slot <= cpl_slot;
      seen_stale <= cpl_stale || (offset_write && offset_write_slot == cpl_slot);
      seen_up <= cpl_up;
      seen_corrected <= cpl_corrected;
    end
  end

  // Update of the cycle
  logic seen_feed;
  logic update;
  logic written;
  int   sum;
  int   limit;
  int   cycle_bound;
  logic step_up;
  logic step_down;
  int   result;

  assign seen_feed = seen_valid && seen_ok_decode && seen_limit != '0;
  assign update = seen_feed && !seen_stale;
  assign written = offset_write && offset_write_slot == seen_slot;
  assign limit = int'(seen_limit);
  assign sum = int'(accumulator[seen_slot]) + 2 * int'(seen_up) - int'(seen_corrected);
  assign cycle_bound = track.bound_write ? int'(track.bound_value) : int'(track.bound);
  assign step_up = update && !written && sum >= limit;
  assign step_down = update && !written && sum <= -limit;
  assign result = clamp(
      int'(offset[seen_slot]) + (step_up ? 1 : 0) - (step_down ? 1 : 0), cycle_bound
  );

  // The cycle before, per slot
  logic                          running_q;
  int                            bound_q;
  offset_t      [SLOT_COUNT-1:0] offset_q;
  accumulator_t [SLOT_COUNT-1:0] accumulator_q;
  logic         [SLOT_COUNT-1:0] write_q;
  offset_t                       write_value_q;
  logic         [SLOT_COUNT-1:0] update_q;
  logic         [SLOT_COUNT-1:0] step_up_q;
  logic         [SLOT_COUNT-1:0] step_down_q;
  logic         [SLOT_COUNT-1:0] stale_q;
  int                            sum_q;

  always_ff @(posedge clk) begin
    running_q <= rst_n;
    bound_q <= cycle_bound;
    offset_q <= offset;
    accumulator_q <= accumulator;
    write_value_q <= offset_write_value;
    sum_q <= sum;
    for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
      write_q[slot] <= offset_write && offset_write_slot == SLOT_WIDTH'(slot);
      update_q[slot] <= update && !written && seen_slot == SLOT_WIDTH'(slot);
      step_up_q[slot] <= step_up && seen_slot == SLOT_WIDTH'(slot);
      step_down_q[slot] <= step_down && seen_slot == SLOT_WIDTH'(slot);
      stale_q[slot] <= seen_valid && seen_stale && seen_slot == SLOT_WIDTH'(slot);
    end
  end

  // Inputs
  a_counts_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_handshake |-> cpl_up <= cpl_corrected && 32'(cpl_corrected) <= MAX_N)
  else begin
    failures++;
    $error("completion with up count %0d of %0d corrected", cpl_up, cpl_corrected);
  end

  a_write_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      offset_write |-> !track.bound_write && int'(offset_write_value) <= int'(track.bound) &&
      int'(offset_write_value) >= -int'(track.bound))
  else begin
    failures++;
    $error("offset write of %0d with bound %0d", offset_write_value, track.bound);
  end

  // Sums and accumulators
  a_sum_range :
  assert property (@(posedge clk) disable iff (!rst_n) update |-> sum <= SUM_MAX && sum >= -SUM_MAX)
  else begin
    failures++;
    $error("slot %0d: sum %0d", seen_slot, sum);
  end

  a_at_bound_step :
  assert property (@(posedge clk) disable iff (!rst_n) at_bound |-> step_up || step_down)
  else begin
    failures++;
    $error("at-bound pulse without a step");
  end

  a_stale_no_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seen_valid && seen_stale |-> !at_bound)
  else begin
    failures++;
    $error("at-bound pulse for a stale completion of slot %0d", seen_slot);
  end

  a_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark == (offset_write ? SLOT_COUNT'(1) << offset_write_slot : '0))
  else begin
    failures++;
    $error("write marks %b for a write of slot %0d", mark, offset_write_slot);
  end

  a_at_bound_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_bound == ((step_up || step_down) && (result == cycle_bound || result == -cycle_bound)))
  else begin
    failures++;
    $error("at-bound pulse %0d for a step to %0d with bound %0d", at_bound, result, cycle_bound);
  end

  for (genvar slot = 0; slot < SLOT_COUNT; slot++) begin : g_slot
    a_offset_in_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        running_q |-> int'(offset[slot]) <= bound_q && int'(offset[slot]) >= -bound_q)
    else begin
      failures++;
      $error("slot %0d: offset %0d outside bound %0d", slot, offset[slot], bound_q);
    end

    a_port_stored :
    assert property (@(posedge clk) disable iff (!rst_n) offset[slot] == offset_decode(
        offset_code_q[slot]
    ))
    else begin
      failures++;
      $error("slot %0d: port %0d, stored %0d", slot, offset[slot], offset_decode(
             offset_code_q[slot]));
    end

    // A force may hold one stored bit wrong, never two
    a_code_scrubbed :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        offset_code_q[slot] ^ offset_encode(offset[slot])
    ) <= 1)
    else begin
      failures++;
      $error("slot %0d: stored code %h is more than one bit from offset %0d", slot,
             offset_code_q[slot], offset[slot]);
    end

    a_single_flip_corrected :
    assert property (@(posedge clk) disable iff (!rst_n) offset_code_q[slot] == offset_encode(
        offset[slot]
    ) |-> flips_corrected(
        offset_code_q[slot]
    ))
    else begin
      failures++;
      $error("slot %0d: a flip of stored code %h is not corrected", slot, offset_code_q[slot]);
    end

    a_one_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        running_q && !write_q[slot] |->
        int'(offset[slot]) - clamp(
        int'(offset_q[slot]), bound_q
    ) <= 1 && int'(offset[slot]) - clamp(
        int'(offset_q[slot]), bound_q
    ) >= -1)
    else begin
      failures++;
      $error("slot %0d: offset moved from %0d to %0d", slot, offset_q[slot], offset[slot]);
    end

    a_no_change_without_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
        running_q && !write_q[slot] && !step_up_q[slot] && !step_down_q[slot] |->
        int'(offset[slot]) == clamp(
        int'(offset_q[slot]), bound_q
    ))
    else begin
      failures++;
      $error("slot %0d: offset moved from %0d to %0d without a cause", slot, offset_q[slot],
             offset[slot]);
    end

    // Step direction and the accumulator after an update
    a_step_up :
    assert property (@(posedge clk) disable iff (!rst_n)
        running_q && !write_q[slot] && step_up_q[slot] |->
        int'(offset[slot]) == clamp(
        int'(offset_q[slot]) + 1, bound_q
    ) && accumulator[slot] == '0)
    else begin
      failures++;
      $error("slot %0d: step up from %0d gave %0d, accumulator %0d", slot, offset_q[slot],
             offset[slot], accumulator[slot]);
    end

    a_step_down :
    assert property (@(posedge clk) disable iff (!rst_n)
        running_q && !write_q[slot] && step_down_q[slot] |->
        int'(offset[slot]) == clamp(
        int'(offset_q[slot]) - 1, bound_q
    ) && accumulator[slot] == '0)
    else begin
      failures++;
      $error("slot %0d: step down from %0d gave %0d, accumulator %0d", slot, offset_q[slot],
             offset[slot], accumulator[slot]);
    end

    a_write_result :
    assert property (@(posedge clk) disable iff (!rst_n)
        running_q && write_q[slot] |-> offset[slot] == write_value_q && accumulator[slot] == '0)
    else begin
      failures++;
      $error("slot %0d: write of %0d gave offset %0d, accumulator %0d", slot, write_value_q,
             offset[slot], accumulator[slot]);
    end

    a_accumulator_sum :
    assert property (@(posedge clk) disable iff (!rst_n)
        running_q && !write_q[slot] && update_q[slot] && !step_up_q[slot] && !step_down_q[slot]
        |-> int'(accumulator[slot]) == sum_q)
    else begin
      failures++;
      $error("slot %0d: accumulator %0d after a sum of %0d", slot, accumulator[slot], sum_q);
    end

    a_accumulator_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        running_q && !write_q[slot] && !update_q[slot] |-> accumulator[slot] == accumulator_q[slot])
    else begin
      failures++;
      $error("slot %0d: accumulator %0d after %0d without an update", slot, accumulator[slot],
             accumulator_q[slot]);
    end

    // A stale completion changes neither the offset nor the accumulator of its slot
    a_stale_no_change :
    assert property (@(posedge clk) disable iff (!rst_n)
        running_q && !write_q[slot] && stale_q[slot] |->
        accumulator[slot] == accumulator_q[slot] && int'(offset[slot]) == clamp(
        int'(offset_q[slot]), bound_q
    ))
    else begin
      failures++;
      $error("slot %0d: stale completion moved offset %0d to %0d, accumulator %0d to %0d", slot,
             offset_q[slot], offset[slot], accumulator_q[slot], accumulator[slot]);
    end

    a_accumulator_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(accumulator[slot]) <= ACCUMULATOR_MAX && int'(accumulator[slot]) >= -ACCUMULATOR_MAX)
    else begin
      failures++;
      $error("slot %0d: accumulator %0d", slot, accumulator[slot]);
    end

    a_reset_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        !running_q |-> offset[slot] == '0 && accumulator[slot] == '0)
    else begin
      failures++;
      $error("slot %0d: not zero after reset", slot);
    end
  end

  // Steps, clamps and dropped updates
  c_step_up :
  cover property (@(posedge clk) disable iff (!rst_n) step_up);

  c_step_down :
  cover property (@(posedge clk) disable iff (!rst_n) step_down);

  c_clamp_high :
  cover property (@(posedge clk) disable iff (!rst_n) step_up && int'(offset[seen_slot]) >= cycle_bound);

  c_clamp_low :
  cover property (@(posedge clk) disable iff (!rst_n)
      step_down && int'(offset[seen_slot]) <= -cycle_bound);

  c_bound_lowered_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) track.bound_write && offset_outside(
      offset, track.bound_value
  ));

  c_stale_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) seen_feed && seen_stale);

  c_stale_by_handshake_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_handshake && !cpl_stale && offset_write && offset_write_slot == cpl_slot);

  c_write_meets_update :
  cover property (@(posedge clk) disable iff (!rst_n) update && written);

  c_limit_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      seen_valid && seen_ok_decode && seen_limit == '0);

endmodule

bind acf_out_track acf_out_track_chk u_chk (.*);

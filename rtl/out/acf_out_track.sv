// Read-threshold tracker. A completion is registered, and in the next cycle an OK decode with a
// nonzero limit that no offset write of its slot has made stale adds up minus down to the slot's
// accumulator, stepping the offset by one and restarting the accumulator once the sum reaches the
// limit. Every offset is stored under a Hamming code and rewritten each cycle from its corrected
// value, clamped to the cycle's bound. A software write of an offset wins over an update of the
// same slot.
module acf_out_track
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Completion handshake and the fields the tracker reads
    input logic                          cpl_handshake,
    input status_e                       cpl_status,
    input stage_e                        cpl_stage,
    input logic    [     SLOT_WIDTH-1:0] cpl_slot,
    input logic    [    LIMIT_WIDTH-1:0] cpl_limit,
    input logic                          cpl_stale,
    input logic    [BIT_COUNT_WIDTH-1:0] cpl_corrected,
    input logic    [BIT_COUNT_WIDTH-1:0] cpl_up,

    // Offset writes from the register decode, already checked against the bound
    input logic                     offset_write,
    input logic    [SLOT_WIDTH-1:0] offset_write_slot,
    input offset_t                  offset_write_value,

    // Bound from the register file
    acf_track_if.out track,

    output offset_t      [SLOT_COUNT-1:0] offset,
    output accumulator_t [SLOT_COUNT-1:0] accumulator,
    output logic         [SLOT_COUNT-1:0] mark,
    output logic                          at_bound
);

  import acf_out_track_pkg::*;

  // One bit wider than the values, so that a step past the bound and the negated limit fit
  typedef logic signed [READ_OFFSET_WIDTH:0] wide_offset_t;
  typedef logic signed [ACCUMULATOR_WIDTH:0] sum_t;

  // The data bits of the code load what the port register loads. Keep them apart, or synthesis
  // joins the two and a stored upset shows at the port until the next edge.
  (* keep *)
  logic         [SLOT_COUNT-1:0][OFFSET_CODE_WIDTH-1:0] offset_code_q;
  accumulator_t [SLOT_COUNT-1:0]                        accumulator_q;

  // Offset writes per slot
  logic         [SLOT_COUNT-1:0]                        slot_write;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
      slot_write[slot] = offset_write && offset_write_slot == SLOT_WIDTH'(slot);
    end
  end

  // Completion event. Up minus down is 2 * up - corrected, and the two limit compares are taken
  // as signs of sums with the limit folded in before the event register, so the update cycle adds
  // once and selects. The job is still live in its handshake cycle, so a write of its slot in that
  // cycle makes it stale too.
  logic                          event_valid;
  logic                          event_feed;
  logic         [SLOT_WIDTH-1:0] event_slot;
  logic                          event_stale;
  accumulator_t                  event_delta;
  accumulator_t                  event_high;
  accumulator_t                  event_low;
  accumulator_t                  handshake_delta;

  assign handshake_delta = accumulator_t'({cpl_up, 1'b0}) - accumulator_t'(cpl_corrected);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
    end else begin
      event_valid <= cpl_handshake;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_handshake) begin
      event_feed  <= cpl_status == STATUS_OK && cpl_stage != STAGE_NONE && cpl_limit != '0;
      event_slot  <= cpl_slot;
      event_stale <= cpl_stale || slot_write[cpl_slot];
      event_delta <= handshake_delta;
      event_high  <= handshake_delta - accumulator_t'(cpl_limit);
      event_low   <= handshake_delta + accumulator_t'(cpl_limit) - accumulator_t'(1);
    end
  end

  // Sum and step of the event's slot: sum >= L when A + delta - L is not negative, and
  // sum <= -L when A + delta + L - 1 is negative
  logic         update;
  accumulator_t accumulator_read;
  accumulator_t sum;
  sum_t         high_margin;
  sum_t         low_margin;
  logic         step_up;
  logic         step_down;

  assign update = event_valid && event_feed && !event_stale;
  assign accumulator_read = accumulator_q[event_slot];
  assign sum = accumulator_read + event_delta;
  assign high_margin = sum_t'(accumulator_read) + sum_t'(event_high);
  assign low_margin = sum_t'(accumulator_read) + sum_t'(event_low);
  assign step_up = !high_margin[ACCUMULATOR_WIDTH];
  assign step_down = low_margin[ACCUMULATOR_WIDTH];

  // Bound of the cycle, so that a bound write clamps at the edge where the register takes it. A
  // bound write arrives late from the APB pins, so both bounds are compared and the write only
  // picks the outcome.
  wide_offset_t held_high;
  wide_offset_t held_low;
  wide_offset_t written_high;
  wide_offset_t written_low;

  assign held_high = wide_offset_t'({2'b00, track.bound});
  assign held_low = -held_high;
  assign written_high = wide_offset_t'({2'b00, track.bound_value});
  assign written_low = -written_high;

  function automatic offset_t clamp(wide_offset_t value, wide_offset_t high_held,
                                    wide_offset_t low_held, wide_offset_t high_written,
                                    wide_offset_t low_written, logic bound_write);
    logic above;
    logic below;
    above = bound_write ? value >= high_written : value >= high_held;
    below = bound_write ? value <= low_written : value <= low_held;
    if (above) return bound_write ? offset_t'(high_written) : offset_t'(high_held);
    if (below) return bound_write ? offset_t'(low_written) : offset_t'(low_held);
    return offset_t'(value);
  endfunction

  function automatic logic reaches_bound(wide_offset_t value, wide_offset_t high_held,
                                         wide_offset_t low_held, wide_offset_t high_written,
                                         wide_offset_t low_written, logic bound_write);
    if (bound_write) return value >= high_written || value <= low_written;
    return value >= high_held || value <= low_held;
  endfunction

  // Candidates of every slot, ready before the event's decision: the offset as it stands, one step
  // up and one step down, each clamped to the cycle's bound. The decision then only selects, which
  // keeps the accumulator add off the clamp and the encoder.
  offset_t      [SLOT_COUNT-1:0] offset_stored;
  wide_offset_t [SLOT_COUNT-1:0] offset_raised;
  wide_offset_t [SLOT_COUNT-1:0] offset_lowered;
  offset_t      [SLOT_COUNT-1:0] stay;
  offset_t      [SLOT_COUNT-1:0] up;
  offset_t      [SLOT_COUNT-1:0] down;
  logic         [SLOT_COUNT-1:0] up_at_bound;
  logic         [SLOT_COUNT-1:0] down_at_bound;
  offset_t                       written;

  assign written = clamp(
      wide_offset_t'(offset_write_value),
      held_high,
      held_low,
      written_high,
      written_low,
      track.bound_write
  );

  always_comb begin
    for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
      offset_stored[slot] = offset_decode(offset_code_q[slot]);
      offset_raised[slot] = wide_offset_t'(offset_stored[slot]) + wide_offset_t'(1);
      offset_lowered[slot] = wide_offset_t'(offset_stored[slot]) - wide_offset_t'(1);
      stay[slot] = clamp(
        wide_offset_t'(offset_stored[slot]),
        held_high,
        held_low,
        written_high,
        written_low,
        track.bound_write
      );
      up[slot] = clamp(offset_raised[slot], held_high, held_low, written_high, written_low,
                       track.bound_write);
      down[slot] = clamp(offset_lowered[slot], held_high, held_low, written_high, written_low,
                         track.bound_write);
      up_at_bound[slot] = reaches_bound(offset_raised[slot], held_high, held_low, written_high,
                                        written_low, track.bound_write);
      down_at_bound[slot] = reaches_bound(offset_lowered[slot], held_high, held_low, written_high,
                                          written_low, track.bound_write);
    end
  end

  // Next offset, code and accumulator of every slot
  offset_t      [SLOT_COUNT-1:0] offset_next;
  offset_code_t [SLOT_COUNT-1:0] code_next;
  accumulator_t [SLOT_COUNT-1:0] accumulator_next;
  logic         [SLOT_COUNT-1:0] slot_update;
  logic         [SLOT_COUNT-1:0] slot_up;
  logic         [SLOT_COUNT-1:0] slot_down;
  logic         [SLOT_COUNT-1:0] slot_at_bound;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
      slot_update[slot] = update && event_slot == SLOT_WIDTH'(slot) && !slot_write[slot];
      slot_up[slot] = slot_update[slot] && step_up;
      slot_down[slot] = slot_update[slot] && step_down;

      if (slot_write[slot]) begin
        offset_next[slot] = written;
        code_next[slot]   = offset_encode(written);
      end else if (slot_up[slot]) begin
        offset_next[slot] = up[slot];
        code_next[slot]   = offset_encode(up[slot]);
      end else if (slot_down[slot]) begin
        offset_next[slot] = down[slot];
        code_next[slot]   = offset_encode(down[slot]);
      end else begin
        offset_next[slot] = stay[slot];
        code_next[slot]   = offset_encode(stay[slot]);
      end
      slot_at_bound[slot] = (slot_up[slot] && up_at_bound[slot]) ||
          (slot_down[slot] && down_at_bound[slot]);

      accumulator_next[slot] = accumulator_q[slot];
      if (slot_write[slot] || slot_up[slot] || slot_down[slot]) begin
        accumulator_next[slot] = '0;
      end else if (slot_update[slot]) begin
        accumulator_next[slot] = sum;
      end
    end
  end

  // The stored code and the port copy load the same value, so the port always shows the
  // corrected offset and an upset stored bit is scrubbed at the next edge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
        offset_code_q[slot] <= offset_encode('0);
      end
      offset <= '0;
      accumulator_q <= '0;
    end else begin
      offset_code_q <= code_next;
      offset <= offset_next;
      accumulator_q <= accumulator_next;
    end
  end

  assign accumulator = accumulator_q;
  assign mark = slot_write;
  assign at_bound = |slot_at_bound;

endmodule

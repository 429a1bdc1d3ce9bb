// Read-threshold tracker. A completion is registered, and in the next cycle an OK decode with a
// nonzero limit and its slot's current write stamp adds up minus down to the slot's accumulator,
// stepping the offset by one and restarting the accumulator once the sum reaches the limit. Every
// offset is stored under a Hamming code and rewritten each cycle from its corrected value, clamped
// to the cycle's bound. A software write of an offset wins over an update of the same slot.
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
    input logic                          cpl_stamp,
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
    output logic         [SLOT_COUNT-1:0] stamp,
    output logic                          at_bound
);

  import acf_out_track_pkg::*;

  // One bit wider than the values, so that a step past the bound and the negated limit fit
  typedef logic signed [READ_OFFSET_WIDTH:0] wide_offset_t;
  typedef logic signed [ACCUMULATOR_WIDTH:0] sum_t;

  // The data bits of the code load what the port register loads. Keep them apart, or synthesis
  // joins the two and a stored upset shows at the port until the next edge.
  (* keep *)
  logic         [ SLOT_COUNT-1:0][OFFSET_CODE_WIDTH-1:0] offset_code_q;
  accumulator_t [ SLOT_COUNT-1:0]                        accumulator_q;
  logic         [ SLOT_COUNT-1:0]                        stamp_q;

  // Completion event
  logic                                                  event_valid;
  logic                                                  event_feed;
  logic         [ SLOT_WIDTH-1:0]                        event_slot;
  logic         [LIMIT_WIDTH-1:0]                        event_limit;
  logic                                                  event_stamp;
  accumulator_t                                          event_delta;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
    end else begin
      event_valid <= cpl_handshake;
    end
  end

  // Up minus down is 2 * up - corrected, taken before the event register
  always_ff @(posedge clk) begin
    if (cpl_handshake) begin
      event_feed  <= cpl_status == STATUS_OK && cpl_stage != STAGE_NONE && cpl_limit != '0;
      event_slot  <= cpl_slot;
      event_limit <= cpl_limit;
      event_stamp <= cpl_stamp;
      event_delta <= accumulator_t'({cpl_up, 1'b0}) - accumulator_t'(cpl_corrected);
    end
  end

  // Sum and step of the event's slot
  logic         update;
  accumulator_t accumulator_read;
  sum_t         sum;
  sum_t         limit_high;
  sum_t         limit_low;
  logic         step_up;
  logic         step_down;

  assign update = event_valid && event_feed && event_stamp == stamp_q[event_slot];
  assign accumulator_read = accumulator_q[event_slot];
  assign sum = sum_t'(accumulator_read) + sum_t'(event_delta);
  assign limit_high = sum_t'({1'b0, event_limit});
  assign limit_low = -limit_high;
  assign step_up = sum >= limit_high;
  assign step_down = sum <= limit_low;

  // Bound of the cycle, so that a bound write clamps at the edge where the register takes it
  logic         [BOUND_WIDTH-1:0] bound;
  wide_offset_t                   bound_high;
  wide_offset_t                   bound_low;

  assign bound = track.bound_write ? track.bound_value : track.bound;
  assign bound_high = wide_offset_t'({2'b00, bound});
  assign bound_low = -bound_high;

  // Next offset and accumulator of every slot
  offset_t      [SLOT_COUNT-1:0] offset_stored;
  wide_offset_t [SLOT_COUNT-1:0] offset_moved;
  offset_t      [SLOT_COUNT-1:0] offset_next;
  accumulator_t [SLOT_COUNT-1:0] accumulator_next;
  logic         [SLOT_COUNT-1:0] slot_write;
  logic         [SLOT_COUNT-1:0] slot_update;
  logic         [SLOT_COUNT-1:0] slot_step;
  logic         [SLOT_COUNT-1:0] slot_at_bound;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
      offset_stored[slot] = offset_decode(offset_code_q[slot]);
      slot_write[slot] = offset_write && offset_write_slot == SLOT_WIDTH'(slot);
      slot_update[slot] = update && event_slot == SLOT_WIDTH'(slot) && !slot_write[slot];
      slot_step[slot] = slot_update[slot] && (step_up || step_down);

      offset_moved[slot] = wide_offset_t'(offset_stored[slot]);
      if (slot_write[slot]) begin
        offset_moved[slot] = wide_offset_t'(offset_write_value);
      end else if (slot_update[slot] && step_up) begin
        offset_moved[slot] = offset_moved[slot] + wide_offset_t'(1);
      end else if (slot_update[slot] && step_down) begin
        offset_moved[slot] = offset_moved[slot] - wide_offset_t'(1);
      end

      if (offset_moved[slot] > bound_high) begin
        offset_next[slot] = offset_t'(bound_high);
      end else if (offset_moved[slot] < bound_low) begin
        offset_next[slot] = offset_t'(bound_low);
      end else begin
        offset_next[slot] = offset_t'(offset_moved[slot]);
      end
      slot_at_bound[slot] = slot_step[slot] &&
          (offset_moved[slot] >= bound_high || offset_moved[slot] <= bound_low);

      accumulator_next[slot] = accumulator_q[slot];
      if (slot_write[slot] || slot_step[slot]) begin
        accumulator_next[slot] = '0;
      end else if (slot_update[slot]) begin
        accumulator_next[slot] = accumulator_t'(sum);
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
      stamp_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
        offset_code_q[slot] <= offset_encode(offset_next[slot]);
      end
      offset <= offset_next;
      accumulator_q <= accumulator_next;
      stamp_q <= stamp_q ^ slot_write;
    end
  end

  assign accumulator = accumulator_q;
  assign stamp = stamp_q;
  assign at_bound = |slot_at_bound;

endmodule

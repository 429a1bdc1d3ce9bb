// Formal harness of the read-threshold tracker
module acf_out_track_formal
  import acf_pkg::*;
  import acf_out_track_pkg::*;
(
    input logic clk,
    input logic reset_request,

    input logic                          cpl_handshake,
    input status_e                       cpl_status,
    input stage_e                        cpl_stage,
    input logic    [     SLOT_WIDTH-1:0] cpl_slot,
    input logic    [    LIMIT_WIDTH-1:0] cpl_limit,
    input logic                          cpl_stale,
    input logic    [BIT_COUNT_WIDTH-1:0] cpl_corrected,
    input logic    [BIT_COUNT_WIDTH-1:0] cpl_up,

    input logic                     offset_write,
    input logic    [SLOT_WIDTH-1:0] offset_write_slot,
    input offset_t                  offset_write_value,

    input logic                   bound_write,
    input logic [BOUND_WIDTH-1:0] bound_value,

    // A codeword and a bit to flip in it, for the decoder's property
    input offset_t                                 any_offset,
    input logic    [$clog2(OFFSET_CODE_WIDTH)-1:0] any_bit
);

  localparam int LIMIT_MAX = (1 << LIMIT_WIDTH) - 1;
  localparam int ACCUMULATOR_MAX = LIMIT_MAX - 1;
  localparam int SUM_MAX = ACCUMULATOR_MAX + MAX_N;

  typedef logic signed [READ_OFFSET_WIDTH:0] wide_offset_t;
  typedef logic signed [ACCUMULATOR_WIDTH+1:0] wide_sum_t;

  function automatic wide_offset_t clamp(wide_offset_t value, logic [BOUND_WIDTH-1:0] range);
    wide_offset_t high;
    high = wide_offset_t'({2'b00, range});
    if (value > high) return high;
    if (value < -high) return -high;
    return value;
  endfunction

  // Reset in the first cycle, and whenever the environment asks
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started && !reset_request;

  // Bound register
  logic [BOUND_WIDTH-1:0] bound_q;
  logic [BOUND_WIDTH-1:0] cycle_bound;

  always_ff @(posedge clk) begin
    if (!rst_n) bound_q <= BOUND_RESET;
    else if (bound_write) bound_q <= bound_value;
  end

  assign cycle_bound = bound_write ? bound_value : bound_q;

  acf_track_if track ();

  assign track.bound = bound_q;
  assign track.bound_write = bound_write;
  assign track.bound_value = bound_value;

  offset_t      [SLOT_COUNT-1:0] offset;
  accumulator_t [SLOT_COUNT-1:0] accumulator;
  logic         [SLOT_COUNT-1:0] mark;
  logic                          at_bound;

  acf_out_track u_track (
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

  // Register accesses are serial, so an offset write never meets a bound write, and the output
  // unit's registers refuse one beyond the bound
  always_comb begin
    if (rst_n) begin
      assume (cpl_up <= cpl_corrected);
      assume (32'(cpl_corrected) <= MAX_N);
      if (offset_write) begin
        assume (!bound_write);
        assume (wide_offset_t'(offset_write_value) <= wide_offset_t'({2'b00, bound_q}));
        assume (wide_offset_t'(offset_write_value) >= -wide_offset_t'({2'b00, bound_q}));
      end
    end
    assume (32'(any_bit) < OFFSET_CODE_WIDTH);
  end

  // Our copy of the registered completion, tied to the unit's by an assertion
  logic                       seen_valid;
  logic                       seen_feed;
  logic [     SLOT_WIDTH-1:0] seen_slot;
  logic [    LIMIT_WIDTH-1:0] seen_limit;
  logic                       seen_stale;
  logic [BIT_COUNT_WIDTH-1:0] seen_up;
  logic [BIT_COUNT_WIDTH-1:0] seen_corrected;
  logic [     SLOT_COUNT-1:0] slot_write;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
      slot_write[slot] = offset_write && offset_write_slot == SLOT_WIDTH'(slot);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_valid <= 1'b0;
    end else begin
      seen_valid <= cpl_handshake;
    end
    if (cpl_handshake) begin
      seen_feed <= cpl_status == STATUS_OK && cpl_stage != STAGE_NONE && cpl_limit != '0;
      seen_slot <= cpl_slot;
      seen_limit <= cpl_limit;
      seen_stale <= cpl_stale || slot_write[cpl_slot];
      seen_up <= cpl_up;
      seen_corrected <= cpl_corrected;
    end
  end

  // Update of the cycle
  logic         update;
  wide_sum_t    sum;
  logic         step;
  logic         step_up;
  logic         step_down;
  logic         updated_slot_write;
  logic         taken;
  wide_offset_t step_result;
  logic         step_at_bound;

  assign update = seen_valid && seen_feed && !seen_stale;
  assign sum = wide_sum_t'(accumulator[seen_slot]) + wide_sum_t'({seen_up, 1'b0}) -
      wide_sum_t'(seen_corrected);
  assign step = sum >= wide_sum_t'(seen_limit) || sum <= -wide_sum_t'(seen_limit);
  assign step_up = sum >= wide_sum_t'(seen_limit);
  assign step_down = sum <= -wide_sum_t'(seen_limit);
  assign updated_slot_write = slot_write[seen_slot];
  assign taken = update && !updated_slot_write;
  assign step_result = clamp(
      wide_offset_t'(offset[seen_slot]) + (step_up ? wide_offset_t'(1) : -wide_offset_t'(1)),
      cycle_bound
  );
  assign step_at_bound = step_result == wide_offset_t'({2'b00, cycle_bound}) ||
      step_result == -wide_offset_t'({2'b00, cycle_bound});

  // The cycle before
  logic                           running_previous;
  logic         [BOUND_WIDTH-1:0] bound_previous;
  offset_t      [ SLOT_COUNT-1:0] offset_previous;
  accumulator_t [ SLOT_COUNT-1:0] accumulator_previous;
  logic         [ SLOT_COUNT-1:0] write_previous;
  offset_t                        write_value_previous;
  logic         [ SLOT_COUNT-1:0] update_previous;
  logic         [ SLOT_COUNT-1:0] up_previous;
  logic         [ SLOT_COUNT-1:0] down_previous;
  logic         [ SLOT_COUNT-1:0] stale_previous;
  wide_sum_t                      sum_previous;

  always_ff @(posedge clk) begin
    running_previous <= rst_n;
    bound_previous <= cycle_bound;
    offset_previous <= offset;
    accumulator_previous <= accumulator;
    write_previous <= slot_write;
    write_value_previous <= offset_write_value;
    sum_previous <= sum;
    for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
      update_previous[slot] <= taken && seen_slot == SLOT_WIDTH'(slot);
      up_previous[slot] <= taken && step_up && seen_slot == SLOT_WIDTH'(slot);
      down_previous[slot] <= taken && step_down && seen_slot == SLOT_WIDTH'(slot);
      stale_previous[slot] <= seen_valid && seen_stale && seen_slot == SLOT_WIDTH'(slot);
    end
  end

  // Decoder
  a_single_flip :
  assert property (@(posedge clk) offset_decode(
      offset_encode(any_offset) ^ (OFFSET_CODE_WIDTH'(1) << any_bit)
  ) == any_offset);

  // Our copies against the unit's registers
  a_event_shadow :
  assert property (@(posedge clk) !rst_n || (u_track.event_valid == seen_valid && (!seen_valid ||
      (u_track.event_feed == seen_feed && u_track.event_slot == seen_slot &&
       u_track.event_stale == seen_stale &&
       u_track.event_delta == accumulator_t'({seen_up, 1'b0}) - accumulator_t'(seen_corrected) &&
       u_track.event_high == u_track.event_delta - accumulator_t'(seen_limit) &&
       u_track.event_low == u_track.event_delta + accumulator_t'(seen_limit) - accumulator_t'(1) &&
       seen_up <= seen_corrected && 32'(seen_corrected) <= MAX_N))));

  a_mark :
  assert property (@(posedge clk) mark == slot_write);

  a_sum_range :
  assert property (@(posedge clk) !rst_n || !update ||
      (sum <= wide_sum_t'(SUM_MAX) && sum >= -wide_sum_t'(SUM_MAX) && u_track.sum == sum));

  a_at_bound_step :
  assert property (@(posedge clk) !rst_n || !at_bound || (update && step && !updated_slot_write));

  // The TRACK pulse comes in the update cycle exactly when a step ends at the cycle's bound
  a_at_bound_exact :
  assert property (@(posedge clk) !rst_n || at_bound == (taken && step && step_at_bound));

  a_stale_no_pulse :
  assert property (@(posedge clk) !rst_n || !seen_valid || !seen_stale || !at_bound);

  for (genvar slot = 0; slot < SLOT_COUNT; slot++) begin : g_slot
    a_offset_bound :
    assert property (@(posedge clk) !rst_n || !running_previous ||
        (wide_offset_t'(offset[slot]) <= wide_offset_t'({2'b00, bound_previous}) &&
         wide_offset_t'(offset[slot]) >= -wide_offset_t'({2'b00, bound_previous})));

    a_port_stored :
    assert property (@(posedge clk) !rst_n || offset_decode(
        u_track.offset_code_q[slot]
    ) == offset[slot]);

    a_one_step :
    assert property (@(posedge clk) !rst_n || !running_previous || write_previous[slot] ||
        (wide_offset_t'(offset[slot]) - clamp(
        wide_offset_t'(offset_previous[slot]), bound_previous
    ) <= wide_offset_t'(1) && wide_offset_t'(offset[slot]) - clamp(
        wide_offset_t'(offset_previous[slot]), bound_previous
    ) >= -wide_offset_t'(1)));

    a_no_change_without_cause :
    assert property (@(posedge clk) !rst_n || !running_previous || write_previous[slot] ||
        update_previous[slot] ||
        wide_offset_t'(offset[slot]) == clamp(
        wide_offset_t'(offset_previous[slot]), bound_previous
    ));

    a_write_taken :
    assert property (@(posedge clk) !rst_n || !running_previous || !write_previous[slot] ||
        (offset[slot] == write_value_previous && accumulator[slot] == '0));

    a_accumulator_range :
    assert property (@(posedge clk) !rst_n ||
        (32'(accumulator[slot]) <= ACCUMULATOR_MAX && 32'(accumulator[slot]) >= -ACCUMULATOR_MAX));

    // Step direction and the accumulator after an update
    a_step_up :
    assert property (@(posedge clk) !rst_n || !running_previous || write_previous[slot] ||
        !up_previous[slot] || (wide_offset_t'(offset[slot]) == clamp(
        wide_offset_t'(offset_previous[slot]) + wide_offset_t'(1), bound_previous
    ) && accumulator[slot] == '0));

    a_step_down :
    assert property (@(posedge clk) !rst_n || !running_previous || write_previous[slot] ||
        !down_previous[slot] || (wide_offset_t'(offset[slot]) == clamp(
        wide_offset_t'(offset_previous[slot]) - wide_offset_t'(1), bound_previous
    ) && accumulator[slot] == '0));

    a_accumulator_sum :
    assert property (@(posedge clk) !rst_n || !running_previous || write_previous[slot] ||
        !update_previous[slot] || up_previous[slot] || down_previous[slot] ||
        wide_sum_t'(accumulator[slot]) == sum_previous);

    a_accumulator_kept :
    assert property (@(posedge clk) !rst_n || !running_previous || write_previous[slot] ||
        update_previous[slot] || accumulator[slot] == accumulator_previous[slot]);

    // A stale completion changes neither the offset nor the accumulator of its slot
    a_stale_no_change :
    assert property (@(posedge clk) !rst_n || !running_previous || write_previous[slot] ||
        !stale_previous[slot] || (accumulator[slot] == accumulator_previous[slot] &&
        wide_offset_t'(offset[slot]) == clamp(
        wide_offset_t'(offset_previous[slot]), bound_previous
    )));
  end

  // Steps and clamps
  c_step_up :
  cover property (@(posedge clk) rst_n && update && !updated_slot_write && step && sum > 0);

  c_step_down :
  cover property (@(posedge clk) rst_n && update && !updated_slot_write && step && sum < 0);

  c_clamp_high :
  cover property (@(posedge clk) rst_n && update && !updated_slot_write && step && sum > 0 &&
      wide_offset_t'(offset[seen_slot]) >= wide_offset_t'({2'b00, cycle_bound}));

  c_clamp_low :
  cover property (@(posedge clk) rst_n && update && !updated_slot_write && step && sum < 0 &&
      wide_offset_t'(offset[seen_slot]) <= -wide_offset_t'({2'b00, cycle_bound}));

  c_stale_dropped :
  cover property (@(posedge clk) rst_n && seen_valid && seen_feed && seen_stale);

  c_stale_by_handshake_write :
  cover property (@(posedge clk) rst_n && cpl_handshake && !cpl_stale && slot_write[cpl_slot]);

  c_bound_lowered_clamp :
  cover property (@(posedge clk) rst_n && bound_write &&
      wide_offset_t'(offset[0]) > wide_offset_t'({2'b00, bound_value}));

endmodule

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
    input logic                          cpl_stamp,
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
  logic         [SLOT_COUNT-1:0] stamp;
  logic                          at_bound;

  acf_out_track u_track (
      .clk               (clk),
      .rst_n             (rst_n),
      .cpl_handshake     (cpl_handshake),
      .cpl_status        (cpl_status),
      .cpl_stage         (cpl_stage),
      .cpl_slot          (cpl_slot),
      .cpl_limit         (cpl_limit),
      .cpl_stamp         (cpl_stamp),
      .cpl_corrected     (cpl_corrected),
      .cpl_up            (cpl_up),
      .offset_write      (offset_write),
      .offset_write_slot (offset_write_slot),
      .offset_write_value(offset_write_value),
      .track             (track.out),
      .offset            (offset),
      .accumulator       (accumulator),
      .stamp             (stamp),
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

  // Our copy of the registered completion and of the stamps, tied to the unit's by assertions
  logic                       seen_valid;
  logic                       seen_feed;
  logic [     SLOT_WIDTH-1:0] seen_slot;
  logic [    LIMIT_WIDTH-1:0] seen_limit;
  logic                       seen_stamp;
  logic [BIT_COUNT_WIDTH-1:0] seen_up;
  logic [BIT_COUNT_WIDTH-1:0] seen_corrected;
  logic [     SLOT_COUNT-1:0] stamp_shadow;
  logic [     SLOT_COUNT-1:0] slot_write;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
      slot_write[slot] = offset_write && offset_write_slot == SLOT_WIDTH'(slot);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_valid   <= 1'b0;
      stamp_shadow <= '0;
    end else begin
      seen_valid   <= cpl_handshake;
      stamp_shadow <= stamp_shadow ^ slot_write;
    end
    if (cpl_handshake) begin
      seen_feed <= cpl_status == STATUS_OK && cpl_stage != STAGE_NONE && cpl_limit != '0;
      seen_slot <= cpl_slot;
      seen_limit <= cpl_limit;
      seen_stamp <= cpl_stamp;
      seen_up <= cpl_up;
      seen_corrected <= cpl_corrected;
    end
  end

  // Update of the cycle
  logic      update;
  wide_sum_t sum;
  logic      step;
  logic      updated_slot_write;

  assign update = seen_valid && seen_feed && seen_stamp == stamp_shadow[seen_slot];
  assign sum = wide_sum_t'(accumulator[seen_slot]) + wide_sum_t'({seen_up, 1'b0}) -
      wide_sum_t'(seen_corrected);
  assign step = sum >= wide_sum_t'(seen_limit) || sum <= -wide_sum_t'(seen_limit);
  assign updated_slot_write = slot_write[seen_slot];

  // The cycle before
  logic                      running_previous;
  logic    [BOUND_WIDTH-1:0] bound_previous;
  offset_t [ SLOT_COUNT-1:0] offset_previous;
  logic    [ SLOT_COUNT-1:0] write_previous;
  offset_t                   write_value_previous;
  logic    [ SLOT_COUNT-1:0] update_previous;

  always_ff @(posedge clk) begin
    running_previous <= rst_n;
    bound_previous <= cycle_bound;
    offset_previous <= offset;
    write_previous <= slot_write;
    write_value_previous <= offset_write_value;
    for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
      update_previous[slot] <= update && seen_slot == SLOT_WIDTH'(slot) && !slot_write[slot];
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
       u_track.event_stamp == seen_stamp &&
       u_track.event_delta == accumulator_t'({seen_up, 1'b0}) - accumulator_t'(seen_corrected) &&
       u_track.event_high == u_track.event_delta - accumulator_t'(seen_limit) &&
       u_track.event_low == u_track.event_delta + accumulator_t'(seen_limit) - accumulator_t'(1) &&
       seen_up <= seen_corrected && 32'(seen_corrected) <= MAX_N))));

  a_stamp_shadow :
  assert property (@(posedge clk) !rst_n || stamp == stamp_shadow);

  a_sum_range :
  assert property (@(posedge clk) !rst_n || !update ||
      (sum <= wide_sum_t'(SUM_MAX) && sum >= -wide_sum_t'(SUM_MAX) && u_track.sum == sum));

  a_at_bound_step :
  assert property (@(posedge clk) !rst_n || !at_bound || (update && step && !updated_slot_write));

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

  c_bound_lowered_clamp :
  cover property (@(posedge clk) rst_n && bound_write &&
      wide_offset_t'(offset[0]) > wide_offset_t'({2'b00, bound_value}));

endmodule

// Bundle accumulator of the iterative path. In a line phase every returning line group adds its
// line values into the bundle ring of its context, and in a bit phase every bit group reads the q
// totals of each bit through fixed taps and subtracts each line's own value to give its super
// values. A bundle ring moves once per group like the position rings, so lane l of a line group
// always adds into slot l mod (q + 1) and the bit taps sit at (l - b_k) mod (q + 1).
module acf_bund
  import acf_pkg::*;
  import acf_bund_pkg::*;
(
    input logic clk,
    input logic rst_n,

    acf_phase_if.lanes   phase,
    acf_msg_if.sink      msg,
    acf_msg_tap_if.lanes taps,
    acf_svar_if.source   svar
);

  localparam int unsigned SMALL_BUNDLES = code_bundles(CODE_63_45);

  // Slot fields taken through registers, which cut their wide fan-out from the scheduler. They
  // hold from start to done, and a line group returns and a bit group leaves the tap register one
  // cycle after start at the earliest, so the copies are in time.
  code_e                     line_code_q;
  code_e                     bit_code_q;
  logic  [CONTEXT_WIDTH-1:0] bit_context_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_code_q   <= CODE_63_45;
      bit_code_q    <= CODE_63_45;
      bit_context_q <= '0;
    end else begin
      line_code_q   <= phase.line_code;
      bit_code_q    <= phase.bit_code;
      bit_context_q <= phase.bit_context;
    end
  end

  // Line values of the returning group
  line_value_t [ LANE_COUNT-1:0] lane_value;
  total_t      [MAX_BUNDLES-1:0] line_add;

  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_line_value
    assign lane_value[lane] = msg.group.lane_valid[lane] ? line_value(
        msg.msg[lane].sign, msg.msg[lane].min1
    ) : '0;
  end

  // Two lanes share a slot only for the smallest code, where q + 1 = 9
  always_comb begin
    line_add = '0;
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      if (line_code_q == CODE_63_45) begin
        line_add[lane%SMALL_BUNDLES] += total_t'(lane_value[lane]);
      end else begin
        line_add[lane] += total_t'(lane_value[lane]);
      end
    end
  end

  // Tap register. at_minimum is formed ahead of it, a compare of five bits against a constant,
  // so each tap keeps one flop instead of the five-bit index.
  logic                                  tap_valid_q;
  group_t                                tap_group_q;
  logic      [LANE_COUNT-1:0]            tap_own_sign_q;
  line_tap_t [LANE_COUNT-1:0][MAX_Q-1:0] tap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_valid_q <= 1'b0;
    end else begin
      tap_valid_q <= taps.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (taps.valid) begin
      tap_group_q <= taps.group;
      for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
        tap_own_sign_q[lane] <= taps.taps[lane][0].own_sign;
        for (int unsigned k = 0; k < MAX_Q; k++) begin
          tap_q[lane][k].sign       <= taps.taps[lane][k].sign;
          tap_q[lane][k].min1       <= taps.taps[lane][k].min1;
          tap_q[lane][k].min2       <= taps.taps[lane][k].min2;
          tap_q[lane][k].at_minimum <= taps.taps[lane][k].min_index == BIT_INDEX_WIDTH'(k);
        end
      end
    end
  end

  // Bundle rings. A bit group moves its ring in the cycle after its taps arrive, when the tap
  // register holds it, so that the totals line up with the registered taps.
  total_t [CONTEXT_COUNT-1:0][MAX_BUNDLES-1:0] totals;

  for (genvar ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin : g_context
    localparam logic [CONTEXT_WIDTH-1:0] CONTEXT_ID = CONTEXT_WIDTH'(ctx);

    logic line_here;
    logic bit_here;

    assign line_here = msg.valid && msg.group.context_id == CONTEXT_ID;
    assign bit_here  = tap_valid_q && bit_context_q == CONTEXT_ID;

    acf_bund_ring u_ring (
        .clk   (clk),
        .rst_n (rst_n),
        .move  (line_here || bit_here),
        .last  (line_here ? msg.group.last : tap_group_q.last),
        .code  (line_here ? line_code_q : bit_code_q),
        .clear (line_here && msg.group.first),
        .add   (line_here ? line_add : '0),
        .totals(totals[ctx])
    );
  end

  // Super values
  svar_t [LANE_COUNT-1:0][MAX_Q-1:0] lane_svar;

  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_lane
    acf_bund_lane #(
        .LANE(lane)
    ) u_lane (
        .code  (bit_code_q),
        .totals(totals[bit_context_q]),
        .taps  (tap_q[lane]),
        .svar  (lane_svar[lane])
    );
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      svar.valid <= 1'b0;
    end else begin
      svar.valid <= tap_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (tap_valid_q) begin
      svar.group    <= tap_group_q;
      svar.own_sign <= tap_own_sign_q;
      svar.svar     <= lane_svar;
    end
  end

  // Fields that only the checker looks at
  logic unused_inputs;
  assign unused_inputs = ^{
      phase.start,
      phase.line_active,
      phase.line_context,
      phase.line_first,
      phase.line_tau8,
      phase.bit_active,
      phase.bit_job,
      phase.bit_shortening,
      phase.bit_tau8,
      phase.bit_lambda8,
      phase.done
  };

endmodule

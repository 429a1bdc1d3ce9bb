// Types and arithmetic of the line unit
package acf_line_pkg;
  import acf_pkg::*;
  import acf_phi_tables_pkg::*;

  // Tap register, quads, line minimum, message
  localparam int unsigned LINE_LATENCY = 4;

  localparam int unsigned QUAD_TAPS = 4;
  localparam int unsigned QUAD_COUNT = MAX_Q / QUAD_TAPS;
  localparam int unsigned QUAD_INDEX_WIDTH = $clog2(QUAD_TAPS);

  localparam int unsigned TAU_SHIFT = $clog2(SCALE_ONE);
  localparam int unsigned TAU_ROUND = SCALE_ONE / 2;
  localparam int unsigned TAU_PRODUCT_WIDTH = MSG_MAG_WIDTH + SCALE_WIDTH;

  // Table mode: sums of F over a quad, two quads and four quads
  localparam int unsigned QUAD_SUM_WIDTH = PHI_WIDTH + QUAD_INDEX_WIDTH;
  localparam int unsigned OCTET_SUM_WIDTH = QUAD_SUM_WIDTH + 1;
  localparam int unsigned HALF_SUM_WIDTH = QUAD_SUM_WIDTH + 2;

  // Quad register of one quad in min-sum
  typedef struct packed {
    logic [MSG_MAG_WIDTH-1:0]    min1;
    logic [MSG_MAG_WIDTH-1:0]    min2;
    logic [QUAD_INDEX_WIDTH-1:0] index;
  } quad_min_t;

  // The same bits in table mode. Only quad 0 carries own_phi, F of tap 0.
  typedef struct packed {
    logic [QUAD_SUM_WIDTH-1:0] sum;
    logic [PHI_WIDTH-1:0]      own_phi;
  } quad_phi_t;

  // Two smallest magnitudes of a set of taps, and the index of the smallest within the set
  typedef struct packed {
    logic [MSG_MAG_WIDTH-1:0]   min1;
    logic [MSG_MAG_WIDTH-1:0]   min2;
    logic [BIT_INDEX_WIDTH-1:0] index;
  } partial_t;

  // The line register's bits in table mode: S and F of tap 0
  typedef struct packed {
    logic [PHI_SUM_WIDTH-1:0] sum;
    logic [PHI_WIDTH-1:0]     own_phi;
  } line_phi_t;

  function automatic partial_t tap_partial(logic [MSG_MAG_WIDTH-1:0] magnitude);
    partial_t leaf;
    leaf.min1  = magnitude;
    leaf.min2  = MSG_MAG_MAX;
    leaf.index = '0;
    return leaf;
  endfunction

  // Join the partials of two adjacent sets of 2^level taps. The low set wins a tie, so the
  // smallest index of the minimum survives, and a tie leaves min2 equal to min1.
  function automatic partial_t merge_partials(partial_t low, partial_t high, int unsigned level);
    partial_t merged;
    if (high.min1 < low.min1) begin
      merged.min1  = high.min1;
      merged.min2  = high.min2 < low.min1 ? high.min2 : low.min1;
      merged.index = high.index | BIT_INDEX_WIDTH'(1 << level);
    end else begin
      merged.min1  = low.min1;
      merged.min2  = low.min2 < high.min1 ? low.min2 : high.min1;
      merged.index = low.index;
    end
    return merged;
  endfunction

  // min(63, (m tau + 4) >> 3)
  localparam int unsigned SCALED_WIDTH = TAU_PRODUCT_WIDTH - TAU_SHIFT;

  function automatic logic [MSG_MAG_WIDTH-1:0] scale_by_tau(logic [MSG_MAG_WIDTH-1:0] magnitude,
                                                            logic [SCALE_WIDTH-1:0] factor8);
    logic [TAU_PRODUCT_WIDTH-1:0] product;
    logic [     SCALED_WIDTH-1:0] scaled;
    product = TAU_PRODUCT_WIDTH'(magnitude) * TAU_PRODUCT_WIDTH'(factor8);
    scaled  = SCALED_WIDTH'((product + TAU_PRODUCT_WIDTH'(TAU_ROUND)) >> TAU_SHIFT);
    return scaled > SCALED_WIDTH'(MSG_MAG_MAX) ? MSG_MAG_MAX : MSG_MAG_WIDTH'(scaled);
  endfunction

  // Parity of scale_by_tau's result. A saturated magnitude is all ones, six of them, so its
  // parity is 0 and only the unsaturated case needs the XOR.
  function automatic logic scaled_parity(logic [MSG_MAG_WIDTH-1:0] magnitude,
                                         logic [SCALE_WIDTH-1:0] factor8);
    logic [TAU_PRODUCT_WIDTH-1:0] product;
    logic [     SCALED_WIDTH-1:0] scaled;
    product = TAU_PRODUCT_WIDTH'(magnitude) * TAU_PRODUCT_WIDTH'(factor8);
    scaled  = SCALED_WIDTH'((product + TAU_PRODUCT_WIDTH'(TAU_ROUND)) >> TAU_SHIFT);
    return scaled > SCALED_WIDTH'(MSG_MAG_MAX) ? ^MSG_MAG_MAX : ^scaled[MSG_MAG_WIDTH-1:0];
  endfunction

  // G(min(S, 63)), the magnitude of a table-mode line value
  function automatic logic [MSG_MAG_WIDTH-1:0] line_magnitude(logic [PHI_SUM_WIDTH-1:0] sum);
    logic [PHI_WIDTH-1:0] clipped;
    clipped = sum > PHI_SUM_WIDTH'(PHI_MAX) ? PHI_MAX : PHI_WIDTH'(sum);
    return phi_inverse(clipped);
  endfunction

  // Taps 0 to q - 1 of the code
  function automatic logic [MAX_Q-1:0] code_tap_mask(code_e code);
    return MAX_Q'((64'(1) << code_q(code)) - 1);
  endfunction

endpackage

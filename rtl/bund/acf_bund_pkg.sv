// Types and slot arithmetic of the bundle accumulator
package acf_bund_pkg;
  import acf_pkg::*;
  import acf_code_tables_pkg::*;

  localparam int unsigned LINE_VALUE_WIDTH = MSG_MAG_WIDTH + 1;
  localparam int unsigned FULL_MOVE = LANE_COUNT;
  localparam int unsigned LAST_MOVE = PARTIAL_LANES;
  localparam logic signed [SVN_WIDTH-1:0] SVN_MAX = SVN_WIDTH'((1 << (SVN_WIDTH - 1)) - 1);

  typedef logic signed [BUNDLE_SUM_WIDTH-1:0] total_t;
  typedef logic signed [LINE_VALUE_WIDTH-1:0] line_value_t;

  // One line tap of a bit group as kept in the tap register
  typedef struct packed {
    logic                     sign;
    logic [MSG_MAG_WIDTH-1:0] min1;
    logic [MSG_MAG_WIDTH-1:0] min2;
    logic                     at_minimum;
  } line_tap_t;

  function automatic int unsigned base_point(code_e code, int unsigned k);
    case (code)
      CODE_63_45:   return BASE_LINE_63[k%code_q(CODE_63_45)];
      CODE_255_191: return BASE_LINE_255[k%code_q(CODE_255_191)];
      default:      return BASE_LINE_1023[k%code_q(CODE_1023_813)];
    endcase
  endfunction

  // Ring slot of an offset from the head, modulo q + 1
  function automatic int unsigned bundle_slot(code_e code, int offset);
    int bundles;
    bundles = int'(code_bundles(code));
    return unsigned'(((offset % bundles) + bundles) % bundles);
  endfunction

  // Slot that lane l of a bit group reads for its tap k
  function automatic int unsigned tap_slot(code_e code, int unsigned lane, int unsigned k);
    return bundle_slot(code, int'(lane) - int'(base_point(code, k)));
  endfunction

  function automatic line_value_t line_value(logic sign, logic [MSG_MAG_WIDTH-1:0] magnitude);
    line_value_t value;
    value = line_value_t'({1'b0, magnitude});
    return sign ? -value : value;
  endfunction

  // sat(total - value, 511). The difference always fits the total's width, because a total
  // holds at most 31 values of 63.
  function automatic logic signed [SVN_WIDTH-1:0] super_value(total_t total, line_value_t value);
    total_t difference;
    difference = total - total_t'(value);
    if (difference > total_t'(SVN_MAX)) return SVN_MAX;
    if (difference < -total_t'(SVN_MAX)) return -SVN_MAX;
    return SVN_WIDTH'(difference);
  endfunction
endpackage

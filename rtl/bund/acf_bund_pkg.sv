// Types and slot arithmetic of the bundle accumulator
package acf_bund_pkg;
  import acf_pkg::*;
  import acf_code_tables_pkg::*;

  localparam int unsigned LINE_VALUE_WIDTH = MSG_MAG_WIDTH + 1;
  localparam int unsigned FULL_MOVE = LANE_COUNT;
  localparam int unsigned LAST_MOVE = PARTIAL_LANES;
  localparam logic signed [SVN_WIDTH-1:0] SVN_MAX = SVN_WIDTH'((1 << (SVN_WIDTH - 1)) - 1);

  typedef logic signed [BUNDLE_SUM_WIDTH-1:0] total_t;

  // Bundle numbers 0 to q, and sums of two of them
  localparam int unsigned BUNDLE_INDEX_WIDTH = $clog2(MAX_BUNDLES);
  localparam int unsigned BUNDLE_SUM_INDEX_WIDTH = BUNDLE_INDEX_WIDTH + 1;
  typedef logic signed [LINE_VALUE_WIDTH-1:0] line_value_t;

  // One line tap of a bit group as kept in the tap register: the message without its own sign
  // and own phi
  typedef struct packed {
    logic                       sign;
    logic [MSG_MAG_WIDTH-1:0]   min1;
    logic [MSG_MAG_WIDTH-1:0]   min2;
    logic [BIT_INDEX_WIDTH-1:0] min_index;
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

  // Slots 0 to q of the code
  function automatic logic [MAX_BUNDLES-1:0] bundle_mask(code_e code);
    return MAX_BUNDLES'((64'(1) << code_bundles(code)) - 1);
  endfunction

  // Line group i finds bundle b in slot (b + 15 + 16 i) mod (q + 1), since slot p holds bundle
  // (p + group_base_i) mod (q + 1) and n is a multiple of q + 1. The two offsets below are that
  // sum's start and step, folded per code so that no modulo is left on a signal.
  localparam int unsigned SMALL_FIRST_OFFSET = PARTIAL_LANES % code_bundles(CODE_63_45);
  localparam int unsigned MEDIUM_FIRST_OFFSET = PARTIAL_LANES % code_bundles(CODE_255_191);
  localparam int unsigned LARGE_FIRST_OFFSET = PARTIAL_LANES % code_bundles(CODE_1023_813);
  localparam int unsigned SMALL_STEP_OFFSET = FULL_MOVE % code_bundles(CODE_63_45);
  localparam int unsigned MEDIUM_STEP_OFFSET = FULL_MOVE % code_bundles(CODE_255_191);
  localparam int unsigned LARGE_STEP_OFFSET = FULL_MOVE % code_bundles(CODE_1023_813);

  function automatic logic [BUNDLE_INDEX_WIDTH-1:0] first_offset(code_e code);
    case (code)
      CODE_63_45:   return BUNDLE_INDEX_WIDTH'(SMALL_FIRST_OFFSET);
      CODE_255_191: return BUNDLE_INDEX_WIDTH'(MEDIUM_FIRST_OFFSET);
      default:      return BUNDLE_INDEX_WIDTH'(LARGE_FIRST_OFFSET);
    endcase
  endfunction

  function automatic logic [BUNDLE_INDEX_WIDTH-1:0] step_offset(code_e code);
    case (code)
      CODE_63_45:   return BUNDLE_INDEX_WIDTH'(SMALL_STEP_OFFSET);
      CODE_255_191: return BUNDLE_INDEX_WIDTH'(MEDIUM_STEP_OFFSET);
      default:      return BUNDLE_INDEX_WIDTH'(LARGE_STEP_OFFSET);
    endcase
  endfunction

  // (a + b) mod (q + 1), for a and b of at most q
  function automatic logic [BUNDLE_INDEX_WIDTH-1:0] bundle_add(
      logic [BUNDLE_INDEX_WIDTH-1:0] a, logic [BUNDLE_INDEX_WIDTH-1:0] b, code_e code);
    logic [BUNDLE_SUM_INDEX_WIDTH-1:0] sum;
    logic [BUNDLE_SUM_INDEX_WIDTH-1:0] bundles;
    sum = BUNDLE_SUM_INDEX_WIDTH'(a) + BUNDLE_SUM_INDEX_WIDTH'(b);
    bundles = BUNDLE_SUM_INDEX_WIDTH'(code_bundles(code));
    return BUNDLE_INDEX_WIDTH'(sum >= bundles ? sum - bundles : sum);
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

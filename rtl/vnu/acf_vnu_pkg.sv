// Types and arithmetic of the bit update
package acf_vnu_pkg;
  import acf_pkg::*;
  import acf_phi_tables_pkg::*;

  localparam int unsigned SCALE_SHIFT = $clog2(SCALE_ONE);
  localparam int unsigned SCALE_ROUND = SCALE_ONE / 2;

  localparam int unsigned TERM_WIDTH = MSG_MAG_WIDTH + 1;
  localparam int unsigned PARTIAL_COUNT = 8;
  localparam int unsigned PARTIAL_TERMS = MAX_Q / PARTIAL_COUNT;
  localparam int unsigned PARTIAL_WIDTH = TERM_WIDTH + $clog2(PARTIAL_TERMS);

  // Magnitudes below the sign bit, and their products by a factor in eighths plus the rounding
  localparam int unsigned SVN_MAG_WIDTH = SVN_WIDTH - 1;
  localparam int unsigned UPDATE_MAG_WIDTH = UPDATE_SUM_WIDTH - 1;
  localparam int unsigned UPDATE_PRODUCT_WIDTH = UPDATE_MAG_WIDTH + SCALE_WIDTH;

  // Table mode: an S of 128 or more gives t above 63 whatever own_phi and F are, so t is only
  // summed from S's low seven bits, signed, from -63 to 127 + 63. S - own_phi fits the magnitude
  // field of the term parts.
  localparam int unsigned PHI_NEAR_WIDTH = PHI_WIDTH + 1;
  localparam int unsigned PHI_ARGUMENT_WIDTH = PHI_NEAR_WIDTH + 2;
  typedef logic signed [PHI_ARGUMENT_WIDTH-1:0] phi_argument_t;

  typedef logic signed [PARTIAL_WIDTH-1:0] partial_t;
  typedef logic signed [UPDATE_SUM_WIDTH-1:0] update_t;
  typedef logic signed [LLR_WIDTH-1:0] llr_t;

  // A term as its sign and magnitude. The partial sums apply the sign, which keeps the negation
  // off the path through the product.
  typedef struct packed {
    logic                     negative;
    logic [MSG_MAG_WIDTH-1:0] magnitude;
  } term_t;

  // A term in two steps. The first, before the term register, takes the sign of the term, |sigma|
  // and the bound a it is held to. The second, after it, scales |sigma| by tau and takes the
  // minimum with the bound. tau comes with the group, so it only meets the product after a register
  // of its own in each lane.
  typedef struct packed {
    logic                     negative;
    logic [SVN_MAG_WIDTH-1:0] magnitude;
    logic [MSG_MAG_WIDTH-1:0] bound;
  } term_parts_t;

  function automatic term_parts_t term_parts(svar_t line, logic own_sign);
    term_parts_t parts;
    logic        negative;
    negative = line.super_value[SVN_WIDTH-1];
    parts.negative = line.sign ^ own_sign ^ negative;
    parts.magnitude = negative ? SVN_MAG_WIDTH'(-line.super_value) :
        line.super_value[SVN_MAG_WIDTH-1:0];
    parts.bound = line.at_minimum ? line.min2 : line.min1;
    return parts;
  endfunction

  // min(|sigma|, 63) straight from sigma, since the negation of the low six bits is enough
  // for every sigma from -62 up
  function automatic logic [MSG_MAG_WIDTH-1:0] capped_magnitude(
      logic signed [SVN_WIDTH-1:0] super_value);
    if (super_value > signed'(SVN_WIDTH'(MSG_MAG_MAX)) ||
        super_value < -signed'(SVN_WIDTH'(MSG_MAG_MAX - 1'b1))) begin
      return MSG_MAG_MAX;
    end
    return super_value < 0 ? -super_value[MSG_MAG_WIDTH-1:0] : super_value[MSG_MAG_WIDTH-1:0];
  endfunction

  // Table mode, term stage: S - own_phi beside min(|sigma|, 63), whose F waits for the product
  // stage because sigma arrives late. Lines from q up hold zero, which would give t = 63 - own_phi,
  // so they take 127 instead, which G maps to 0.
  function automatic term_parts_t table_term_parts(svar_t line, logic own_sign,
                                                   logic [PHI_WIDTH-1:0] own_phi, logic used);
    term_parts_t                       parts;
    logic          [PHI_SUM_WIDTH-1:0] phi_sum;
    phi_argument_t                     near;
    phi_sum = svar_phi_sum(line);
    near = phi_argument_t'(phi_sum[PHI_NEAR_WIDTH-1:0]) - phi_argument_t'(own_phi);
    if (!used || phi_sum[PHI_SUM_WIDTH-1:PHI_NEAR_WIDTH] != '0) begin
      near = phi_argument_t'({PHI_NEAR_WIDTH{1'b1}});
    end
    parts = term_parts(line, own_sign);
    parts.magnitude = SVN_MAG_WIDTH'(near);
    parts.bound = capped_magnitude(line.super_value);
    return parts;
  endfunction

  // Table mode, product stage: G(min(t, 63)) with t = S - own_phi + F(min(|sigma|, 63)) held at 0
  // from below. t falls below 0 only after an upset of the working state, which state parity
  // reports, and it must not wrap meanwhile.
  function automatic logic [MSG_MAG_WIDTH-1:0] table_magnitude(logic [SVN_MAG_WIDTH-1:0] near,
                                                               logic [MSG_MAG_WIDTH-1:0] capped);
    phi_argument_t                 argument;
    logic          [PHI_WIDTH-1:0] clamped;
    argument = phi_argument_t'(near) + phi_argument_t'(phi_forward(capped));
    if (argument < 0) clamped = '0;
    else if (argument > phi_argument_t'(PHI_MAX)) clamped = PHI_MAX;
    else clamped = argument[PHI_WIDTH-1:0];
    return phi_inverse(clamped);
  endfunction

  // Product of a magnitude and a factor in eighths, 1 to 8 as the profile check allows. Eight is
  // a shift, so the multiplier needs three rows instead of four.
  function automatic logic [UPDATE_PRODUCT_WIDTH-1:0] times_factor(
      logic [UPDATE_MAG_WIDTH-1:0] magnitude, logic [SCALE_WIDTH-1:0] factor8);
    logic [UPDATE_PRODUCT_WIDTH-1:0] wide;
    wide = UPDATE_PRODUCT_WIDTH'(magnitude);
    return factor8[SCALE_WIDTH-1] ? wide << SCALE_SHIFT :
        wide * UPDATE_PRODUCT_WIDTH'(factor8[SCALE_WIDTH-2:0]);
  endfunction

  // min(a, scale(|sigma|, tau)), or G(t) in table mode, with the sign of the term. The bound is at
  // most 63, so a scaled value past the message range needs no cap of its own. The compare takes
  // the product before its rounding add, since (p + 4) >> 3 < a holds exactly when p < 8 a - 4,
  // which is {a - 1, 3'b100} for a > 0. The algorithm only enters the last select, which keeps it
  // and the table lookups off the path through the product.
  function automatic term_t term(term_parts_t parts, logic [SCALE_WIDTH-1:0] tau8,
                                 logic table_mode);
    logic [UPDATE_PRODUCT_WIDTH-1:0] product;
    logic [UPDATE_PRODUCT_WIDTH-1:0] threshold;
    logic [       MSG_MAG_WIDTH-1:0] scaled;
    logic [       MSG_MAG_WIDTH-1:0] held;
    logic                            take_scaled;
    logic [       MSG_MAG_WIDTH-1:0] magnitude;
    product = times_factor(UPDATE_MAG_WIDTH'(parts.magnitude), tau8);
    threshold = {
      (UPDATE_PRODUCT_WIDTH - SCALE_SHIFT)'(parts.bound - 1'b1), SCALE_SHIFT'(SCALE_ROUND)
    };
    scaled = MSG_MAG_WIDTH'((product + UPDATE_PRODUCT_WIDTH'(SCALE_ROUND)) >> SCALE_SHIFT);
    held = table_mode ? table_magnitude(parts.magnitude, parts.bound) : parts.bound;
    take_scaled = !table_mode && parts.bound != '0 && product < threshold;
    magnitude = take_scaled ? scaled : held;
    return '{negative: parts.negative, magnitude: magnitude};
  endfunction

  function automatic partial_t signed_term(term_t value);
    return value.negative ? -partial_t'(value.magnitude) : partial_t'(value.magnitude);
  endfunction

  // Magnitude of the new working LLR, min(63, scale(|U|, lambda)), and the sign of U
  typedef struct packed {
    logic                     negative;
    logic [MSG_MAG_WIDTH-1:0] magnitude;
  } scaled_llr_t;

  function automatic scaled_llr_t scale_update(update_t update, logic [SCALE_WIDTH-1:0] lambda8);
    scaled_llr_t                            scaled_llr;
    logic        [    UPDATE_MAG_WIDTH-1:0] ones;
    logic        [UPDATE_PRODUCT_WIDTH-1:0] product;
    logic        [UPDATE_PRODUCT_WIDTH-1:0] scaled;
    scaled_llr.negative = update[UPDATE_SUM_WIDTH-1];
    ones = scaled_llr.negative ? ~update[UPDATE_MAG_WIDTH-1:0] : update[UPDATE_MAG_WIDTH-1:0];
    product = times_factor(ones, lambda8) + (scaled_llr.negative ? UPDATE_PRODUCT_WIDTH'(lambda8) :
                                             '0) + UPDATE_PRODUCT_WIDTH'(SCALE_ROUND);
    scaled = product >> SCALE_SHIFT;
    scaled_llr.magnitude = scaled > UPDATE_PRODUCT_WIDTH'(MSG_MAG_MAX) ?
        MSG_MAG_MAX : MSG_MAG_WIDTH'(scaled);
    return scaled_llr;
  endfunction

  function automatic llr_t signed_llr(scaled_llr_t scaled_llr);
    return scaled_llr.negative ? -llr_t'({1'b0, scaled_llr.magnitude}) :
        llr_t'({1'b0, scaled_llr.magnitude});
  endfunction

  // The hard decision is the sign of the new LLR, so a negative U that scales to zero reads as 0
  function automatic logic hard_decision(scaled_llr_t scaled_llr);
    return scaled_llr.negative && scaled_llr.magnitude != '0;
  endfunction
endpackage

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

  // S - own_phi + F, signed, over its whole range of -63 to 2047 + 63
  localparam int unsigned PHI_ARGUMENT_WIDTH = PHI_SUM_WIDTH + 2;

  typedef logic signed [TERM_WIDTH-1:0] term_t;
  typedef logic signed [PARTIAL_WIDTH-1:0] partial_t;
  typedef logic signed [UPDATE_SUM_WIDTH-1:0] update_t;
  typedef logic signed [LLR_WIDTH-1:0] llr_t;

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

  // Table mode: t = S - own_phi + F(min(|sigma|, 63)), held to 0..63. t falls below 0 only after
  // an upset of the working state, which state parity reports, and it must not wrap meanwhile.
  function automatic logic [PHI_WIDTH-1:0] phi_argument(logic [PHI_SUM_WIDTH-1:0] phi_sum,
                                                        logic [PHI_WIDTH-1:0] own_phi,
                                                        logic [SVN_MAG_WIDTH-1:0] magnitude);
    logic        [     MSG_MAG_WIDTH-1:0] capped;
    logic signed [PHI_ARGUMENT_WIDTH-1:0] argument;
    capped = magnitude > SVN_MAG_WIDTH'(MSG_MAG_MAX) ? MSG_MAG_MAX : MSG_MAG_WIDTH'(magnitude);
    argument = signed'(PHI_ARGUMENT_WIDTH'(phi_sum)) - signed'(PHI_ARGUMENT_WIDTH'(own_phi)) +
        signed'(PHI_ARGUMENT_WIDTH'(phi_forward(capped)));
    if (argument < 0) return '0;
    if (argument > signed'(PHI_ARGUMENT_WIDTH'(PHI_MAX))) return PHI_MAX;
    return argument[PHI_WIDTH-1:0];
  endfunction

  // Lines from q up hold zero, which would give t = 63 - own_phi. They get t = 63 instead, which G
  // maps to 0.
  function automatic term_parts_t table_term_parts(svar_t line, logic own_sign,
                                                   logic [PHI_WIDTH-1:0] own_phi, logic used);
    term_parts_t parts;
    parts = term_parts(line, own_sign);
    parts.bound = used ? phi_argument(svar_phi_sum(line), own_phi, parts.magnitude) : PHI_MAX;
    return parts;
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

  // min(a, scale(|sigma|, tau)), signed, or G(t) in table mode. The bound is at most 63, so a
  // scaled value past the message range needs no cap of its own. The compare takes the product
  // before its rounding add, since (p + 4) >> 3 < a holds exactly when p < 8 a - 4, which is
  // {a - 1, 3'b100} for a > 0. The algorithm only enters the last select, which keeps it and the
  // lookup of G off the path through the product.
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
    held = table_mode ? phi_inverse(parts.bound) : parts.bound;
    take_scaled = !table_mode && parts.bound != '0 && product < threshold;
    magnitude = take_scaled ? scaled : held;
    return parts.negative ? -term_t'({1'b0, magnitude}) : term_t'({1'b0, magnitude});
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

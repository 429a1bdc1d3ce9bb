// Bit update of one lane: q term parts, the q terms (scaled by tau, or G(t) in table mode), eight
// partial sums of four, the channel term, then lambda. tau8, the algorithm and lambda8 come with
// the group in the stage before the one that uses them, and each lane keeps its own copy, which
// cuts their fan-out and keeps them off the paths from the unit's inputs.
module acf_vnu_lane
  import acf_pkg::*;
  import acf_vnu_pkg::*;
(
    input  logic                             clk,
    input  logic                             term_load,
    input  logic                             product_load,
    input  logic                             partial_load,
    input  logic                             update_load,
    input  logic                             scale_load,
    input  algorithm_e                       algorithm,
    input  logic        [   SCALE_WIDTH-1:0] tau8,
    input  logic        [   SCALE_WIDTH-1:0] lambda8,
    input  logic                             own_sign,
    input  logic        [     PHI_WIDTH-1:0] own_phi,
    input  logic        [         MAX_Q-1:0] line_used,
    input  svar_t       [         MAX_Q-1:0] svar,
    input  logic signed [CHAN_LLR_WIDTH-1:0] chan_llr,
    output scaled_llr_t                      scaled_llr
);

  // Local copies of the factors, one of tau for each partial sum, since tau meets a multiplier
  // in every term. The keep stops synthesis from joining the copies.
  (* keep *)
  logic [PARTIAL_COUNT-1:0][SCALE_WIDTH-1:0] tau8_q;
  (* keep *)
  logic                                      table_q;
  (* keep *)
  logic [  SCALE_WIDTH-1:0]                  lambda8_q;

  always_ff @(posedge clk) begin
    if (term_load) begin
      tau8_q  <= {PARTIAL_COUNT{tau8}};
      table_q <= algorithm == ALGORITHM_TABLE;
    end
    if (update_load) lambda8_q <= lambda8;
  end

  // Term parts
  term_parts_t [MAX_Q-1:0] parts_q;
  logic signed [CHAN_LLR_WIDTH-1:0] chan_term_q;

  always_ff @(posedge clk) begin
    if (term_load) begin
      for (int unsigned k = 0; k < MAX_Q; k++) begin
        parts_q[k] <= algorithm == ALGORITHM_TABLE ? table_term_parts(
            svar[k], own_sign, own_phi, line_used[k]) : term_parts(svar[k], own_sign);
      end
      chan_term_q <= chan_llr;
    end
  end

  // Terms. They get a register of their own because a product and a sum of four behind it do
  // not fit in one cycle.
  term_t [MAX_Q-1:0] terms;
  term_t [MAX_Q-1:0] terms_q;
  logic signed [CHAN_LLR_WIDTH-1:0] chan_product_q;

  for (genvar k = 0; k < MAX_Q; k++) begin : g_term
    assign terms[k] = term(parts_q[k], tau8_q[k/PARTIAL_TERMS], table_q);
  end

  always_ff @(posedge clk) begin
    if (product_load) begin
      terms_q        <= terms;
      chan_product_q <= chan_term_q;
    end
  end

  // Partial sums
  partial_t [PARTIAL_COUNT-1:0] partial;
  partial_t [PARTIAL_COUNT-1:0] partial_q;
  logic signed [CHAN_LLR_WIDTH-1:0] chan_partial_q;

  always_comb begin
    partial = '0;
    for (int unsigned part = 0; part < PARTIAL_COUNT; part++) begin
      for (int unsigned k = 0; k < PARTIAL_TERMS; k++) begin
        partial[part] += signed_term(terms_q[part*PARTIAL_TERMS+k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (partial_load) begin
      partial_q      <= partial;
      chan_partial_q <= chan_product_q;
    end
  end

  // U = 4 c + the terms. It never exceeds 60 + 32 x 63 = 2076, so the saturation at 4095
  // cannot act and is left out.
  update_t sum;
  update_t update_q;

  always_comb begin
    sum = update_t'(chan_partial_q) <<< LLR_FRAC_BITS;
    for (int unsigned part = 0; part < PARTIAL_COUNT; part++) begin
      sum += update_t'(partial_q[part]);
    end
  end

  always_ff @(posedge clk) begin
    if (update_load) begin
      update_q <= sum;
    end
  end

  // Lambda and the cap at 63
  always_ff @(posedge clk) begin
    if (scale_load) begin
      scaled_llr <= scale_update(update_q, lambda8_q);
    end
  end

endmodule

// Bit update of one lane: the parts of q terms, four partial sums of eight, then the channel term
module acf_vnu_lane
  import acf_pkg::*;
  import acf_vnu_pkg::*;
(
    input  logic                             clk,
    input  logic                             term_load,
    input  logic                             partial_load,
    input  logic                             update_load,
    input  logic        [   SCALE_WIDTH-1:0] tau8,
    input  logic                             own_sign,
    input  svar_t       [         MAX_Q-1:0] svar,
    input  logic signed [CHAN_LLR_WIDTH-1:0] chan_llr,
    output update_t                          update
);

  // Local copy of tau. The slot fields hold from start to done and the first group arrives
  // BUND_LATENCY cycles after start, so the copy is in time, and it keeps the wide fan-out of
  // tau inside the lane.
  logic [SCALE_WIDTH-1:0] tau8_q;

  always_ff @(posedge clk) begin
    tau8_q <= tau8;
  end

  // Term parts
  term_parts_t [MAX_Q-1:0] parts_q;
  logic signed [CHAN_LLR_WIDTH-1:0] chan_term_q;

  always_ff @(posedge clk) begin
    if (term_load) begin
      for (int unsigned k = 0; k < MAX_Q; k++) begin
        parts_q[k] <= term_parts(svar[k], own_sign, tau8_q);
      end
      chan_term_q <= chan_llr;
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
        partial[part] += partial_t'(term(parts_q[part*PARTIAL_TERMS+k]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (partial_load) begin
      partial_q      <= partial;
      chan_partial_q <= chan_term_q;
    end
  end

  // U = 4 c + the terms. It never exceeds 60 + 32 x 63 = 2076, so the saturation at 4095
  // cannot act and is left out.
  update_t sum;

  always_comb begin
    sum = update_t'(chan_partial_q) <<< LLR_FRAC_BITS;
    for (int unsigned part = 0; part < PARTIAL_COUNT; part++) begin
      sum += update_t'(partial_q[part]);
    end
  end

  always_ff @(posedge clk) begin
    if (update_load) begin
      update <= sum;
    end
  end

endmodule

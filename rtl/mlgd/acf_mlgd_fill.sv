// Fill register: aligned words shift in until the codeword sits with X^0 at position 0. The pad
// position of degree n drops off the top.
// The first word of a job clears every older position, because a shorter job would otherwise
// leave stale bits of the previous one above its own top degree.
module acf_mlgd_fill
  import acf_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    output logic                        in_ready,
    input  logic       [WORD_WIDTH-1:0] in_data,
    input  logic                        in_first,
    input  logic                        in_last,
    input  word_meta_t                  in_meta,
    input  logic                        take,
    output logic                        full,
    output word_meta_t                  meta,
    output logic       [     MAX_N-1:0] bits
);

  logic                  accept;
  logic [WORD_WIDTH-1:0] by_degree;

  assign in_ready = rst_n && (!full || take);
  assign accept   = in_valid && in_ready;

  // Aligned bit i is degree 31 - i within its word
  always_comb begin
    for (int unsigned i = 0; i < WORD_WIDTH; i++) begin
      by_degree[WORD_WIDTH-1-i] = in_data[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full <= 1'b0;
      meta <= '0;
    end else begin
      if (accept && in_last) begin
        full <= 1'b1;
      end else if (take) begin
        full <= 1'b0;
      end
      if (accept) begin
        meta <= in_meta;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      if (in_first) begin
        bits <= {{(MAX_N - WORD_WIDTH) {1'b0}}, by_degree};
      end else begin
        bits <= {bits[MAX_N-WORD_WIDTH-1:0], by_degree};
      end
    end
  end

endmodule

// Number of ones, as a balanced adder tree
module acf_mlgd_popcount #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned COUNT_WIDTH = $clog2(WIDTH + 1)
) (
    input  logic [      WIDTH-1:0] bits,
    output logic [COUNT_WIDTH-1:0] count
);

  if (WIDTH == 1) begin : g_leaf
    assign count = bits;
  end else begin : g_split
    localparam int unsigned LOW_WIDTH = WIDTH / 2;
    localparam int unsigned HIGH_WIDTH = WIDTH - LOW_WIDTH;
    localparam int unsigned LOW_COUNT_WIDTH = $clog2(LOW_WIDTH + 1);
    localparam int unsigned HIGH_COUNT_WIDTH = $clog2(HIGH_WIDTH + 1);

    logic [ LOW_COUNT_WIDTH-1:0] low_count;
    logic [HIGH_COUNT_WIDTH-1:0] high_count;

    acf_mlgd_popcount #(
        .WIDTH(LOW_WIDTH)
    ) u_low (
        .bits (bits[LOW_WIDTH-1:0]),
        .count(low_count)
    );

    acf_mlgd_popcount #(
        .WIDTH(HIGH_WIDTH)
    ) u_high (
        .bits (bits[WIDTH-1:LOW_WIDTH]),
        .count(high_count)
    );

    assign count = COUNT_WIDTH'(low_count) + COUNT_WIDTH'(high_count);
  end

endmodule

// AXI4-Stream sink with random backpressure
module acf_tb_axis_sink (
    input  logic clk,
    input  logic rst_n,
    input  int   stall_percent,
    output logic tready
);

  initial tready = 1'b0;

  always @(posedge clk) tready <= rst_n && $urandom_range(99) >= stall_percent;

endmodule

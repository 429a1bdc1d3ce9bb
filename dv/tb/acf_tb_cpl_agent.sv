// Completion agent: random cpl_ready, or held and released by the sequencer
module acf_tb_cpl_agent (
    input  logic clk,
    input  logic rst_n,
    input  int   stall_percent,
    input  logic hold,
    input  logic force_ready,
    output logic cpl_ready
);

  logic random_ready;

  initial random_ready = 1'b0;

  always @(posedge clk) random_ready <= rst_n && $urandom_range(99) >= stall_percent;

  assign cpl_ready = hold ? force_ready : random_ready;

endmodule

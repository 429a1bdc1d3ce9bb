// Clock and reset generator
module acf_tb_clock #(
    parameter int HALF_PERIOD = 5
) (
    output logic clk,
    output logic rst_n
);

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  initial rst_n = 1'b0;

  // Reset changes one time step after a rising edge, so it is sampled from the next one
  task automatic begin_reset();
    #1;
    rst_n = 1'b0;
  endtask

  task automatic end_reset();
    #1;
    rst_n = 1'b1;
  endtask

endmodule

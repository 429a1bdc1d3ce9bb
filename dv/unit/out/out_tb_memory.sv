// Read port of a staging or read-buffer memory, answering as the SRAM wrapper does
module out_tb_memory
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    acf_sram_rd_if.memory port
);

  logic [WORD_WIDTH-1:0] contents[FLIGHT_COUNT * MAX_WORDS];
  logic [SRAM_READ_LATENCY-1:0] read_valid;
  logic [SRAM_READ_LATENCY-1:0][WORD_WIDTH-1:0] read_data;

  assign port.gnt = rst_n;
  assign port.rvalid = read_valid[SRAM_READ_LATENCY-1];
  assign port.rdata = read_data[SRAM_READ_LATENCY-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= '0;
    end else begin
      read_valid <= {read_valid[SRAM_READ_LATENCY-2:0], port.req && port.gnt};
    end
    read_data <= {read_data[SRAM_READ_LATENCY-2:0], contents[port.addr]};
  end

endmodule

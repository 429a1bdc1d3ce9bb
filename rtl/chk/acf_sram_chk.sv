// Assertions for acf_sram_2p
module acf_sram_chk (
    input logic clk,
    input logic rst_n,
    input logic wr_en,
    input logic rd_en
);

  // Known enables on every wrapper, including one that nothing should drive
  a_enables_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({wr_en, rd_en}))
  else $error("SRAM wrapper %m: port enable unknown");

endmodule

bind acf_sram_2p acf_sram_chk u_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .wr_en(wr_en),
    .rd_en(rd_en)
);

// Two-port SRAM wrapper: port A writes, port B reads, read data registered after the macro.
// A request in cycle c returns its word in cycle c + 2 with rd_valid. Words wider than one
// macro are spread over macros side by side, and DEPTH may not exceed one macro's depth.
module acf_sram_2p #(
    parameter  int unsigned DEPTH      = 256,
    parameter  int unsigned WIDTH      = 32,
    localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic                  wr_en,
    input logic [ADDR_WIDTH-1:0] wr_addr,
    input logic [     WIDTH-1:0] wr_data,

    input  logic                  rd_en,
    input  logic [ADDR_WIDTH-1:0] rd_addr,
    output logic                  rd_valid,
    output logic [     WIDTH-1:0] rd_data
);

  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_ADDR_WIDTH = 8;
  localparam int unsigned MACRO_WIDTH = 32;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

  if (DEPTH > MACRO_DEPTH || DEPTH < 2) begin : g_bad_depth
    $error("acf_sram_2p: DEPTH %0d is outside 2 to %0d", DEPTH, MACRO_DEPTH);
  end

  // Macro pins
  logic [MACRO_ADDR_WIDTH-1:0] macro_wr_addr;
  logic [MACRO_ADDR_WIDTH-1:0] macro_rd_addr;
  logic [    PADDED_WIDTH-1:0] macro_wr_data;
  logic [    PADDED_WIDTH-1:0] macro_rd_data;

  always_comb begin
    macro_wr_addr = '0;
    macro_rd_addr = '0;
    macro_wr_addr[ADDR_WIDTH-1:0] = wr_addr;
    macro_rd_addr[ADDR_WIDTH-1:0] = rd_addr;
    macro_wr_data = '0;
    macro_wr_data[WIDTH-1:0] = wr_data;
  end

  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    logic [MACRO_WIDTH-1:0] unused_a_dout;

    RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (wr_en),
        .A_WEN      (wr_en),
        .A_REN      (1'b0),
        .A_ADDR     (macro_wr_addr),
        .A_DIN      (macro_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
        .A_DLY      (1'b1),
        .A_DOUT     (unused_a_dout),
        .A_BM       ({MACRO_WIDTH{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (clk),
        .B_MEN      (rd_en),
        .B_WEN      (1'b0),
        .B_REN      (rd_en),
        .B_ADDR     (macro_rd_addr),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (macro_rd_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
        .B_BM       ({MACRO_WIDTH{1'b1}}),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end

  // Output register
  logic rd_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_pending <= 1'b0;
      rd_valid   <= 1'b0;
    end else begin
      rd_pending <= rd_en;
      rd_valid   <= rd_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_pending) rd_data <= macro_rd_data[WIDTH-1:0];
  end

endmodule

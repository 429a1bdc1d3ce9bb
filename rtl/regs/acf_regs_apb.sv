// APB4 slave port of the register file
module acf_regs_apb
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic [APB_ADDR_WIDTH-1:0] paddr,
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [    WORD_WIDTH-1:0] pwdata,
    input  logic [    STRB_WIDTH-1:0] pstrb,
    output logic                      pready,
    output logic [    WORD_WIDTH-1:0] prdata,
    output logic                      pslverr,

    // Request and answer of a local register
    output logic                      local_access,
    output logic [APB_ADDR_WIDTH-1:0] request_addr,
    output logic                      request_write,
    output logic [    WORD_WIDTH-1:0] request_wdata,
    output logic [    STRB_WIDTH-1:0] request_strb,
    input  logic [    WORD_WIDTH-1:0] local_rdata,
    input  logic                      local_error,

    // Registers held by the output unit
    output logic                  stat_req,
    input  logic [WORD_WIDTH-1:0] stat_rdata,
    input  logic                  stat_error
);

  localparam int unsigned OUT_RANGE_LSB = $clog2(REG_OUT_BASE);

  logic transfer;
  logic access;
  logic forwarded;
  logic stat_wait_q;

  // We take the request in every cycle. APB holds address, data and strobes stable from the
  // setup phase on, so in an access phase these registers already hold it, and only PSEL and
  // PENABLE reach the register file straight from the pins.
  always_ff @(posedge clk) begin
    request_addr  <= paddr;
    request_write <= pwrite;
    request_wdata <= pwdata;
    request_strb  <= pstrb;
  end

  // Access phase. The local access leaves out rst_n, because every register it updates has a
  // reset branch that overrides it, and the reset net arrives late after its buffer tree. The
  // answer and the request to the output unit keep rst_n, so no transfer completes in reset.
  assign transfer = psel && penable;
  assign access = rst_n && transfer;
  assign forwarded = request_addr[APB_ADDR_WIDTH-1:OUT_RANGE_LSB] ==
      REG_OUT_BASE[APB_ADDR_WIDTH-1:OUT_RANGE_LSB];
  assign local_access = transfer && !forwarded;

  // One wait state for the output unit
  assign stat_req = access && forwarded && !stat_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_wait_q <= 1'b0;
    end else begin
      stat_wait_q <= stat_req;
    end
  end

  // Answer
  assign pready  = access && (!forwarded || stat_wait_q);
  assign prdata  = stat_wait_q ? stat_rdata : local_rdata;
  assign pslverr = pready && (stat_wait_q ? stat_error : local_error);

endmodule

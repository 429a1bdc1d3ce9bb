// SRAM read port: data SRAM_READ_LATENCY cycles after a granted request
interface acf_sram_rd_if #(
    parameter int unsigned ADDR_WIDTH = acf_pkg::SRAM_ADDR_WIDTH,
    parameter int unsigned DATA_WIDTH = acf_pkg::WORD_WIDTH
);
  logic                  req;
  logic                  gnt;
  logic [ADDR_WIDTH-1:0] addr;
  logic                  rvalid;
  logic [DATA_WIDTH-1:0] rdata;

  modport reader(output req, input gnt, output addr, input rvalid, input rdata);
  modport memory(input req, output gnt, input addr, output rvalid, output rdata);
endinterface

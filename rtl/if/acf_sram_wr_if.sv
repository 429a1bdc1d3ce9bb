// SRAM write port, one full word per cycle
interface acf_sram_wr_if #(
    parameter int unsigned ADDR_WIDTH = acf_pkg::SRAM_ADDR_WIDTH,
    parameter int unsigned DATA_WIDTH = acf_pkg::WORD_WIDTH
);
  logic                  valid;
  logic [ADDR_WIDTH-1:0] addr;
  logic [DATA_WIDTH-1:0] data;

  modport writer(output valid, output addr, output data);
  modport memory(input valid, input addr, input data);
endinterface

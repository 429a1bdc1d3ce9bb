// Abort by tag, one-cycle pulse from the register file
interface acf_abort_if;
  import acf_pkg::*;

  logic                 valid;
  logic [TAG_WIDTH-1:0] tag;

  modport source(output valid, output tag);
  modport sink(input valid, input tag);
endinterface

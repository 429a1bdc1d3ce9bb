// State parity injection, a one-cycle pulse from the register file to the stores of both contexts
interface acf_inject_if;
  import acf_pkg::*;

  logic                     valid;
  logic                     at_once;
  logic [CONTEXT_WIDTH-1:0] context_id;
  store_e                   store;
  logic [    POS_WIDTH-1:0] index;

  modport source(output valid, output at_once, output context_id, output store, output index);
  modport sink(input valid, input at_once, input context_id, input store, input index);
endinterface

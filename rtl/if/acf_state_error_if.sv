// Counted state parity errors, from job tracking to the counters and the interrupt
interface acf_state_error_if;
  import acf_pkg::*;

  logic                     valid;
  logic [    TAG_WIDTH-1:0] tag;
  logic [   SLOT_WIDTH-1:0] slot;
  logic [CONTEXT_WIDTH-1:0] context_id;
  store_e                   store;
  logic                     bit_phase;

  modport jobq(
      output valid,
      output tag,
      output slot,
      output context_id,
      output store,
      output bit_phase
  );

  modport out(
      input valid,
      input tag,
      input slot,
      input context_id,
      input store,
      input bit_phase
  );
endinterface

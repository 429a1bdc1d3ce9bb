// State parity errors found by one checking unit, at most one report a cycle
interface acf_parity_if;
  import acf_pkg::*;

  logic                       valid;
  logic [  CONTEXT_WIDTH-1:0] context_id;
  logic [JOB_INDEX_WIDTH-1:0] job;
  logic [  ATTEMPT_WIDTH-1:0] attempt;
  store_e                     store;
  logic                       bit_phase;

  modport source(
      output valid,
      output context_id,
      output job,
      output attempt,
      output store,
      output bit_phase
  );

  modport sink(
      input valid,
      input context_id,
      input job,
      input attempt,
      input store,
      input bit_phase
  );
endinterface

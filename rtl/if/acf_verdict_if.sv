// End of a decoder or encoder run for one job. The hard path and the encoder have one attempt only.
interface acf_verdict_if;
  import acf_pkg::*;

  logic                       valid;
  logic [JOB_INDEX_WIDTH-1:0] job;
  logic [  ATTEMPT_WIDTH-1:0] attempt;
  logic                       zero;
  logic [BIT_COUNT_WIDTH-1:0] corrected;
  logic [BIT_COUNT_WIDTH-1:0] up;

  modport source(
      output valid,
      output job,
      output attempt,
      output zero,
      output corrected,
      output up
  );

  modport sink(
      input valid,
      input job,
      input attempt,
      input zero,
      input corrected,
      input up
  );
endinterface

// End of a decoder or encoder run for one job
interface acf_verdict_if;
  import acf_pkg::*;

  logic                       valid;
  logic [JOB_INDEX_WIDTH-1:0] job;
  logic                       zero;
  logic [BIT_COUNT_WIDTH-1:0] corrected;

  modport source(output valid, output job, output zero, output corrected);
  modport sink(input valid, input job, input zero, input corrected);
endinterface

// Load requests from the soft scheduler to the soft loader, which fills the shared channel ring
interface acf_load_if;
  import acf_pkg::*;

  logic                                            valid;
  logic                                            ready;
  logic  [JOB_INDEX_WIDTH-1:0]                     job;
  logic  [  ATTEMPT_WIDTH-1:0]                     attempt;
  code_e                                           code;
  logic  [      POS_WIDTH-1:0]                     shortening;
  logic                                            three_reads;
  logic  [   MAP1_ENTRIES-1:0][CHAN_LLR_WIDTH-1:0] map1;
  logic  [   MAP3_ENTRIES-1:0][CHAN_LLR_WIDTH-1:0] map3;

  modport scheduler(
      output valid,
      input ready,
      output job,
      output attempt,
      output code,
      output shortening,
      output three_reads,
      output map1,
      output map3
  );

  modport loader(
      input valid,
      output ready,
      input job,
      input attempt,
      input code,
      input shortening,
      input three_reads,
      input map1,
      input map3
  );
endinterface

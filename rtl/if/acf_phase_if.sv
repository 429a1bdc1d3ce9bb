// Phases of one unit of the iterative path (the line unit or the bit unit), from the soft
// scheduler's launcher to the ring controller. The top level has one instance per unit.
interface acf_phase_if;
  import acf_pkg::*;

  // Phase start, a one-cycle pulse. The fields are valid in the start cycle only.
  logic                        start;
  logic  [  CONTEXT_WIDTH-1:0] context_id;
  logic  [JOB_INDEX_WIDTH-1:0] job;
  logic  [  ATTEMPT_WIDTH-1:0] attempt;
  logic                        from_channel;
  code_e                       code;
  logic  [      POS_WIDTH-1:0] shortening;
  algorithm_e                  algorithm;
  logic  [    SCALE_WIDTH-1:0] tau8;
  logic  [    SCALE_WIDTH-1:0] lambda8;

  // Group issue: issuing while a phase's groups go out, one a cycle from the cycle after start,
  // issue_next_last in the cycle before its last group and issue_last with that group. A start
  // is taken while issuing is low or issue_last is high.
  logic                        issuing;
  logic                        issue_next_last;
  logic                        issue_last;

  // Every group of the phase on done_context written back, one cycle after the last returns
  logic                        done;
  logic  [  CONTEXT_WIDTH-1:0] done_context;

  modport scheduler(
      output start,
      output context_id,
      output job,
      output attempt,
      output from_channel,
      output code,
      output shortening,
      output algorithm,
      output tau8,
      output lambda8,
      input issuing,
      input issue_next_last,
      input issue_last,
      input done,
      input done_context
  );

  modport ring(
      input start,
      input context_id,
      input job,
      input attempt,
      input from_channel,
      input code,
      input shortening,
      input algorithm,
      input tau8,
      input lambda8,
      output issuing,
      output issue_next_last,
      output issue_last,
      output done,
      output done_context
  );

  modport monitor(
      input start,
      input context_id,
      input job,
      input attempt,
      input from_channel,
      input code,
      input shortening,
      input algorithm,
      input tau8,
      input lambda8,
      input issuing,
      input issue_next_last,
      input issue_last,
      input done,
      input done_context
  );
endinterface

// Phase slots of the iterative path, from the soft scheduler to the ring controller and the lanes
interface acf_phase_if;
  import acf_pkg::*;

  // Slot start, and the fields that hold from start until done
  logic                        start;
  logic                        line_active;
  logic  [  CONTEXT_WIDTH-1:0] line_context;
  logic  [JOB_INDEX_WIDTH-1:0] line_job;
  logic  [  ATTEMPT_WIDTH-1:0] line_attempt;
  logic                        line_first;
  code_e                       line_code;
  logic  [    SCALE_WIDTH-1:0] line_tau8;
  logic                        bit_active;
  logic  [  CONTEXT_WIDTH-1:0] bit_context;
  logic  [JOB_INDEX_WIDTH-1:0] bit_job;
  logic  [  ATTEMPT_WIDTH-1:0] bit_attempt;
  code_e                       bit_code;
  logic  [      POS_WIDTH-1:0] bit_shortening;
  logic  [    SCALE_WIDTH-1:0] bit_tau8;
  logic  [    SCALE_WIDTH-1:0] bit_lambda8;

  // Every group of the slot issued and written back
  logic                        done;

  modport scheduler(
      output start,
      output line_active,
      output line_context,
      output line_job,
      output line_attempt,
      output line_first,
      output line_code,
      output line_tau8,
      output bit_active,
      output bit_context,
      output bit_job,
      output bit_attempt,
      output bit_code,
      output bit_shortening,
      output bit_tau8,
      output bit_lambda8,
      input done
  );

  modport ring(
      input start,
      input line_active,
      input line_context,
      input line_job,
      input line_attempt,
      input line_first,
      input line_code,
      input line_tau8,
      input bit_active,
      input bit_context,
      input bit_job,
      input bit_attempt,
      input bit_code,
      input bit_shortening,
      input bit_tau8,
      input bit_lambda8,
      output done
  );

  modport lanes(
      input start,
      input line_active,
      input line_context,
      input line_job,
      input line_attempt,
      input line_first,
      input line_code,
      input line_tau8,
      input bit_active,
      input bit_context,
      input bit_job,
      input bit_attempt,
      input bit_code,
      input bit_shortening,
      input bit_tau8,
      input bit_lambda8,
      input done
  );
endinterface

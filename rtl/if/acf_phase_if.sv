// Phase control of the iterative path, from the soft scheduler
interface acf_phase_if;
  import acf_pkg::*;

  // Line phase on one context, bit phase on the other
  logic                      start;
  logic                      line_active;
  logic  [CONTEXT_WIDTH-1:0] line_context;
  logic                      line_first;
  logic                      bit_active;
  logic  [CONTEXT_WIDTH-1:0] bit_context;
  logic                      bit_first;
  code_e                     line_code;
  code_e                     bit_code;
  logic  [    POS_WIDTH-1:0] bit_shortening;
  logic  [  SCALE_WIDTH-1:0] tau8;
  logic  [  SCALE_WIDTH-1:0] lambda8;
  logic                      line_done;
  logic                      bit_done;

  modport scheduler(
      output start,
      output line_active,
      output line_context,
      output line_first,
      output bit_active,
      output bit_context,
      output bit_first,
      output line_code,
      output bit_code,
      output bit_shortening,
      output tau8,
      output lambda8,
      input line_done,
      input bit_done
  );

  modport datapath(
      input start,
      input line_active,
      input line_context,
      input line_first,
      input bit_active,
      input bit_context,
      input bit_first,
      input line_code,
      input bit_code,
      input bit_shortening,
      input tau8,
      input lambda8,
      output line_done,
      output bit_done
  );
endinterface

// Phase slots of the iterative path
//
// While no slot runs we pick the next one: a line phase for a context whose job wants one and a
// bit phase for the other context, or either alone. The slot fields are registered at the pick
// and held until the ring controller reports the slot done, and the next pick comes in the cycle
// after that. We hold the pick while a bit phase waits for the verdict of its job's previous
// bit phase, because that verdict is only a few cycles away and starting the line phase alone
// would break the pairing of the two contexts.
module acf_jobq_slots
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Candidates, per context
    input logic  [CONTEXT_COUNT-1:0]                      line_ready,
    input logic  [CONTEXT_COUNT-1:0]                      bit_ready,
    input logic  [CONTEXT_COUNT-1:0]                      bit_wait,
    input logic  [CONTEXT_COUNT-1:0]                      context_first,
    input logic  [CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] context_job,
    input logic  [CONTEXT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] context_attempt,
    input code_e [CONTEXT_COUNT-1:0]                      context_code,
    input logic  [CONTEXT_COUNT-1:0][      POS_WIDTH-1:0] context_shortening,
    input logic  [CONTEXT_COUNT-1:0][    SCALE_WIDTH-1:0] context_tau8,
    input logic  [CONTEXT_COUNT-1:0][    SCALE_WIDTH-1:0] context_lambda8,

    // Pick, and the end of the running slot
    output logic                     launch,
    output logic                     launch_line,
    output logic [CONTEXT_WIDTH-1:0] launch_line_context,
    output logic                     launch_bit,
    output logic [CONTEXT_WIDTH-1:0] launch_bit_context,
    output logic                     slot_active,
    output logic                     slot_end,

    // Ring controller and lanes
    output logic                        phase_start,
    output logic                        phase_line_active,
    output logic  [  CONTEXT_WIDTH-1:0] phase_line_context,
    output logic  [JOB_INDEX_WIDTH-1:0] phase_line_job,
    output logic  [  ATTEMPT_WIDTH-1:0] phase_line_attempt,
    output logic                        phase_line_first,
    output code_e                       phase_line_code,
    output logic  [    SCALE_WIDTH-1:0] phase_line_tau8,
    output logic                        phase_bit_active,
    output logic  [  CONTEXT_WIDTH-1:0] phase_bit_context,
    output logic  [JOB_INDEX_WIDTH-1:0] phase_bit_job,
    output logic  [  ATTEMPT_WIDTH-1:0] phase_bit_attempt,
    output code_e                       phase_bit_code,
    output logic  [      POS_WIDTH-1:0] phase_bit_shortening,
    output logic  [    SCALE_WIDTH-1:0] phase_bit_tau8,
    output logic  [    SCALE_WIDTH-1:0] phase_bit_lambda8,
    input  logic                        phase_done
);

  logic line_last;

  // Pick: two line candidates take turns
  always_comb begin
    launch_line = |line_ready;
    if (line_ready == '1) begin
      launch_line_context = !line_last;
    end else begin
      launch_line_context = line_ready[1];
    end
    launch_bit = |bit_ready;
    launch_bit_context = bit_ready[1];
    launch = !slot_active && bit_wait == '0 && (launch_line || launch_bit);
  end

  assign slot_end = slot_active && phase_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_active <= 1'b0;
      phase_start <= 1'b0;
      line_last <= 1'b1;
      phase_line_active <= 1'b0;
      phase_bit_active <= 1'b0;
    end else begin
      phase_start <= launch;
      if (launch) begin
        slot_active <= 1'b1;
        phase_line_active <= launch_line;
        phase_bit_active <= launch_bit;
        if (launch_line) line_last <= launch_line_context;
      end else if (slot_end) begin
        slot_active <= 1'b0;
        phase_line_active <= 1'b0;
        phase_bit_active <= 1'b0;
      end
    end
  end

  // Slot fields
  always_ff @(posedge clk) begin
    if (launch) begin
      phase_line_context <= launch_line_context;
      phase_line_job <= context_job[launch_line_context];
      phase_line_attempt <= context_attempt[launch_line_context];
      phase_line_first <= context_first[launch_line_context];
      phase_line_code <= context_code[launch_line_context];
      phase_line_tau8 <= context_tau8[launch_line_context];
      phase_bit_context <= launch_bit_context;
      phase_bit_job <= context_job[launch_bit_context];
      phase_bit_attempt <= context_attempt[launch_bit_context];
      phase_bit_code <= context_code[launch_bit_context];
      phase_bit_shortening <= context_shortening[launch_bit_context];
      phase_bit_tau8 <= context_tau8[launch_bit_context];
      phase_bit_lambda8 <= context_lambda8[launch_bit_context];
    end
  end

endmodule

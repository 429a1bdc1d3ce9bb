// Phase launcher of one unit of the iterative path
//
// We pick one ready context in the cycle before the unit's current phase issues its last group and
// register the start pulse with its fields, so the start lands in the cycle of that last group and
// the next phase's first group follows it with no gap. If nothing is ready then, we decide again in
// the cycle of the last group, or in any cycle in which the unit is idle and no start was just
// sent. A non-speculative candidate goes before a speculative one, and then the job that entered the
// soft path first wins. Every candidate and the age matrix come from registers.
module acf_jobq_launch
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Candidates, per context
    input logic [CONTEXT_COUNT-1:0]                      ready,
    input logic [CONTEXT_COUNT-1:0]                      speculative,
    input logic [CONTEXT_COUNT-1:0]                      from_channel,
    input logic [CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] context_job,

    // Soft order and job fields
    input logic       [FLIGHT_COUNT-1:0][ FLIGHT_COUNT-1:0] older,
    input logic       [FLIGHT_COUNT-1:0][ATTEMPT_WIDTH-1:0] job_attempt,
    input code_e      [FLIGHT_COUNT-1:0]                    job_code,
    input logic       [FLIGHT_COUNT-1:0][    POS_WIDTH-1:0] job_shortening,
    input algorithm_e [FLIGHT_COUNT-1:0]                    job_algorithm,
    input logic       [FLIGHT_COUNT-1:0][  SCALE_WIDTH-1:0] job_tau8,
    input logic       [FLIGHT_COUNT-1:0][  SCALE_WIDTH-1:0] job_lambda8,

    // Decision of this cycle
    output logic                       launch,
    output logic [  CONTEXT_WIDTH-1:0] launch_context,
    output logic [JOB_INDEX_WIDTH-1:0] launch_job,
    output logic                       launch_from_channel,

    // Ring controller
    output logic                             start,
    output logic       [  CONTEXT_WIDTH-1:0] start_context,
    output logic       [JOB_INDEX_WIDTH-1:0] start_job,
    output logic       [  ATTEMPT_WIDTH-1:0] start_attempt,
    output logic                             start_from_channel,
    output code_e                            start_code,
    output logic       [      POS_WIDTH-1:0] start_shortening,
    output algorithm_e                       start_algorithm,
    output logic       [    SCALE_WIDTH-1:0] start_tau8,
    output logic       [    SCALE_WIDTH-1:0] start_lambda8,
    input  logic                             issuing,
    input  logic                             issue_next_last,
    input  logic                             issue_last
);

  logic                     open;
  logic [CONTEXT_COUNT-1:0] win;

  assign open = !start && (!issuing || issue_next_last || issue_last);

  // Pairwise choice. Two contexts never hold one job, so exactly one ready candidate wins.
  always_comb begin
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      win[index] = ready[index];
      for (int unsigned other = 0; other < CONTEXT_COUNT; other++) begin
        if (other != index && ready[other]) begin
          if (speculative[index] && !speculative[other]) begin
            win[index] = 1'b0;
          end else if (speculative[index] == speculative[other] &&
                       !older[context_job[index]][context_job[other]]) begin
            win[index] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    launch_context = '0;
    launch_job = '0;
    launch_from_channel = 1'b0;
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      if (win[index]) begin
        launch_context = CONTEXT_WIDTH'(index);
        launch_job = context_job[index];
        launch_from_channel = from_channel[index];
      end
    end
    launch = open && win != '0;
  end

  // Start pulse and fields
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start <= 1'b0;
    end else begin
      start <= launch;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      start_context <= launch_context;
      start_job <= launch_job;
      start_attempt <= job_attempt[launch_job];
      start_from_channel <= launch_from_channel;
      start_code <= job_code[launch_job];
      start_shortening <= job_shortening[launch_job];
      start_algorithm <= job_algorithm[launch_job];
      start_tau8 <= job_tau8[launch_job];
      start_lambda8 <= job_lambda8[launch_job];
    end
  end

endmodule

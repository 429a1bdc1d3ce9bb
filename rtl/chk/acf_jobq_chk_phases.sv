// Shadow of loads and of the phases in flight per context, for the job tracking checkers
module acf_jobq_chk_phases
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                          dispatch_valid,
    input logic                                          dispatch_ready,
    input logic [JOB_INDEX_WIDTH-1:0]                    dispatch_job,
    input logic                                          load_valid,
    input logic                                          load_ready,
    input logic [JOB_INDEX_WIDTH-1:0]                    load_job,
    input logic [   FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] job_restarts,

    // Phase starts and dones of the two units
    input logic                       line_start,
    input logic [  CONTEXT_WIDTH-1:0] line_start_context,
    input logic [JOB_INDEX_WIDTH-1:0] line_start_job,
    input logic [  ATTEMPT_WIDTH-1:0] line_start_attempt,
    input logic                       line_done,
    input logic [  CONTEXT_WIDTH-1:0] line_done_context,
    input logic                       bit_start,
    input logic [  CONTEXT_WIDTH-1:0] bit_start_context,
    input logic [JOB_INDEX_WIDTH-1:0] bit_start_job,
    input logic                       bit_done,
    input logic [  CONTEXT_WIDTH-1:0] bit_done_context,

    // Loads per job index: loaded since dispatch, and a load taken again after a restart
    output logic [FLIGHT_COUNT-1:0] loaded,
    output logic                    load_again,

    // Phases in flight per context, from the start to the done of each unit, and the kind of the
    // last phase that ended there
    output logic [CONTEXT_COUNT-1:0]                      line_flight,
    output logic [CONTEXT_COUNT-1:0]                      bit_flight,
    output logic [CONTEXT_COUNT-1:0]                      last_line,
    output logic [CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] flight_job,
    output logic [CONTEXT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] flight_attempt
);

  // Restarts made when each job was last loaded
  logic [FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] load_restarts;
  logic                                       load_take;

  assign load_take = load_valid && load_ready;
  assign load_again = load_take && loaded[load_job] &&
      job_restarts[load_job] != load_restarts[load_job];

  always_ff @(posedge clk) begin
    if (load_take) begin
      loaded[load_job] <= 1'b1;
      load_restarts[load_job] <= job_restarts[load_job];
    end
    if (dispatch_valid && dispatch_ready) begin
      loaded[dispatch_job] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_flight <= '0;
      bit_flight  <= '0;
    end else begin
      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        if (line_done && line_done_context == CONTEXT_WIDTH'(index)) begin
          line_flight[index] <= 1'b0;
          last_line[index]   <= 1'b1;
        end
        if (bit_done && bit_done_context == CONTEXT_WIDTH'(index)) begin
          bit_flight[index] <= 1'b0;
          last_line[index]  <= 1'b0;
        end
        if (line_start && line_start_context == CONTEXT_WIDTH'(index)) begin
          line_flight[index] <= 1'b1;
          flight_job[index] <= line_start_job;
          flight_attempt[index] <= line_start_attempt;
        end
        if (bit_start && bit_start_context == CONTEXT_WIDTH'(index)) begin
          bit_flight[index] <= 1'b1;
          flight_job[index] <= bit_start_job;
        end
      end
    end
  end

endmodule

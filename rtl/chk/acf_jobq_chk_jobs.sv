// Shadow of each job index from dispatch to completion, for the job tracking checkers
module acf_jobq_chk_jobs
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Dispatch and pass closes
    input logic                         dispatch_valid,
    input logic                         dispatch_ready,
    input logic   [JOB_INDEX_WIDTH-1:0] dispatch_job,
    input logic   [      TAG_WIDTH-1:0] dispatch_tag,
    input logic   [     PASS_WIDTH-1:0] dispatch_pass_count,
    input route_e                       dispatch_route,
    input logic                         close_valid,
    input logic   [JOB_INDEX_WIDTH-1:0] close_job,
    input logic                         close_framing_error,

    // Records and completions
    input logic  done_valid,
    input logic  done_ready,
    // verilator lint_off UNUSEDSIGNAL
    input done_t done_rec,
    // verilator lint_on UNUSEDSIGNAL
    input logic  soft_done_valid,
    input logic  soft_done_ready,
    // verilator lint_off UNUSEDSIGNAL
    input done_t soft_done_rec,
    // verilator lint_on UNUSEDSIGNAL
    input logic  hard_complete_valid,
    input done_t hard_complete_rec,
    input logic  soft_complete_valid,
    input done_t soft_complete_rec,

    // Per job index
    output logic   [FLIGHT_COUNT-1:0]                 busy,
    output logic   [FLIGHT_COUNT-1:0]                 handed,
    output logic   [FLIGHT_COUNT-1:0][ TAG_WIDTH-1:0] job_tag,
    output route_e                                    job_route   [FLIGHT_COUNT],
    output logic   [FLIGHT_COUNT-1:0][PASS_WIDTH-1:0] job_passes,
    output logic   [FLIGHT_COUNT-1:0][PASS_WIDTH-1:0] next_pass,
    output logic   [FLIGHT_COUNT-1:0]                 framing_seen
);

  logic  complete_valid;
  // verilator lint_off UNUSEDSIGNAL
  done_t complete_rec;
  // verilator lint_on UNUSEDSIGNAL

  assign complete_valid = hard_complete_valid || soft_complete_valid;
  assign complete_rec   = hard_complete_valid ? hard_complete_rec : soft_complete_rec;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy   <= '0;
      handed <= '0;
    end else begin
      if (close_valid) begin
        next_pass[close_job] <= next_pass[close_job] + 1'b1;
      end
      if (done_valid && done_ready && done_rec.bound) begin
        handed[done_rec.job] <= 1'b1;
      end
      if (soft_done_valid && soft_done_ready) begin
        handed[soft_done_rec.job] <= 1'b1;
      end
      if (complete_valid && complete_rec.bound) begin
        busy[complete_rec.job] <= 1'b0;
      end
      if (dispatch_valid && dispatch_ready) begin
        busy[dispatch_job] <= 1'b1;
        handed[dispatch_job] <= 1'b0;
        job_tag[dispatch_job] <= dispatch_tag;
        job_route[dispatch_job] <= dispatch_route;
        job_passes[dispatch_job] <= dispatch_pass_count;
        next_pass[dispatch_job] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (close_valid && close_framing_error) begin
      framing_seen[close_job] <= 1'b1;
    end
    if (dispatch_valid && dispatch_ready) begin
      framing_seen[dispatch_job] <= 1'b0;
    end
  end

endmodule

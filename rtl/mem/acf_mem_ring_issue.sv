// Group issue of one phase: steps 0 to S - 1 in consecutive cycles, the first in the cycle after start.
// Issue comes straight from a register because it moves every slot of a ring, a fan-out of up to
// 19,000 flops, and the start pulse arrives from job tracking.
module acf_mem_ring_issue
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        start,
    input logic                        active,
    input logic  [  CONTEXT_WIDTH-1:0] context_id,
    input logic  [JOB_INDEX_WIDTH-1:0] job,
    input logic  [  ATTEMPT_WIDTH-1:0] attempt,
    input code_e                       code,

    output logic   issue,
    output group_t group
);

  logic                        issuing_q;
  logic [STEP_INDEX_WIDTH-1:0] step_q;
  logic [STEP_INDEX_WIDTH-1:0] final_step;
  logic                        last;

  assign final_step = STEP_INDEX_WIDTH'(code_steps(code) - 1'b1);
  assign last = step_q == final_step;
  assign issue = issuing_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing_q <= 1'b0;
      step_q    <= '0;
    end else if (start && active) begin
      issuing_q <= 1'b1;
      step_q    <= '0;
    end else if (issuing_q) begin
      issuing_q <= !last;
      step_q    <= last ? '0 : step_q + 1'b1;
    end
  end

  always_comb begin
    group.context_id = context_id;
    group.job        = job;
    group.attempt    = attempt;
    group.step       = step_q;
    group.first      = step_q == '0;
    group.last       = last;
    group.group_base = step_base(code, step_q);
    group.lane_valid = step_lanes(step_q);
  end

endmodule

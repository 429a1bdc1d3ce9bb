// Group issue of one unit's phases: steps 0 to S - 1 in consecutive cycles, the first in the cycle
// after start. A start is taken while nothing issues or in the cycle of the last group, so the next
// phase follows with no gap, and next_last marks the cycle before the last group so that the
// launcher can decide in time for that. Every group field comes straight from a register, because
// the issue and its last flag move every slot of a ring, a fan-out of up to 19,000 flops.
module acf_mem_ring_issue
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                             start,
    input logic       [  CONTEXT_WIDTH-1:0] context_id,
    input logic       [JOB_INDEX_WIDTH-1:0] job,
    input logic       [  ATTEMPT_WIDTH-1:0] attempt,
    input logic                             from_channel,
    input code_e                            code,
    input logic       [      POS_WIDTH-1:0] shortening,
    input algorithm_e                       algorithm,
    input logic       [    SCALE_WIDTH-1:0] tau8,
    input logic       [    SCALE_WIDTH-1:0] lambda8,

    output logic   accepted,
    output logic   issue,
    output logic   next_last,
    output group_t group
);

  logic                          issuing_q;
  logic                          next_last_q;
  group_t                        group_q;
  logic   [STEP_COUNT_WIDTH-1:0] steps;
  logic   [STEP_INDEX_WIDTH-1:0] next_step;
  logic                          step_last;
  logic                          step_next_last;

  assign accepted = start && (!issuing_q || group_q.last);
  assign steps = code_steps(group_q.code);
  assign next_step = group_q.step + 1'b1;
  assign step_last = STEP_COUNT_WIDTH'(next_step) + 1'b1 == steps;
  assign step_next_last = STEP_COUNT_WIDTH'(next_step) + STEP_COUNT_WIDTH'(2) == steps;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing_q <= 1'b0;
    end else if (accepted) begin
      issuing_q <= 1'b1;
    end else if (issuing_q && group_q.last) begin
      issuing_q <= 1'b0;
    end
  end

  // Phase fields latched at start, step fields worked out a cycle ahead
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_q <= '0;
    end else if (accepted) begin
      group_q.context_id   <= context_id;
      group_q.job          <= job;
      group_q.attempt      <= attempt;
      group_q.code         <= code;
      group_q.from_channel <= from_channel;
      group_q.shortening   <= shortening;
      group_q.algorithm    <= algorithm;
      group_q.tau8         <= tau8;
      group_q.lambda8      <= lambda8;
      group_q.step         <= '0;
      group_q.first        <= 1'b1;
      group_q.last         <= code_steps(code) == STEP_COUNT_WIDTH'(1);
      group_q.group_base   <= step_base(code, '0);
      group_q.lane_valid   <= step_lanes('0);
    end else if (issuing_q && !group_q.last) begin
      group_q.step       <= next_step;
      group_q.first      <= 1'b0;
      group_q.last       <= step_last;
      group_q.group_base <= group_q.group_base - POS_WIDTH'(LANE_COUNT);
      group_q.lane_valid <= '1;
    end
  end

  // Group before the last
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_last_q <= 1'b0;
    end else if (accepted) begin
      next_last_q <= code_steps(code) == STEP_COUNT_WIDTH'(2);
    end else if (issuing_q && !group_q.last) begin
      next_last_q <= step_next_last;
    end else begin
      next_last_q <= 1'b0;
    end
  end

  assign issue = issuing_q;
  assign next_last = next_last_q;
  assign group = group_q;

endmodule

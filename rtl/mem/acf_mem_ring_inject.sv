// Waiting next-write injection of one ring of one context
module acf_mem_ring_inject
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 arm,
    input logic [POS_WIDTH-1:0] position,

    input  logic                    write,
    input  group_t                  group,
    output logic   [LANE_COUNT-1:0] invert
);

  logic                 waiting_q;
  logic [POS_WIDTH-1:0] position_q;
  logic                 group_hit;

  // Every group base is n - 15 - 16 i, a multiple of 16 for all three codes, so the position's low
  // bits name the lane and no adder is needed on the write path
  assign group_hit = waiting_q && write &&
      group.group_base[POS_WIDTH-1:LANE_INDEX_WIDTH] == position_q[POS_WIDTH-1:LANE_INDEX_WIDTH];

  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_lane
    assign invert[lane] = group_hit && group.lane_valid[lane] &&
        position_q[LANE_INDEX_WIDTH-1:0] == LANE_INDEX_WIDTH'(lane);
  end

  // A newer injection replaces the waiting one, even in the cycle that consumes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
    end else if (arm) begin
      waiting_q <= 1'b1;
    end else if (|invert) begin
      waiting_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (arm) position_q <= position;
  end

  logic unused_group;
  assign unused_group = ^{group.context_id,
                          group.job,
                          group.attempt,
                          group.code,
                          group.from_channel,
                          group.shortening,
                          group.algorithm,
                          group.tau8,
                          group.lambda8,
                          group.step,
                          group.first,
                          group.last,
                          group.group_base[LANE_INDEX_WIDTH-1:0]};

endmodule

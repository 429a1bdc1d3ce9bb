// Line unit of the iterative decoder. Every cycle with valid taps carries one group of 16 lines,
// and each lane turns the q working LLRs of its line into a line message, by min-sum or by the phi
// tables as the group's algorithm bit says. The taps come straight from the ring muxes over long
// wires, so we register them before any logic. Messages leave LINE_LATENCY cycles after their taps
// with the group they came with, and nothing stalls. Phases of different contexts, codes and
// algorithms follow each other with no gap, so every stage takes the code, algorithm, tau and tap
// source from its own group. Beside the datapath we check the stored parity of every tap out of the
// tap register and report a group with any bad tap three cycles after its taps, well before the
// message leaves.
module acf_line
  import acf_pkg::*;
  import acf_line_pkg::*;
(
    input logic clk,
    input logic rst_n,

    acf_tap_if.lanes  taps,
    acf_msg_if.source msg,

    acf_parity_if.source parity
);

  // Boundary
  logic                                                 tap_valid;
  group_t                                               tap_group;
  logic      [LANE_COUNT-1:0][MAX_Q-1:0][LLR_WIDTH-1:0] tap_values;
  logic      [LANE_COUNT-1:0][MAX_Q-1:0]                tap_parity;
  logic                                                 msg_valid;
  group_t                                               msg_group;
  line_msg_t [LANE_COUNT-1:0]                           msg_values;
  logic      [LANE_COUNT-1:0]                           msg_parity;

  // Line stage, one ahead of the message register
  localparam int unsigned LINE_STAGE = LINE_LATENCY - 2;

  // Valid and group, delayed with the data
  logic       [LINE_LATENCY-1:0]                           valid_delay;
  group_t                                                  group_delay    [LINE_LATENCY];

  // Tap register
  logic       [  LANE_COUNT-1:0][MAX_Q-1:0][LLR_WIDTH-1:0] held_taps;
  logic       [  LANE_COUNT-1:0][MAX_Q-1:0]                held_parity;

  // Group fields of the tap, quad and line stages
  code_e                                                   held_code;
  algorithm_e                                              held_algorithm;
  code_e                                                   quad_code;
  algorithm_e                                              quad_algorithm;
  logic       [ SCALE_WIDTH-1:0]                           line_tau8;
  algorithm_e                                              line_algorithm;

  assign tap_valid  = taps.valid;
  assign tap_group  = taps.group;
  assign tap_values = taps.taps;
  assign tap_parity = taps.parity;

  assign msg.valid  = msg_valid;
  assign msg.group  = msg_group;
  assign msg.msg    = msg_values;
  assign msg.parity = msg_parity;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_delay <= '0;
    end else begin
      valid_delay <= {valid_delay[LINE_LATENCY-2:0], tap_valid};
    end
  end

  always_ff @(posedge clk) begin
    group_delay[0] <= tap_group;
    for (int unsigned stage = 1; stage < LINE_LATENCY; stage++) begin
      group_delay[stage] <= group_delay[stage-1];
    end
  end

  assign msg_valid = valid_delay[LINE_LATENCY-1];
  assign msg_group = group_delay[LINE_LATENCY-1];

  // Taps
  always_ff @(posedge clk) begin
    held_taps   <= tap_values;
    held_parity <= tap_parity;
  end

  assign held_code      = group_delay[0].code;
  assign held_algorithm = group_delay[0].algorithm;
  assign quad_code      = group_delay[1].code;
  assign quad_algorithm = group_delay[1].algorithm;
  assign line_tau8      = group_delay[LINE_STAGE].tau8;
  assign line_algorithm = group_delay[LINE_STAGE].algorithm;

  // Lanes
  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_lane
    acf_line_lane u_lane (
        .clk            (clk),
        .taps           (held_taps[lane]),
        .tap_code       (held_code),
        .tap_algorithm  (held_algorithm),
        .quad_code      (quad_code),
        .quad_algorithm (quad_algorithm),
        .line_tau8      (line_tau8),
        .line_algorithm (line_algorithm),
        .line_lane_valid(group_delay[LINE_STAGE].lane_valid[lane]),
        .msg            (msg_values[lane]),
        .msg_parity     (msg_parity[lane])
    );
  end

  // Tap parity, one flag per lane
  logic [     LANE_COUNT-1:0] lane_error;
  logic [     LANE_COUNT-1:0] lane_error_q;
  logic                       lane_check_q;
  logic                       lane_first_q;
  logic [  CONTEXT_WIDTH-1:0] lane_context_q;
  logic [JOB_INDEX_WIDTH-1:0] lane_job_q;
  logic [  ATTEMPT_WIDTH-1:0] lane_attempt_q;

  always_comb begin
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      lane_error[lane] = 1'b0;
      for (int unsigned k = 0; k < MAX_Q; k++) begin
        lane_error[lane] |= code_tap_mask(held_code) [k] &&
            ^{held_taps[lane][k], held_parity[lane][k]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_check_q <= 1'b0;
    end else begin
      lane_check_q <= valid_delay[0];
    end
  end

  always_ff @(posedge clk) begin
    lane_error_q   <= lane_error & group_delay[0].lane_valid;
    lane_first_q   <= group_delay[0].from_channel;
    lane_context_q <= group_delay[0].context_id;
    lane_job_q     <= group_delay[0].job;
    lane_attempt_q <= group_delay[0].attempt;
  end

  // Group flag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity.valid <= 1'b0;
    end else begin
      parity.valid <= lane_check_q && lane_error_q != '0;
    end
  end

  always_ff @(posedge clk) begin
    parity.context_id <= lane_context_q;
    parity.job        <= lane_job_q;
    parity.attempt    <= lane_attempt_q;
    parity.store      <= lane_first_q ? STORE_CHAN : STORE_LLR;
    parity.bit_phase  <= 1'b0;
  end

endmodule

// Line unit of the iterative decoder. Every cycle with valid taps carries one group of 16 lines,
// and each lane turns the q working LLRs of its line into a line message. The taps come straight
// from the ring muxes over long wires, so we register them before any logic. Messages leave
// LINE_LATENCY cycles after their taps with the group they came with, and nothing stalls.
module acf_line
  import acf_pkg::*;
  import acf_line_pkg::*;
(
    input logic clk,
    input logic rst_n,

    acf_phase_if.lanes phase,
    acf_tap_if.lanes   taps,
    acf_msg_if.source  msg
);

  // Boundary
  logic                                                 tap_valid;
  group_t                                               tap_group;
  logic      [LANE_COUNT-1:0][MAX_Q-1:0][LLR_WIDTH-1:0] tap_values;
  code_e                                                tap_code;
  logic                                                 msg_valid;
  group_t                                               msg_group;
  line_msg_t [LANE_COUNT-1:0]                           msg_values;

  // Line stage, one ahead of the message register
  localparam int unsigned LINE_STAGE = LINE_LATENCY - 2;

  // Valid and group, delayed with the data
  logic   [LINE_LATENCY-1:0]                           valid_delay;
  group_t                                              group_delay [LINE_LATENCY];

  // Tap register
  code_e                                               held_code;
  logic   [ SCALE_WIDTH-1:0]                           held_tau8;
  logic   [  LANE_COUNT-1:0][MAX_Q-1:0][LLR_WIDTH-1:0] held_taps;

  // Quad and line stages
  code_e                                               quad_code;
  logic   [ SCALE_WIDTH-1:0]                           quad_tau8;
  logic   [ SCALE_WIDTH-1:0]                           line_tau8;

  assign tap_valid  = taps.valid;
  assign tap_group  = taps.group;
  assign tap_values = taps.taps;
  assign tap_code   = phase.line_code;

  assign msg.valid  = msg_valid;
  assign msg.group  = msg_group;
  assign msg.msg    = msg_values;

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

  // Taps and phase fields
  always_ff @(posedge clk) begin
    held_code <= tap_code;
    held_tau8 <= phase.line_tau8;
    held_taps <= tap_values;
    quad_code <= held_code;
    quad_tau8 <= held_tau8;
    line_tau8 <= quad_tau8;
  end

  // Lanes
  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_lane
    acf_line_lane u_lane (
        .clk            (clk),
        .taps           (held_taps[lane]),
        .tap_code       (held_code),
        .quad_code      (quad_code),
        .line_tau8      (line_tau8),
        .line_lane_valid(group_delay[LINE_STAGE].lane_valid[lane]),
        .msg            (msg_values[lane])
    );
  end

endmodule

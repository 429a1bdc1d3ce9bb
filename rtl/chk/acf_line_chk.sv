// Assertions for acf_line
module acf_line_chk
  import acf_pkg::*;
#(
    parameter int unsigned LATENCY = 4
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 tap_valid,
    input group_t                                               tap_group,
    input logic      [LANE_COUNT-1:0][MAX_Q-1:0][LLR_WIDTH-1:0] tap_values,
    input code_e                                                tap_code,
    input logic                                                 msg_valid,
    input group_t                                               msg_group,
    input line_msg_t [LANE_COUNT-1:0]                           msg_values
);

  localparam logic [LLR_WIDTH-1:0] LLR_MOST_NEGATIVE = LLR_WIDTH'(1 << (LLR_WIDTH - 1));

  // Failures seen, read by unit testbenches
  int unsigned                  failures = 0;

  logic        [LANE_COUNT-1:0] tap_known;
  logic        [LANE_COUNT-1:0] tap_in_range;
  logic        [LANE_COUNT-1:0] tap_spare_zero;
  logic        [LANE_COUNT-1:0] msg_ordered;
  logic        [LANE_COUNT-1:0] msg_index_in_range;
  code_e                        msg_code;
  logic        [   LATENCY-1:0] valid_seen;
  group_t                       group_seen         [LATENCY];
  code_e                        code_seen          [LATENCY];

  // Taps of every valid lane: known and within -63..63 up to q, zero above
  always_comb begin
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      tap_known[lane] = 1'b1;
      tap_in_range[lane] = 1'b1;
      tap_spare_zero[lane] = 1'b1;
      for (int unsigned k = 0; k < MAX_Q; k++) begin
        if (k < code_q(tap_code)) begin
          tap_known[lane] &= !$isunknown(tap_values[lane][k]);
          tap_in_range[lane] &= tap_values[lane][k] != LLR_MOST_NEGATIVE;
        end else begin
          tap_spare_zero[lane] &= tap_values[lane][k] == '0;
        end
      end
    end
  end

  // Reference delay line, reset like the unit's own
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_seen <= '0;
    end else begin
      valid_seen <= {valid_seen[LATENCY-2:0], tap_valid};
    end
  end

  always_ff @(posedge clk) begin
    group_seen[0] <= tap_group;
    code_seen[0]  <= tap_code;
    for (int unsigned stage = 1; stage < LATENCY; stage++) begin
      group_seen[stage] <= group_seen[stage-1];
      code_seen[stage]  <= code_seen[stage-1];
    end
  end

  assign msg_code = code_seen[LATENCY-1];

  always_comb begin
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      msg_ordered[lane] = msg_values[lane].min1 <= msg_values[lane].min2;
      msg_index_in_range[lane] = 32'(msg_values[lane].min_index) < code_q(msg_code);
    end
  end

  // Group in
  a_tap_group_known :
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid |-> !$isunknown(
      {tap_group, tap_code}
  ))
  else begin
    failures++;
    $error("line taps arrived with an unknown group or code");
  end

  a_tap_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_valid |-> (tap_known | ~tap_group.lane_valid) == '1)
  else begin
    failures++;
    $error("unknown tap on a valid lane, lanes %b", tap_known);
  end

  a_tap_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_valid |-> (tap_in_range | ~tap_group.lane_valid) == '1)
  else begin
    failures++;
    $error("tap of -64 on a valid lane, lanes %b", tap_in_range);
  end

  a_tap_spare_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_valid |-> (tap_spare_zero | ~tap_group.lane_valid) == '1)
  else begin
    failures++;
    $error("tap beyond q is not zero, lanes %b", tap_spare_zero);
  end

  // Fixed latency, same group
  a_msg_follows_taps :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid == valid_seen[LATENCY-1])
  else begin
    failures++;
    $error("line message valid %b, taps %0d cycles earlier %b", msg_valid, LATENCY,
           valid_seen[LATENCY-1]);
  end

  a_msg_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid |-> msg_group == group_seen[LATENCY-1])
  else begin
    failures++;
    $error("line message group %p differs from its taps' group %p", msg_group,
           group_seen[LATENCY-1]);
  end

  // Messages out
  a_msg_known :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid |-> !$isunknown(
      {msg_group, msg_values}
  ))
  else begin
    failures++;
    $error("line message with unknown fields");
  end

  a_msg_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid |-> msg_ordered == '1)
  else begin
    failures++;
    $error("line message with min1 above min2, lanes %b", msg_ordered);
  end

  a_msg_index :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid |-> msg_index_in_range == '1)
  else begin
    failures++;
    $error("line message index beyond q, lanes %b", msg_index_in_range);
  end

endmodule

bind acf_line acf_line_chk #(.LATENCY(LINE_LATENCY)) u_chk (.*);

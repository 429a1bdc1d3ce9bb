// Assertions of acf_bund
module acf_bund_chk
  import acf_pkg::*;
  import acf_bund_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Bound with the unit's own modports, which the checker only reads
    acf_phase_if.lanes   phase,
    acf_msg_if.sink      msg,
    acf_msg_tap_if.lanes taps,
    acf_svar_if.source   svar,

    input total_t [CONTEXT_COUNT-1:0][MAX_BUNDLES-1:0] totals
);

  localparam int unsigned TOTAL_LIMIT = (MAX_Q - 1) * MSG_MAG_MAX;

  // Step of the next group of each stream
  logic [STEP_INDEX_WIDTH-1:0] msg_step_q;
  logic [STEP_INDEX_WIDTH-1:0] tap_step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msg_step_q <= '0;
      tap_step_q <= '0;
    end else begin
      if (msg.valid) msg_step_q <= msg.group.last ? '0 : msg.group.step + 1'b1;
      if (taps.valid) tap_step_q <= taps.group.last ? '0 : taps.group.step + 1'b1;
    end
  end

  function automatic logic lanes_known(line_msg_t [LANE_COUNT-1:0] lines,
                                       logic [LANE_COUNT-1:0] lane_valid);
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      if (lane_valid[lane] && $isunknown({lines[lane].sign, lines[lane].min1})) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic unused_taps_zero(svar_t [LANE_COUNT-1:0][MAX_Q-1:0] values, code_e code);
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      for (int unsigned k = 0; k < MAX_Q; k++) begin
        if (k >= code_q(code) && values[lane][k] != '0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic super_values_in_range(svar_t [LANE_COUNT-1:0][MAX_Q-1:0] values);
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      for (int unsigned k = 0; k < MAX_Q; k++) begin
        if (values[lane][k].super_value == {1'b1, {(SVN_WIDTH - 1) {1'b0}}}) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic totals_in_range(total_t [CONTEXT_COUNT-1:0][MAX_BUNDLES-1:0] values);
    for (int unsigned ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin
      for (int unsigned slot = 0; slot < MAX_BUNDLES; slot++) begin
        if (values[ctx][slot] > total_t'(TOTAL_LIMIT) || values[ctx][slot] < -total_t'(TOTAL_LIMIT)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Line groups
  a_msg_known :
  assert property (@(posedge clk) disable iff (!rst_n) msg.valid |-> !$isunknown(
      msg.group
  ) && lanes_known(
      msg.msg, msg.group.lane_valid
  ));

  a_msg_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) msg.valid |-> group_in_order(
      msg.group, msg_step_q, phase.line_code
  ));

  a_contexts_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    msg.valid && phase.bit_active |-> msg.group.context_id != phase.bit_context);

  // Totals never reach the saturation of the specification
  a_totals_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) totals_in_range(totals));

  // Bit groups
  a_taps_context :
  assert property (@(posedge clk) disable iff (!rst_n) taps.valid |-> !$isunknown(
      taps.group
  ) && taps.group.context_id == phase.bit_context);

  a_taps_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) taps.valid |-> group_in_order(
      taps.group, tap_step_q, phase.bit_code
  ));

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    taps.valid |-> ##BUND_LATENCY svar.valid && svar.group == $past(
      taps.group, BUND_LATENCY
  ));

  a_no_stray_group :
  assert property (@(posedge clk) disable iff (!rst_n) svar.valid |-> $past(
      taps.valid, BUND_LATENCY
  ));

  a_svar_known :
  assert property (@(posedge clk) disable iff (!rst_n) svar.valid |-> !$isunknown(
      {svar.group, svar.own_sign, svar.svar}
  ));

  a_unused_taps_zero :
  assert property (@(posedge clk) disable iff (!rst_n) svar.valid |-> unused_taps_zero(
      svar.svar, phase.bit_code
  ));

  a_super_value_range :
  assert property (@(posedge clk) disable iff (!rst_n) svar.valid |-> super_values_in_range(
      svar.svar
  ));

endmodule

bind acf_bund acf_bund_chk u_chk (.*);

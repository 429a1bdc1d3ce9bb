// Assertions of acf_bund
module acf_bund_chk
  import acf_pkg::*;
  import acf_bund_pkg::*;
  import acf_phi_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Bound with the unit's own modports, which the checker only reads
    acf_msg_if.sink      msg,
    acf_msg_tap_if.lanes taps,
    acf_svar_if.source   svar,
    acf_inject_if.sink   inject,
    acf_parity_if.source acc_parity,
    acf_parity_if.source bit_parity,

    input total_t [CONTEXT_COUNT-1:0][MAX_BUNDLES-1:0] totals,
    input logic   [CONTEXT_COUNT-1:0][MAX_BUNDLES-1:0] total_parity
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

  // State parity. The expected reports are worked out here from the unit's inputs and its stored
  // totals, and each report must match one exactly at a fixed latency.
  localparam int unsigned ACC_LATENCY = 2;
  localparam int unsigned BIT_LATENCY = 3;

  typedef struct packed {
    logic                       valid;
    logic [CONTEXT_WIDTH-1:0]   context_id;
    logic [JOB_INDEX_WIDTH-1:0] job;
    logic [ATTEMPT_WIDTH-1:0]   attempt;
    store_e                     store;
  } report_t;

  function automatic logic totals_bad(total_t [MAX_BUNDLES-1:0] values,
                                      logic [MAX_BUNDLES-1:0] bits, code_e code);
    for (int unsigned slot = 0; slot < code_bundles(code); slot++) begin
      if (^{values[slot], bits[slot]}) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [MAX_BUNDLES-1:0] slots_bad(total_t [MAX_BUNDLES-1:0] values,
                                                       logic [MAX_BUNDLES-1:0] bits, code_e code);
    logic [MAX_BUNDLES-1:0] bad;
    bad = '0;
    for (int unsigned slot = 0; slot < code_bundles(code); slot++) begin
      bad[slot] = ^{values[slot], bits[slot]};
    end
    return bad;
  endfunction

  function automatic logic message_taps_bad(line_msg_t [LANE_COUNT-1:0][MAX_Q-1:0] values,
                                            logic [LANE_COUNT-1:0][MAX_Q-1:0] bits,
                                            logic [LANE_COUNT-1:0] lane_valid, code_e code);
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      for (int unsigned k = 0; k < code_q(code); k++) begin
        if (lane_valid[lane] && ^{values[lane][k], bits[lane][k]}) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  report_t acc_due[ACC_LATENCY];
  report_t bit_due[BIT_LATENCY];
  logic    tap_bad_q;
  code_e   bit_code_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < ACC_LATENCY; stage++) acc_due[stage] <= '0;
    end else begin
      acc_due[0].valid <= msg.valid && !msg.group.first && totals_bad(
          totals[msg.group.context_id], total_parity[msg.group.context_id], msg.group.code
      );
      acc_due[0].context_id <= msg.group.context_id;
      acc_due[0].job <= msg.group.job;
      acc_due[0].attempt <= msg.group.attempt;
      acc_due[0].store <= STORE_BUNDLE;
      for (int unsigned stage = 1; stage < ACC_LATENCY; stage++) acc_due[stage] <= acc_due[stage-1];
    end
  end

  // The totals of a bit group are read in the cycle after its taps, with the tap register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < BIT_LATENCY; stage++) bit_due[stage] <= '0;
      tap_bad_q <= 1'b0;
    end else begin
      tap_bad_q <= taps.valid && message_taps_bad(
          taps.taps, taps.parity, taps.group.lane_valid, taps.group.code
      );
      bit_code_q <= taps.group.code;
      bit_due[0].valid <= taps.valid;
      bit_due[0].context_id <= taps.group.context_id;
      bit_due[0].job <= taps.group.job;
      bit_due[0].attempt <= taps.group.attempt;
      bit_due[1] <= bit_due[0];
      bit_due[1].valid <= bit_due[0].valid && (tap_bad_q || totals_bad(
          totals[bit_due[0].context_id], total_parity[bit_due[0].context_id], bit_code_q
      ));
      bit_due[1].store <= tap_bad_q ? STORE_MSG : STORE_BUNDLE;
      for (int unsigned stage = 2; stage < BIT_LATENCY; stage++) bit_due[stage] <= bit_due[stage-1];
    end
  end

  a_acc_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_parity.valid == acc_due[ACC_LATENCY-1].valid);

  a_acc_fields :
  assert property (@(posedge clk) disable iff (!rst_n) acc_parity.valid |-> !$isunknown(
      {acc_parity.context_id, acc_parity.job, acc_parity.attempt}
  ) && acc_parity.context_id == acc_due[ACC_LATENCY-1].context_id && acc_parity.job ==
      acc_due[ACC_LATENCY-1].job && acc_parity.attempt == acc_due[ACC_LATENCY-1].attempt &&
      acc_parity.store == STORE_BUNDLE && !acc_parity.bit_phase);

  a_bit_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      bit_parity.valid == bit_due[BIT_LATENCY-1].valid);

  a_bit_fields :
  assert property (@(posedge clk) disable iff (!rst_n) bit_parity.valid |-> !$isunknown(
      {bit_parity.context_id, bit_parity.job, bit_parity.attempt}
  ) && bit_parity.context_id == bit_due[BIT_LATENCY-1].context_id && bit_parity.job ==
      bit_due[BIT_LATENCY-1].job && bit_parity.attempt == bit_due[BIT_LATENCY-1].attempt &&
      bit_parity.store == bit_due[BIT_LATENCY-1].store && bit_parity.bit_phase);

  // Done follows a phase's last returning line group by a cycle, so with the fixed latency above
  // the phase's last report is out ACC_LATENCY - 1 cycles after done
  initial begin
    a_acc_latency : assert (ACC_LATENCY - 1 <= PARITY_DRAIN);
  end

  // Injection. A waiting injection per context is modelled here from the pulses alone.
  logic                     tap_valid_seen;
  logic [CONTEXT_WIDTH-1:0] tap_context_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_valid_seen <= 1'b0;
    end else begin
      tap_valid_seen <= taps.valid;
    end
    tap_context_seen <= taps.group.context_id;
  end

  for (genvar ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin : g_inject
    localparam logic [CONTEXT_WIDTH-1:0] CONTEXT_ID = CONTEXT_WIDTH'(ctx);

    logic line_here;
    logic bit_move;
    logic pulse_now;
    logic pulse_later;
    logic waiting_model;
    logic [BUNDLE_INDEX_WIDTH-1:0] waiting_bundle_model;
    logic [MAX_BUNDLES-1:0] write_expected;
    logic [MAX_BUNDLES-1:0] flip_expected;

    assign line_here = msg.valid && msg.group.context_id == CONTEXT_ID;
    assign bit_move = tap_valid_seen && tap_context_seen == CONTEXT_ID;
    assign pulse_now = inject.valid && inject.store == STORE_BUNDLE &&
        inject.context_id == CONTEXT_ID && inject.at_once;
    assign pulse_later = inject.valid && inject.store == STORE_BUNDLE &&
        inject.context_id == CONTEXT_ID && !inject.at_once;

    // After the move, bundle b sits in slot (b - group_base + move) mod (q + 1)
    int bundles;
    int landing_raw;
    int landing;

    assign bundles = int'(code_bundles(msg.group.code));
    assign landing_raw = (int'(waiting_bundle_model) - int'(msg.group.group_base) +
        (msg.group.last ? int'(LAST_MOVE) : int'(FULL_MOVE))) % bundles;
    assign landing = landing_raw < 0 ? landing_raw + bundles : landing_raw;

    for (genvar slot = 0; slot < MAX_BUNDLES; slot++) begin : g_expected
      assign write_expected[slot] = waiting_model && int'(waiting_bundle_model) < bundles &&
          landing == slot;
      assign flip_expected[slot] = 32'(inject.index) == slot;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waiting_model <= 1'b0;
      end else if (pulse_later) begin
        waiting_model <= 1'b1;
        waiting_bundle_model <= BUNDLE_INDEX_WIDTH'(inject.index);
      end else if (line_here) begin
        waiting_model <= 1'b0;
      end
    end

    // A line group leaves every total of its context with good parity, but for the one bundle
    // that a waiting injection names, and an injection at once off a move flips exactly the named
    // slot. Both are checked from registered copies in the next cycle, so that every simulator
    // compares the totals after the edge with the expectation from before it.
    logic                    line_check_q;
    logic                    now_check_q;
    code_e                   line_code_q;
    logic  [MAX_BUNDLES-1:0] write_expected_q;
    logic  [MAX_BUNDLES-1:0] flip_expected_q;
    logic  [MAX_BUNDLES-1:0] parity_before_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        line_check_q <= 1'b0;
        now_check_q  <= 1'b0;
      end else begin
        a_line_write_parity :
        assert (!line_check_q || slots_bad(
            totals[ctx], total_parity[ctx], line_code_q
        ) == write_expected_q)
        else $error("acf_bund_chk: a_line_write_parity failed");

        a_inject_now :
        assert (!now_check_q || (total_parity[ctx] ^ parity_before_q) == flip_expected_q)
        else $error("acf_bund_chk: a_inject_now failed");

        line_check_q <= line_here && !pulse_now;
        now_check_q  <= pulse_now && !line_here && !bit_move;
      end
      line_code_q      <= msg.group.code;
      write_expected_q <= write_expected;
      flip_expected_q  <= flip_expected;
      parity_before_q  <= total_parity[ctx];
    end

    a_inject_index :
    assert property (@(posedge clk) disable iff (!rst_n)
        pulse_now || pulse_later |-> inject.index < POS_WIDTH'(MAX_BUNDLES));

    c_inject_now :
    cover property (@(posedge clk) disable iff (!rst_n) pulse_now);

    c_inject_write :
    cover property (@(posedge clk) disable iff (!rst_n) line_here && waiting_model);
  end

  c_acc_report :
  cover property (@(posedge clk) disable iff (!rst_n) acc_parity.valid);

  c_bit_report_msg :
  cover property (@(posedge clk) disable iff (!rst_n)
      bit_parity.valid && bit_parity.store == STORE_MSG);

  c_bit_report_bundle :
  cover property (@(posedge clk) disable iff (!rst_n)
      bit_parity.valid && bit_parity.store == STORE_BUNDLE);

  // Phases. Each stream takes phases back to back, every group of a phase with the same fields.
  // A context's line and bit phases never overlap here: no line group of a context returns from
  // its bit phase's first tap group until its last super values have left, and no bit group of a
  // context arrives from its line phase's first returning group until its last.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic same_phase(group_t group, group_t other);
    return group.context_id == other.context_id && group.job == other.job &&
        group.attempt == other.attempt && group.code == other.code &&
        group.from_channel == other.from_channel && group.shortening == other.shortening &&
        group.algorithm == other.algorithm && group.tau8 == other.tau8 &&
        group.lambda8 == other.lambda8;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  group_t                     msg_group_q;
  group_t                     tap_group_q;
  logic   [CONTEXT_COUNT-1:0] line_open_q;
  logic   [CONTEXT_COUNT-1:0] bit_open_q;
  logic   [CONTEXT_COUNT-1:0] line_busy;
  logic   [CONTEXT_COUNT-1:0] bit_busy;

  always_ff @(posedge clk) begin
    if (msg.valid) msg_group_q <= msg.group;
    if (taps.valid) tap_group_q <= taps.group;
  end

  for (genvar ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin : g_open
    localparam logic [CONTEXT_WIDTH-1:0] CONTEXT_ID = CONTEXT_WIDTH'(ctx);

    logic line_here;
    logic bit_in;
    logic bit_out;

    assign line_here = msg.valid && msg.group.context_id == CONTEXT_ID;
    assign bit_in = taps.valid && taps.group.context_id == CONTEXT_ID;
    assign bit_out = svar.valid && svar.group.context_id == CONTEXT_ID;
    assign line_busy[ctx] = line_open_q[ctx] || line_here;
    assign bit_busy[ctx] = bit_open_q[ctx] || bit_in;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        line_open_q[ctx] <= 1'b0;
        bit_open_q[ctx]  <= 1'b0;
      end else begin
        if (line_here) line_open_q[ctx] <= !msg.group.last;
        if (bit_in && taps.group.first) bit_open_q[ctx] <= 1'b1;
        else if (bit_out && svar.group.last) bit_open_q[ctx] <= 1'b0;
      end
    end
  end

  a_msg_same_phase :
  assert property (@(posedge clk) disable iff (!rst_n) msg.valid && !msg.group.first |-> same_phase(
      msg.group, msg_group_q
  ));

  a_taps_same_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      taps.valid && !taps.group.first |-> same_phase(
      taps.group, tap_group_q
  ));

  a_line_not_in_bit_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg.valid |-> !bit_busy[msg.group.context_id]);

  a_bit_not_in_line_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      taps.valid |-> !line_busy[taps.group.context_id]);

  c_line_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) msg.valid && msg.group.first && $past(
      msg.valid && msg.group.last
  ) && msg.group.context_id != msg_group_q.context_id);

  c_bit_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) taps.valid && taps.group.first && $past(
      taps.valid && taps.group.last
  ) && taps.group.context_id != tap_group_q.context_id);

  // A phase of one algorithm right behind the last group of a phase of the other, in each stream
  c_bund_line_table_after_minsum :
  cover property (@(posedge clk) disable iff (!rst_n) msg.valid && msg.group.first && $past(
      msg.valid && msg.group.last
  ) && msg.group.algorithm == ALGORITHM_TABLE && msg_group_q.algorithm == ALGORITHM_MINSUM);

  c_bund_line_minsum_after_table :
  cover property (@(posedge clk) disable iff (!rst_n) msg.valid && msg.group.first && $past(
      msg.valid && msg.group.last
  ) && msg.group.algorithm == ALGORITHM_MINSUM && msg_group_q.algorithm == ALGORITHM_TABLE);

  c_bund_bit_table_after_minsum :
  cover property (@(posedge clk) disable iff (!rst_n) taps.valid && taps.group.first && $past(
      taps.valid && taps.group.last
  ) && taps.group.algorithm == ALGORITHM_TABLE && tap_group_q.algorithm == ALGORITHM_MINSUM);

  c_bund_bit_minsum_after_table :
  cover property (@(posedge clk) disable iff (!rst_n) taps.valid && taps.group.first && $past(
      taps.valid && taps.group.last
  ) && taps.group.algorithm == ALGORITHM_MINSUM && tap_group_q.algorithm == ALGORITHM_TABLE);

  // A line group and a bit group of different contexts in one cycle
  c_line_beside_bit :
  cover property (@(posedge clk) disable iff (!rst_n) msg.valid && taps.valid);

  // Line groups
  a_msg_known :
  assert property (@(posedge clk) disable iff (!rst_n) msg.valid |-> !$isunknown(
      msg.group
  ) && lanes_known(
      msg.msg, msg.group.lane_valid
  ));

  // In table mode a valid lane's line value is G(min(S, 63)) of its own S. Masked lanes are left
  // out, because no total reads them.
  function automatic logic table_values_good(line_msg_t [LANE_COUNT-1:0] lines,
                                             logic [LANE_COUNT-1:0] lane_valid);
    int sum;
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      sum = int'(msg_phi_sum(lines[lane]));
      if (lane_valid[lane] && lines[lane].min1 != phi_inverse(
              sum > int'(PHI_MAX) ? PHI_MAX : PHI_WIDTH'(sum)
          )) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_msg_table_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg.valid && msg.group.algorithm == ALGORITHM_TABLE |-> table_values_good(
      msg.msg, msg.group.lane_valid
  ));

  a_msg_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) msg.valid |-> group_in_order(
      msg.group, msg_step_q, msg.group.code
  ));

  // Totals never reach the saturation of the specification
  a_totals_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) totals_in_range(totals));

  // Bit groups
  a_taps_known :
  assert property (@(posedge clk) disable iff (!rst_n) taps.valid |-> !$isunknown(taps.group));

  a_taps_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) taps.valid |-> group_in_order(
      taps.group, tap_step_q, taps.group.code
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
      {svar.group, svar.own_sign, svar.own_phi, svar.svar}
  ));

  // Line fields of the super values against the message taps they came from: the minima and
  // whether the bit is at the minimum in min-sum, S in table mode, and tap 0's own fields
  line_msg_t [LANE_COUNT-1:0][MAX_Q-1:0] taps_seen[BUND_LATENCY];

  always_ff @(posedge clk) begin
    taps_seen[0] <= taps.taps;
    for (int unsigned stage = 1; stage < BUND_LATENCY; stage++)
    taps_seen[stage] <= taps_seen[stage-1];
  end

  function automatic logic line_fields_good(
      svar_t [LANE_COUNT-1:0][MAX_Q-1:0] values, logic [LANE_COUNT-1:0] own_sign,
      logic [LANE_COUNT-1:0][PHI_WIDTH-1:0] own_phi, line_msg_t [LANE_COUNT-1:0][MAX_Q-1:0] lines,
      code_e code, algorithm_e algorithm);
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      if (own_sign[lane] != lines[lane][0].own_sign || own_phi[lane] != lines[lane][0].own_phi) begin
        return 1'b0;
      end
      for (int unsigned k = 0; k < code_q(code); k++) begin
        if (values[lane][k].sign != lines[lane][k].sign) return 1'b0;
        if (algorithm == ALGORITHM_TABLE) begin
          if (values[lane][k].at_minimum || values[lane][k].min1 >= MSG_MAG_WIDTH'(1 << (
              PHI_SUM_WIDTH - MSG_MAG_WIDTH)) || svar_phi_sum(
                  values[lane][k]
              ) != msg_phi_sum(
                  lines[lane][k]
              )) begin
            return 1'b0;
          end
        end else if (values[lane][k].min1 != lines[lane][k].min1 ||
                     values[lane][k].min2 != lines[lane][k].min2 ||
                     values[lane][k].at_minimum != (32'(lines[lane][k].min_index) == k)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  a_svar_line_fields :
  assert property (@(posedge clk) disable iff (!rst_n) svar.valid |-> line_fields_good(
      svar.svar,
      svar.own_sign,
      svar.own_phi,
      taps_seen[BUND_LATENCY-1],
      svar.group.code,
      svar.group.algorithm
  ));

  a_unused_taps_zero :
  assert property (@(posedge clk) disable iff (!rst_n) svar.valid |-> unused_taps_zero(
      svar.svar, svar.group.code
  ));

  a_super_value_range :
  assert property (@(posedge clk) disable iff (!rst_n) svar.valid |-> super_values_in_range(
      svar.svar
  ));

endmodule

bind acf_bund acf_bund_chk u_chk (.*);

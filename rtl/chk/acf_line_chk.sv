// Assertions for acf_line
module acf_line_chk
  import acf_pkg::*;
  import acf_phi_tables_pkg::*;
#(
    parameter int unsigned LATENCY = 4,
    parameter int unsigned CHECK_LATENCY = 3
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 tap_valid,
    input group_t                                               tap_group,
    input logic      [LANE_COUNT-1:0][MAX_Q-1:0][LLR_WIDTH-1:0] tap_values,
    input logic      [LANE_COUNT-1:0][MAX_Q-1:0]                tap_parity,
    input logic                                                 msg_valid,
    input group_t                                               msg_group,
    input line_msg_t [LANE_COUNT-1:0]                           msg_values,
    input logic      [LANE_COUNT-1:0]                           msg_parity,

    // Bound with the unit's own modport, which the checker only reads
    acf_parity_if.source parity
);

  localparam logic [LLR_WIDTH-1:0] LLR_MOST_NEGATIVE = LLR_WIDTH'(1 << (LLR_WIDTH - 1));

  // Failures seen, read by unit testbenches
  int unsigned failures = 0;

  // Fields of the tap group's phase
  code_e       tap_code;
  logic        tap_first;

  assign tap_code  = tap_group.code;
  assign tap_first = tap_group.from_channel;

  logic   [LANE_COUNT-1:0]                tap_known;
  logic   [LANE_COUNT-1:0]                tap_in_range;
  logic   [LANE_COUNT-1:0]                tap_spare_zero;
  logic   [LANE_COUNT-1:0]                msg_ordered;
  logic   [LANE_COUNT-1:0]                msg_index_in_range;
  logic   [LANE_COUNT-1:0]                msg_masked_zero;
  logic   [LANE_COUNT-1:0]                msg_table_value;
  logic   [LANE_COUNT-1:0]                msg_own_good;
  code_e                                  msg_code;
  logic                                   msg_table;
  logic   [   LATENCY-1:0]                valid_seen;
  group_t                                 group_seen         [LATENCY];
  code_e                                  code_seen          [LATENCY];
  logic   [LANE_COUNT-1:0][LLR_WIDTH-1:0] own_tap_seen       [LATENCY];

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
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      own_tap_seen[0][lane] <= tap_values[lane][0];
    end
    for (int unsigned stage = 1; stage < LATENCY; stage++) begin
      group_seen[stage]   <= group_seen[stage-1];
      code_seen[stage]    <= code_seen[stage-1];
      own_tap_seen[stage] <= own_tap_seen[stage-1];
    end
  end

  assign msg_code  = code_seen[LATENCY-1];
  assign msg_table = group_seen[LATENCY-1].algorithm == ALGORITHM_TABLE;

  // F of a tap and G(min(S, 63)) of a message, written apart from the unit's own arithmetic
  function automatic logic [PHI_WIDTH-1:0] tap_phi(logic signed [LLR_WIDTH-1:0] value);
    return phi_forward(MSG_MAG_WIDTH'(value < 0 ? -value : value));
  endfunction

  function automatic logic [MSG_MAG_WIDTH-1:0] sum_magnitude(line_msg_t value);
    int sum;
    sum = int'(msg_phi_sum(value));
    return phi_inverse(sum > int'(PHI_MAX) ? PHI_MAX : PHI_WIDTH'(sum));
  endfunction

  always_comb begin
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      msg_ordered[lane] = msg_values[lane].min1 <= msg_values[lane].min2;
      msg_index_in_range[lane] = 32'(msg_values[lane].min_index) < code_q(msg_code);
      msg_masked_zero[lane] = msg_values[lane] == '0 && !msg_parity[lane];
      msg_table_value[lane] = msg_values[lane].min1 == sum_magnitude(msg_values[lane]);
      msg_own_good[lane] = msg_values[lane].own_sign == own_tap_seen[LATENCY-1][lane][LLR_WIDTH-1] &&
          msg_values[lane].own_phi == (msg_table ? tap_phi(own_tap_seen[LATENCY-1][lane]) : '0);
    end
  end

  // Tap parity, worked out from the unit's inputs, and the report it must give
  typedef struct packed {
    logic                       valid;
    logic [CONTEXT_WIDTH-1:0]   context_id;
    logic [JOB_INDEX_WIDTH-1:0] job;
    logic [ATTEMPT_WIDTH-1:0]   attempt;
    store_e                     store;
  } report_t;

  logic    [LANE_COUNT-1:0] tap_bad;
  report_t                  report_due      [CHECK_LATENCY];
  logic    [LANE_COUNT-1:0] msg_parity_good;

  always_comb begin
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      tap_bad[lane] = 1'b0;
      for (int unsigned k = 0; k < code_q(tap_code); k++) begin
        tap_bad[lane] |= tap_group.lane_valid[lane] && ^{tap_values[lane][k], tap_parity[lane][k]};
      end
      msg_parity_good[lane] = ^{msg_values[lane], msg_parity[lane]} == 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < CHECK_LATENCY; stage++) begin
        report_due[stage] <= '0;
      end
    end else begin
      report_due[0].valid      <= tap_valid && tap_bad != '0;
      report_due[0].context_id <= tap_group.context_id;
      report_due[0].job        <= tap_group.job;
      report_due[0].attempt    <= tap_group.attempt;
      report_due[0].store      <= tap_first ? STORE_CHAN : STORE_LLR;
      for (int unsigned stage = 1; stage < CHECK_LATENCY; stage++) begin
        report_due[stage] <= report_due[stage-1];
      end
    end
  end

  // Exactly the groups with a bad tap are reported, CHECK_LATENCY cycles after their taps and
  // with their own fields
  a_parity_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      parity.valid == report_due[CHECK_LATENCY-1].valid)
  else begin
    failures++;
    $error("line parity report %b, expected %b", parity.valid, report_due[CHECK_LATENCY-1].valid);
  end

  a_parity_fields :
  assert property (@(posedge clk) disable iff (!rst_n) parity.valid |-> !$isunknown(
      {parity.context_id, parity.job, parity.attempt, parity.store}
  ) && parity.context_id == report_due[CHECK_LATENCY-1].context_id && parity.job ==
      report_due[CHECK_LATENCY-1].job && parity.attempt == report_due[CHECK_LATENCY-1].attempt &&
      parity.store == report_due[CHECK_LATENCY-1].store && !parity.bit_phase)
  else begin
    failures++;
    $error("line parity report context %0d job %0d attempt %0d store %0d, expected %p",
           parity.context_id, parity.job, parity.attempt, parity.store,
           report_due[CHECK_LATENCY-1]);
  end

  // A group's report leaves the cycle before its messages, so every report of a phase is out
  // before the phase's done, which follows its last message
  initial begin
    a_report_ahead : assert (CHECK_LATENCY < LATENCY);
  end

  a_report_before_msg :
  assert property (@(posedge clk) disable iff (!rst_n) parity.valid |->
      ##(LATENCY - CHECK_LATENCY) msg_valid && msg_group.context_id == $past(
      parity.context_id, LATENCY - CHECK_LATENCY
  ) && msg_group.job == $past(
      parity.job, LATENCY - CHECK_LATENCY
  ) && msg_group.attempt == $past(
      parity.attempt, LATENCY - CHECK_LATENCY
  ))
  else begin
    failures++;
    $error("line parity report not followed by its group's messages");
  end

  // Messages leave with even parity
  a_msg_parity :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid |-> msg_parity_good == '1)
  else begin
    failures++;
    $error("line message with bad parity, lanes %b", ~msg_parity_good);
  end

  c_report_chan :
  cover property (@(posedge clk) disable iff (!rst_n) parity.valid && parity.store == STORE_CHAN);

  c_report_llr :
  cover property (@(posedge clk) disable iff (!rst_n) parity.valid && parity.store == STORE_LLR);

  // Phases in. Groups come in step order from a first to a last group, a phase may follow the
  // last group of another with no gap, and every group of a phase carries the same fields.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic same_phase(group_t group, group_t other);
    return group.context_id == other.context_id && group.job == other.job &&
        group.attempt == other.attempt && group.code == other.code &&
        group.from_channel == other.from_channel && group.shortening == other.shortening &&
        group.algorithm == other.algorithm && group.tau8 == other.tau8 &&
        group.lambda8 == other.lambda8;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic   [STEP_INDEX_WIDTH-1:0] tap_step_q;
  group_t                        tap_group_q;
  logic                          tap_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_step_q <= '0;
      tap_last_q <= 1'b0;
    end else begin
      tap_last_q <= tap_valid && tap_group.last;
      if (tap_valid) begin
        tap_step_q <= tap_group.last ? '0 : tap_group.step + 1'b1;
      end
    end
    if (tap_valid) begin
      tap_group_q <= tap_group;
    end
  end

  a_tap_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid |-> group_in_order(
      tap_group, tap_step_q, tap_code
  ))
  else begin
    failures++;
    $error("line group step %0d, expected %0d", tap_group.step, tap_step_q);
  end

  a_tap_fields_constant :
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid && !tap_group.first |-> same_phase(
      tap_group, tap_group_q
  ))
  else begin
    failures++;
    $error("line group %p changed its phase's fields, last group %p", tap_group, tap_group_q);
  end

  a_tap_scale :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_valid |-> tap_group.tau8 != '0 && tap_group.tau8 <= SCALE_WIDTH'(SCALE_ONE))
  else begin
    failures++;
    $error("line group with tau8 %0d", tap_group.tau8);
  end

  // A phase right behind the last group of a phase on another context, with another code and tau
  c_back_to_back_context :
  cover property (@(posedge clk) disable iff (!rst_n)
      tap_valid && tap_group.first && tap_last_q && tap_group.context_id != tap_group_q.context_id);

  c_back_to_back_code :
  cover property (@(posedge clk) disable iff (!rst_n)
      tap_valid && tap_group.first && tap_last_q && tap_group.code != tap_group_q.code &&
      tap_group.tau8 != tap_group_q.tau8);

  // A phase of one algorithm right behind the last group of a phase of the other
  c_line_table_after_minsum :
  cover property (@(posedge clk) disable iff (!rst_n)
      tap_valid && tap_group.first && tap_last_q && tap_group.algorithm == ALGORITHM_TABLE &&
      tap_group_q.algorithm == ALGORITHM_MINSUM);

  c_line_minsum_after_table :
  cover property (@(posedge clk) disable iff (!rst_n)
      tap_valid && tap_group.first && tap_last_q && tap_group.algorithm == ALGORITHM_MINSUM &&
      tap_group_q.algorithm == ALGORITHM_TABLE);

  // Group in
  a_tap_group_known :
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid |-> !$isunknown(tap_group))
  else begin
    failures++;
    $error("line taps arrived with an unknown group");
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
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid && !msg_table |-> msg_ordered == '1)
  else begin
    failures++;
    $error("line message with min1 above min2, lanes %b", msg_ordered);
  end

  a_msg_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid && !msg_table |-> msg_index_in_range == '1)
  else begin
    failures++;
    $error("line message index beyond q, lanes %b", msg_index_in_range);
  end

  a_msg_masked_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid |-> (msg_masked_zero | msg_group.lane_valid) == '1)
  else begin
    failures++;
    $error("masked line lane with a message, lanes %b", ~msg_masked_zero & ~msg_group.lane_valid);
  end

  // In table mode min1 is G of the message's own S. The own fields come from tap 0 in both
  // algorithms, own_phi being 0 in min-sum.
  a_msg_table_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid && msg_table |-> (msg_table_value | ~msg_group.lane_valid) == '1)
  else begin
    failures++;
    $error("table-mode line value is not G(min(S, 63)), lanes %b",
           ~msg_table_value & msg_group.lane_valid);
  end

  a_msg_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid |-> (msg_own_good | ~msg_group.lane_valid) == '1)
  else begin
    failures++;
    $error("line message own sign or own phi differs from tap 0, lanes %b",
           ~msg_own_good & msg_group.lane_valid);
  end

endmodule

bind acf_line acf_line_chk #(.LATENCY(LINE_LATENCY)) u_chk (.*);

// Assertions for acf_line
module acf_line_chk
  import acf_pkg::*;
#(
    parameter int unsigned LATENCY = 4,
    parameter int unsigned CHECK_LATENCY = 3
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 tap_valid,
    input group_t                                               tap_group,
    input logic      [LANE_COUNT-1:0][MAX_Q-1:0][LLR_WIDTH-1:0] tap_values,
    input code_e                                                tap_code,
    input logic      [LANE_COUNT-1:0][MAX_Q-1:0]                tap_parity,
    input logic                                                 tap_first,
    input logic                                                 msg_valid,
    input group_t                                               msg_group,
    input line_msg_t [LANE_COUNT-1:0]                           msg_values,
    input logic      [LANE_COUNT-1:0]                           msg_parity,

    // Bound with the unit's own modports, which the checker only reads
    acf_phase_if.lanes   phase,
    acf_parity_if.source parity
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

  // Tap parity, worked out from the unit's inputs, and the report it must give
  typedef struct packed {
    logic                       valid;
    logic [CONTEXT_WIDTH-1:0]   context_id;
    logic [JOB_INDEX_WIDTH-1:0] job;
    logic [ATTEMPT_WIDTH-1:0]   attempt;
    store_e                     store;
  } report_t;

  logic    [   LANE_COUNT-1:0] tap_bad;
  report_t                     report_due      [CHECK_LATENCY];
  logic    [   LANE_COUNT-1:0] msg_parity_good;
  logic    [CHECK_LATENCY-1:0] report_pending;

  always_comb begin
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      tap_bad[lane] = 1'b0;
      for (int unsigned k = 0; k < code_q(tap_code); k++) begin
        tap_bad[lane] |= tap_group.lane_valid[lane] && ^{tap_values[lane][k], tap_parity[lane][k]};
      end
      msg_parity_good[lane] = ^{msg_values[lane], msg_parity[lane]} == 1'b0;
    end
    for (int unsigned stage = 0; stage < CHECK_LATENCY; stage++) begin
      report_pending[stage] = report_due[stage].valid;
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

  // Every report of a slot is out before its done, well inside PARITY_DRAIN
  a_reports_before_done :
  assert property (@(posedge clk) disable iff (!rst_n) phase.done |-> report_pending == '0)
  else begin
    failures++;
    $error("line parity report still due at done");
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

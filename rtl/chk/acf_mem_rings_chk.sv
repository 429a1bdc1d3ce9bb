// Assertions for the working-state rings and the ring controller
module acf_mem_rings_chk
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   load_valid,
    input group_t load_group,
    input logic   line_return,
    input group_t line_return_group,
    input logic   bit_return,
    input group_t bit_return_group,

    input logic                                             line_accepted,
    input logic                                             line_issue,
    input group_t                                           line_group,
    input logic                                             bit_accepted,
    input logic                                             bit_issue,
    input group_t                                           bit_group,
    input logic   [CONTEXT_COUNT-1:0][STEP_COUNT_WIDTH-1:0] outstanding,

    input logic  chan_load_move,
    input logic  chan_read_move,
    input logic  chan_move,
    input logic  chan_last,
    input code_e chan_code,

    input logic  [CONTEXT_COUNT-1:0] llr_write_move,
    input logic  [CONTEXT_COUNT-1:0] llr_read_move,
    input logic  [CONTEXT_COUNT-1:0] llr_move,
    input logic  [CONTEXT_COUNT-1:0] llr_last,
    input code_e                     llr_code      [CONTEXT_COUNT],
    input logic  [CONTEXT_COUNT-1:0] msg_write_move,
    input logic  [CONTEXT_COUNT-1:0] msg_read_move,
    input logic  [CONTEXT_COUNT-1:0] msg_move,
    input logic  [CONTEXT_COUNT-1:0] msg_last,
    input code_e                     msg_code      [CONTEXT_COUNT],

    input logic [   LANE_COUNT-1:0]                 chan_invert,
    input logic [CONTEXT_COUNT-1:0][LANE_COUNT-1:0] llr_invert,
    input logic [CONTEXT_COUNT-1:0][LANE_COUNT-1:0] msg_invert,

    input logic                         chan_rd_en,
    input logic   [CHAN_ADDR_WIDTH-1:0] chan_rd_addr,
    input group_t                       chan_rd_group,

    // Bound with the unit's own modports, which the checker only reads
    acf_phase_if.ring   line_phase,
    acf_phase_if.ring   bit_phase,
    acf_inject_if.sink  inject,
    acf_chan_if.sink    load_chan,
    acf_msg_if.sink     line_msg,
    acf_llr_if.sink     vnu_llr,
    acf_tap_if.ring     line_taps,
    acf_msg_tap_if.ring bit_taps
);

  localparam int unsigned UNIT_COUNT = 2;
  localparam int unsigned LINE_UNIT = 0;
  localparam int unsigned BIT_UNIT = 1;

  // Rings: the channel ring, then the working LLR rings, then the message rings
  localparam int unsigned CHAN_RING = 0;
  localparam int unsigned LLR_RING = 1;
  localparam int unsigned MSG_RING = 1 + CONTEXT_COUNT;
  localparam int unsigned RING_COUNT = 1 + 2 * CONTEXT_COUNT;

  // Failures seen, read by unit testbenches
  int unsigned                                     failures = 0;

  // Upsets that a testbench deposits straight into a ring slot, which no injection announces. The
  // testbench raises the ring's bit from the deposit until after the next rising edge, so the ring
  // is no longer taken as clean.
  logic        [RING_COUNT-1:0]                    upset_note = '0;

  // Both units side by side
  logic        [UNIT_COUNT-1:0]                    start;
  logic        [UNIT_COUNT-1:0]                    accepted;
  logic        [UNIT_COUNT-1:0]                    issue;
  group_t                                          issued          [UNIT_COUNT];
  logic        [UNIT_COUNT-1:0]                    issuing;
  logic        [UNIT_COUNT-1:0]                    issue_next_last;
  logic        [UNIT_COUNT-1:0]                    issue_last;
  logic        [UNIT_COUNT-1:0]                    done;
  logic        [UNIT_COUNT-1:0][CONTEXT_WIDTH-1:0] done_context;
  logic        [UNIT_COUNT-1:0]                    returned;
  group_t                                          back            [UNIT_COUNT];
  group_t                                          start_fields    [UNIT_COUNT];

  assign start           = {bit_phase.start, line_phase.start};
  assign accepted        = {bit_accepted, line_accepted};
  assign issue           = {bit_issue, line_issue};
  assign issued          = '{line_group, bit_group};
  assign issuing         = {bit_phase.issuing, line_phase.issuing};
  assign issue_next_last = {bit_phase.issue_next_last, line_phase.issue_next_last};
  assign issue_last      = {bit_phase.issue_last, line_phase.issue_last};
  assign done            = {bit_phase.done, line_phase.done};
  assign done_context    = {bit_phase.done_context, line_phase.done_context};
  assign returned        = {bit_return, line_return};
  assign back            = '{line_return_group, bit_return_group};

  // Phase fields in the start cycle, in the form the groups must carry them
  always_comb begin
    start_fields[LINE_UNIT] = '0;
    start_fields[LINE_UNIT].context_id = line_phase.context_id;
    start_fields[LINE_UNIT].job = line_phase.job;
    start_fields[LINE_UNIT].attempt = line_phase.attempt;
    start_fields[LINE_UNIT].code = line_phase.code;
    start_fields[LINE_UNIT].from_channel = line_phase.from_channel;
    start_fields[LINE_UNIT].shortening = line_phase.shortening;
    start_fields[LINE_UNIT].algorithm = line_phase.algorithm;
    start_fields[LINE_UNIT].tau8 = line_phase.tau8;
    start_fields[LINE_UNIT].lambda8 = line_phase.lambda8;
    start_fields[BIT_UNIT] = '0;
    start_fields[BIT_UNIT].context_id = bit_phase.context_id;
    start_fields[BIT_UNIT].job = bit_phase.job;
    start_fields[BIT_UNIT].attempt = bit_phase.attempt;
    start_fields[BIT_UNIT].code = bit_phase.code;
    start_fields[BIT_UNIT].from_channel = bit_phase.from_channel;
    start_fields[BIT_UNIT].shortening = bit_phase.shortening;
    start_fields[BIT_UNIT].algorithm = bit_phase.algorithm;
    start_fields[BIT_UNIT].tau8 = bit_phase.tau8;
    start_fields[BIT_UNIT].lambda8 = bit_phase.lambda8;
  end

  // Phase bookkeeping of our own. busy marks a phase from its start until its done pulse, and
  // sent and back count the groups of the one phase a context may have at a time.
  logic   [   UNIT_COUNT-1:0][   CONTEXT_COUNT-1:0] busy_q;
  logic   [CONTEXT_COUNT-1:0]                       from_channel_q;
  code_e                                            phase_code_q     [CONTEXT_COUNT];
  logic   [CONTEXT_COUNT-1:0][STEP_COUNT_WIDTH-1:0] sent_q;
  logic   [CONTEXT_COUNT-1:0][STEP_COUNT_WIDTH-1:0] back_q;
  logic   [   UNIT_COUNT-1:0]                       open_q;
  group_t                                           open_fields_q    [   UNIT_COUNT];
  logic   [   UNIT_COUNT-1:0][STEP_COUNT_WIDTH-1:0] open_sent_q;
  logic   [   UNIT_COUNT-1:0]                       expect_done_q;
  logic   [   UNIT_COUNT-1:0][   CONTEXT_WIDTH-1:0] expect_context_q;

  function automatic logic context_valid(logic [CONTEXT_WIDTH-1:0] context_id);
    return 32'(context_id) < CONTEXT_COUNT;
  endfunction

  // Last group of a context's phase back in this cycle, with the issue over
  logic [UNIT_COUNT-1:0][CONTEXT_COUNT-1:0] finishing;

  for (genvar unit = 0; unit < UNIT_COUNT; unit++) begin : g_finish
    for (genvar ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin : g_finish_context
      assign finishing[unit][ctx] = returned[unit] && 32'(back[unit].context_id) == ctx &&
          busy_q[unit][ctx] && back_q[ctx] + 1'b1 == code_steps(
          phase_code_q[ctx]
      ) && sent_q[ctx] == code_steps(
          phase_code_q[ctx]
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q           <= '0;
      from_channel_q   <= '0;
      sent_q           <= '0;
      back_q           <= '0;
      open_q           <= '0;
      open_sent_q      <= '0;
      expect_done_q    <= '0;
      expect_context_q <= '0;
    end else begin
      for (int unsigned unit = 0; unit < UNIT_COUNT; unit++) begin
        expect_done_q[unit] <= |finishing[unit];
        for (int unsigned ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin
          if (finishing[unit][ctx]) expect_context_q[unit] <= CONTEXT_WIDTH'(ctx);
        end
        if (done[unit] && context_valid(done_context[unit])) begin
          busy_q[unit][done_context[unit]] <= 1'b0;
        end
        if (issue[unit]) begin
          open_sent_q[unit] <= open_sent_q[unit] + 1'b1;
          if (open_sent_q[unit] + 1'b1 == code_steps(open_fields_q[unit].code)) begin
            open_q[unit] <= 1'b0;
          end
          if (context_valid(issued[unit].context_id)) begin
            sent_q[issued[unit].context_id] <= sent_q[issued[unit].context_id] + 1'b1;
          end
        end
        if (returned[unit] && context_valid(back[unit].context_id)) begin
          back_q[back[unit].context_id] <= back_q[back[unit].context_id] + 1'b1;
        end
        if (accepted[unit]) begin
          open_q[unit]        <= 1'b1;
          open_fields_q[unit] <= start_fields[unit];
          open_sent_q[unit]   <= '0;
          if (context_valid(start_fields[unit].context_id)) begin
            busy_q[unit][start_fields[unit].context_id] <= 1'b1;
            from_channel_q[start_fields[unit].context_id] <=
                unit == LINE_UNIT && start_fields[unit].from_channel;
            phase_code_q[start_fields[unit].context_id] <= start_fields[unit].code;
            sent_q[start_fields[unit].context_id] <= '0;
            back_q[start_fields[unit].context_id] <= '0;
          end
        end
      end
    end
  end

  // Our own count of groups out per context
  logic [CONTEXT_COUNT-1:0][STEP_COUNT_WIDTH-1:0] own_count;
  logic [CONTEXT_COUNT-1:0]                       context_issuing;
  logic [CONTEXT_COUNT-1:0]                       context_busy;

  for (genvar ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin : g_context
    assign own_count[ctx] = sent_q[ctx] - back_q[ctx];
    assign context_issuing[ctx] = (line_issue && 32'(line_group.context_id) == ctx) ||
        (bit_issue && 32'(bit_group.context_id) == ctx);
    assign context_busy[ctx] = busy_q[LINE_UNIT][ctx] || busy_q[BIT_UNIT][ctx];

    a_count_matches :
    assert property (@(posedge clk) disable iff (!rst_n) outstanding[ctx] == own_count[ctx])
    else begin
      failures++;
      $error("context %0d counts %0d groups out, %0d were issued and not back", ctx,
             outstanding[ctx], own_count[ctx]);
    end

    a_count_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(outstanding[ctx]) <= MAX_STEPS && sent_q[ctx] <= code_steps(
        phase_code_q[ctx]
    ))
    else begin
      failures++;
      $error("context %0d has %0d groups out", ctx, outstanding[ctx]);
    end

    a_count_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        (line_return && 32'(line_return_group.context_id) == ctx) ||
        (bit_return && 32'(bit_return_group.context_id) == ctx) |-> outstanding[ctx] != '0)
    else begin
      failures++;
      $error("group of context %0d came back with none out", ctx);
    end

    a_units_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(busy_q[LINE_UNIT][ctx] && busy_q[BIT_UNIT][ctx]))
    else begin
      failures++;
      $error("line and bit phases on context %0d at once", ctx);
    end

    c_context_in_use :
    cover property (@(posedge clk) disable iff (!rst_n) context_busy[ctx]);
  end

  // Phase handshake of each unit
  for (genvar unit = 0; unit < UNIT_COUNT; unit++) begin : g_unit
    logic [CONTEXT_WIDTH-1:0] start_context;

    assign start_context = start_fields[unit].context_id;

    a_start_accepted :
    assert property (@(posedge clk) disable iff (!rst_n)
        start[unit] |-> !issuing[unit] || issue_last[unit])
    else begin
      failures++;
      $error("unit %0d started a phase while its issue was busy", unit);
    end

    a_accept_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        accepted[unit] == (start[unit] && (!issuing[unit] || issue_last[unit])))
    else begin
      failures++;
      $error("unit %0d took a start against the rule", unit);
    end

    a_start_context :
    assert property (@(posedge clk) disable iff (!rst_n) start[unit] |-> context_valid(
        start_context
    ))
    else begin
      failures++;
      $error("unit %0d started a phase on context %0d", unit, start_context);
    end

    // A context's barrier: nothing out, nothing issuing and every earlier phase done, its done
    // pulse at the latest in this cycle
    a_barrier :
    assert property (@(posedge clk) disable iff (!rst_n) start[unit] && context_valid(
        start_context
    ) |-> outstanding[start_context] == '0 && own_count[start_context] == '0 && !context_issuing[
        start_context] && (!busy_q[LINE_UNIT][start_context] ||
                           (line_phase.done && line_phase.done_context == start_context)) &&
        (!busy_q[BIT_UNIT][start_context] ||
         (bit_phase.done && bit_phase.done_context == start_context)))
    else begin
      failures++;
      $error("unit %0d started on context %0d with %0d groups out or a phase still running", unit,
             start_context, outstanding[start_context]);
    end

    // Issue: one group a cycle from the cycle after the start, fields from the start
    a_issue_continuous :
    assert property (@(posedge clk) disable iff (!rst_n) issue[unit] == open_q[unit])
    else begin
      failures++;
      $error("unit %0d issue %b, expected %b", unit, issue[unit], open_q[unit]);
    end

    a_issue_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue[unit] |-> issued[unit].context_id == open_fields_q[unit].context_id &&
            issued[unit].job == open_fields_q[unit].job &&
            issued[unit].attempt == open_fields_q[unit].attempt &&
            issued[unit].code == open_fields_q[unit].code &&
            issued[unit].from_channel == open_fields_q[unit].from_channel &&
            issued[unit].shortening == open_fields_q[unit].shortening &&
            issued[unit].algorithm == open_fields_q[unit].algorithm &&
            issued[unit].tau8 == open_fields_q[unit].tau8 &&
            issued[unit].lambda8 == open_fields_q[unit].lambda8 &&
            STEP_COUNT_WIDTH'(issued[unit].step) == open_sent_q[unit] &&
            group_in_order(
        issued[unit], issued[unit].step, open_fields_q[unit].code
    ) && issued[unit].group_base == step_base(
        open_fields_q[unit].code, issued[unit].step
    ))
    else begin
      failures++;
      $error("unit %0d group of step %0d has fields %p", unit, issued[unit].step, issued[unit]);
    end

    // One algorithm for every group of a phase, whatever the phase before it ran
    logic       issue_previous;
    algorithm_e algorithm_previous;

    always_ff @(posedge clk) begin
      issue_previous <= rst_n && issue[unit];
      algorithm_previous <= issued[unit].algorithm;
    end

    a_issue_algorithm :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue[unit] && !issued[unit].first |-> issue_previous &&
            issued[unit].algorithm == algorithm_previous)
    else begin
      failures++;
      $error("unit %0d group of step %0d changed algorithm within its phase", unit,
             issued[unit].step);
    end

    a_issue_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        issuing[unit] == issue[unit] && issue_last[unit] == (issue[unit] && issued[unit].last))
    else begin
      failures++;
      $error("unit %0d issuing or issue_last out of step with its groups", unit);
    end

    // The group before the last, which is when the launcher decides on the next phase
    logic [STEP_COUNT_WIDTH-1:0] issued_steps;
    logic                        before_last;

    assign issued_steps = code_steps(issued[unit].code);
    assign before_last = issue[unit] && !issued[unit].last &&
        STEP_COUNT_WIDTH'(issued[unit].step) + STEP_COUNT_WIDTH'(2) == issued_steps;

    a_issue_next_last :
    assert property (@(posedge clk) disable iff (!rst_n) issue_next_last[unit] == before_last)
    else begin
      failures++;
      $error("unit %0d issue_next_last out of step with its groups", unit);
    end
    a_next_last_then_last :
    assert property (@(posedge clk) disable iff (!rst_n) issue_next_last[unit] |=> issue_last[unit])
    else begin
      failures++;
      $error("unit %0d issue_next_last not followed by its last group", unit);
    end

    // Returns: on a context that this unit runs, in step order, never ahead of issue
    a_return_order :
    assert property (@(posedge clk) disable iff (!rst_n) returned[unit] |-> context_valid(
        back[unit].context_id
    ) && busy_q[unit][back[unit].context_id] &&
        back_q[back[unit].context_id] < sent_q[back[unit].context_id] &&
        back[unit].code == phase_code_q[back[unit].context_id] && group_in_order(
        back[unit],
        STEP_INDEX_WIDTH'(back_q[back[unit].context_id]),
        phase_code_q[back[unit].context_id]
    ))
    else begin
      failures++;
      $error("unit %0d group of step %0d came back out of order on context %0d", unit,
             back[unit].step, back[unit].context_id);
    end

    // Done exactly one cycle after the last group of a phase came back, on its context
    a_done_timing :
    assert property (@(posedge clk) disable iff (!rst_n)
        done[unit] == expect_done_q[unit] &&
        (!done[unit] || done_context[unit] == expect_context_q[unit]))
    else begin
      failures++;
      $error("unit %0d done %b on context %0d, expected %b on context %0d", unit, done[unit],
             done_context[unit], expect_done_q[unit], expect_context_q[unit]);
    end

    a_done_count_zero :
    assert property (@(posedge clk) disable iff (!rst_n) done[unit] |-> context_valid(
        done_context[unit]
    ) && outstanding[done_context[unit]] == '0 && busy_q[unit][done_context[unit]])
    else begin
      failures++;
      $error("unit %0d done on context %0d with %0d groups out", unit, done_context[unit],
             outstanding[done_context[unit]]);
    end

    // One phase issuing and the one before it draining
    logic draining;

    always_comb begin
      draining = 1'b0;
      for (int unsigned ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin
        if (busy_q[unit][ctx] && !(issue[unit] && 32'(issued[unit].context_id) == ctx)) begin
          draining = 1'b1;
        end
      end
    end

    c_back_to_back :
    cover property (@(posedge clk) disable iff (!rst_n) accepted[unit] && issue_last[unit]);

    c_issue_while_draining :
    cover property (@(posedge clk) disable iff (!rst_n) issue[unit] && draining);

    c_algorithm_switch :
    cover property (@(posedge clk) disable iff (!rst_n)
        accepted[unit] && issue_last[unit] &&
            start_fields[unit].algorithm != issued[unit].algorithm);
  end

  a_bit_not_from_channel :
  assert property (@(posedge clk) disable iff (!rst_n) bit_phase.start |-> !bit_phase.from_channel)
  else begin
    failures++;
    $error("bit phase marked from_channel");
  end

  c_three_contexts :
  cover property (@(posedge clk) disable iff (!rst_n) &context_busy);

  // The channel ring has one writer at a time: no load while a first line phase reads it
  logic chan_read_busy;

  assign chan_read_busy = line_issue && line_group.from_channel;

  a_channel_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_valid && chan_read_busy))
  else begin
    failures++;
    $error("load group into the channel ring while a first line phase reads it");
  end

  // Channel LLR memory read of every bit group
  a_chan_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_rd_en == bit_issue &&
      (!bit_issue || (chan_rd_addr == {bit_group.job, bit_group.step} && chan_rd_group == bit_group)))
  else begin
    failures++;
    $error("channel LLR read out of step with the bit groups");
  end

  // Rings: one mover at a time, a whole turn per phase, home at every start and done
  logic  [      RING_COUNT-1:0] ring_move;
  logic  [      RING_COUNT-1:0] ring_last;
  logic  [      RING_COUNT-1:0] ring_conflict;
  code_e                        ring_code     [RING_COUNT];
  logic  [      RING_COUNT-1:0] ring_loading;
  logic  [STEP_COUNT_WIDTH-1:0] ring_moves    [RING_COUNT];

  assign ring_move[CHAN_RING]     = chan_move;
  assign ring_last[CHAN_RING]     = chan_last;
  assign ring_code[CHAN_RING]     = chan_code;
  assign ring_conflict[CHAN_RING] = chan_load_move && chan_read_move;

  for (genvar ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin : g_ring_context
    assign ring_move[LLR_RING+ctx] = llr_move[ctx];
    assign ring_last[LLR_RING+ctx] = llr_last[ctx];
    assign ring_code[LLR_RING+ctx] = llr_code[ctx];
    assign ring_conflict[LLR_RING+ctx] = llr_write_move[ctx] && llr_read_move[ctx];
    assign ring_move[MSG_RING+ctx] = msg_move[ctx];
    assign ring_last[MSG_RING+ctx] = msg_last[ctx];
    assign ring_code[MSG_RING+ctx] = msg_code[ctx];
    assign ring_conflict[MSG_RING+ctx] = msg_write_move[ctx] && msg_read_move[ctx];
  end

  // Moves follow the group that caused them: a written ring the returning group's code, a read
  // ring the issuing phase's code
  a_move_codes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!chan_load_move || (chan_code == load_group.code && chan_last == load_group.last)) &&
      (!chan_read_move || (chan_code == line_group.code && chan_last == line_group.last)))
  else begin
    failures++;
    $error("channel ring moved with the code or last flag of another group");
  end

  for (genvar ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin : g_move_code
    a_context_move_codes :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!llr_write_move[ctx] || llr_code[ctx] == bit_return_group.code) &&
        (!llr_read_move[ctx] || llr_code[ctx] == line_group.code) &&
        (!msg_write_move[ctx] || msg_code[ctx] == line_return_group.code) &&
        (!msg_read_move[ctx] || msg_code[ctx] == bit_group.code))
    else begin
      failures++;
      $error("a ring of context %0d moved with another group's code", ctx);
    end
  end

  // A channel ring part way through a load need not be home at done
  logic loading_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading_q <= 1'b0;
    end else if (chan_load_move) begin
      loading_q <= !chan_last;
    end
  end

  for (genvar ring = 0; ring < RING_COUNT; ring++) begin : g_ring
    logic  [STEP_COUNT_WIDTH-1:0] moves_q;
    code_e                        turn_code_q;
    logic  [STEP_COUNT_WIDTH-1:0] ring_steps;

    assign ring_steps = code_steps(ring_code[ring]);
    assign ring_moves[ring] = moves_q;
    assign ring_loading[ring] = ring == CHAN_RING && loading_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        moves_q     <= '0;
        turn_code_q <= CODE_63_45;
      end else if (ring_move[ring]) begin
        moves_q     <= ring_last[ring] ? '0 : moves_q + 1'b1;
        turn_code_q <= ring_code[ring];
      end
    end

    a_one_mover :
    assert property (@(posedge clk) disable iff (!rst_n) !ring_conflict[ring])
    else begin
      failures++;
      $error("ring %0d moved by two streams in one cycle", ring);
    end

    a_turn_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_move[ring] |-> (ring_last[ring] ? moves_q == ring_steps - 1'b1 :
                                               moves_q < ring_steps - 1'b1))
    else begin
      failures++;
      $error("ring %0d move %0d of its turn is marked last %b", ring, moves_q, ring_last[ring]);
    end

    a_turn_code :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_move[ring] && moves_q != '0 |-> ring_code[ring] == turn_code_q)
    else begin
      failures++;
      $error("ring %0d changed code part way through a turn", ring);
    end
  end

  // The rings of a context are home when one of its phases starts or is done
  function automatic logic context_home(logic [CONTEXT_WIDTH-1:0] context_id, logic with_channel);
    return ring_moves[LLR_RING+32'(context_id)] == '0 && ring_moves[MSG_RING+32'(context_id)] == '0 &&
        (!with_channel || (ring_moves[CHAN_RING] == '0 && !ring_loading[CHAN_RING]));
  endfunction

  a_home_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) (!line_accepted || !context_valid(
      line_phase.context_id
  ) || context_home(
      line_phase.context_id, line_phase.from_channel
  )) && (!bit_accepted || !context_valid(
      bit_phase.context_id
  ) || context_home(
      bit_phase.context_id, 1'b0
  )))
  else begin
    failures++;
    $error("phase starts on a ring that is not home");
  end

  a_home_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) (!line_phase.done || !context_valid(
      line_phase.done_context
  ) || context_home(
      line_phase.done_context, 1'b0
  )) && (!bit_phase.done || !context_valid(
      bit_phase.done_context
  ) || context_home(
      bit_phase.done_context, 1'b0
  )) && (!line_phase.done || !context_valid(
      line_phase.done_context
  ) || !from_channel_q[line_phase.done_context] || ring_moves[CHAN_RING] == '0 ||
      ring_loading[CHAN_RING]))
  else begin
    failures++;
    $error("a ring of the finished phase's context is not home at done");
  end

  // Parity of the words each producer hands in, per lane
  logic [LANE_COUNT-1:0] load_odd;
  logic [LANE_COUNT-1:0] line_return_odd;
  logic [LANE_COUNT-1:0] bit_return_odd;

  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_producer_lane
    assign load_odd[lane] = load_group.lane_valid[lane] && ^{load_chan.llr[lane], load_chan.parity[lane]};
    assign line_return_odd[lane] = line_return_group.lane_valid[lane] &&
        ^{line_msg.msg[lane], line_msg.parity[lane]};
    assign bit_return_odd[lane] = bit_return_group.lane_valid[lane] &&
        ^{vnu_llr.llr[lane], vnu_llr.parity[lane]};
  end

  // The waiting injections take the lane from the low position bits
  a_group_base_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!load_valid || load_group.group_base[LANE_INDEX_WIDTH-1:0] == '0) &&
      (!line_return || line_return_group.group_base[LANE_INDEX_WIDTH-1:0] == '0) &&
      (!bit_return || bit_return_group.group_base[LANE_INDEX_WIDTH-1:0] == '0))
  else begin
    failures++;
    $error("a written group has a base that is not a multiple of %0d", LANE_COUNT);
  end

  // Injection and parity, per ring. The channel ring takes every context field.
  logic [RING_COUNT-1:0] ring_clean;

  for (genvar ring = 0; ring < RING_COUNT; ring++) begin : g_parity
    localparam int unsigned CONTEXT = ring == CHAN_RING ? 0 : (ring - 1) % CONTEXT_COUNT;
    localparam store_e STORE = ring == CHAN_RING ? STORE_CHAN : ring < MSG_RING ? STORE_LLR : STORE_MSG;

    logic                  write;
    logic                  write_first;
    logic                  write_last;
    logic [ POS_WIDTH-1:0] write_base;
    logic [LANE_COUNT-1:0] write_lanes;
    logic [LANE_COUNT-1:0] invert;
    logic [LANE_COUNT-1:0] producer_odd;
    logic                  named;
    logic                  at_once;
    logic                  arm;

    if (STORE == STORE_CHAN) begin : g_chan
      assign write        = chan_load_move;
      assign write_first  = load_group.first;
      assign write_last   = load_group.last;
      assign write_base   = load_group.group_base;
      assign write_lanes  = load_group.lane_valid;
      assign invert       = chan_invert;
      assign producer_odd = load_odd;
      assign named        = inject.store == STORE;
    end else if (STORE == STORE_LLR) begin : g_llr
      assign write        = llr_write_move[CONTEXT];
      assign write_first  = bit_return_group.first;
      assign write_last   = bit_return_group.last;
      assign write_base   = bit_return_group.group_base;
      assign write_lanes  = bit_return_group.lane_valid;
      assign invert       = llr_invert[CONTEXT];
      assign producer_odd = bit_return_odd;
      assign named        = inject.store == STORE && 32'(inject.context_id) == CONTEXT;
    end else begin : g_msg
      assign write        = msg_write_move[CONTEXT];
      assign write_first  = line_return_group.first;
      assign write_last   = line_return_group.last;
      assign write_base   = line_return_group.group_base;
      assign write_lanes  = line_return_group.lane_valid;
      assign invert       = msg_invert[CONTEXT];
      assign producer_odd = line_return_odd;
      assign named        = inject.store == STORE && 32'(inject.context_id) == CONTEXT;
    end

    assign at_once = rst_n && inject.valid && inject.at_once && named;
    assign arm = inject.valid && !inject.at_once && named;

    // Own copy of the waiting injection, matched with an adder
    logic                  waiting_q;
    logic [ POS_WIDTH-1:0] position_q;
    logic [LANE_COUNT-1:0] expected_invert;

    for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_lane
      assign expected_invert[lane] = waiting_q && write && write_lanes[lane] &&
          write_base + POS_WIDTH'(lane) == position_q;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waiting_q <= 1'b0;
      end else if (arm) begin
        waiting_q  <= 1'b1;
        position_q <= inject.index;
      end else if (|expected_invert) begin
        waiting_q <= 1'b0;
      end
    end

    a_invert_once :
    assert property (@(posedge clk) disable iff (!rst_n) invert == expected_invert)
    else begin
      failures++;
      $error("ring %0d inverted lanes %h on a write, expected %h", ring, $sampled(invert),
             $sampled(expected_invert));
    end

    a_invert_one_lane :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(invert))
    else begin
      failures++;
      $error("ring %0d inverted more than one lane", ring);
    end

    // A ring is clean once a whole turn of writes has brought even words with no injection since
    logic turn_good_q;
    logic clean_q;
    logic touched;
    logic write_good;

    assign touched    = at_once || |invert || upset_note[ring];
    assign write_good = !(|producer_odd);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        turn_good_q <= 1'b0;
        clean_q     <= 1'b0;
      end else begin
        if (write) begin
          turn_good_q <= (write_first || turn_good_q) && write_good && !touched;
        end else if (touched) begin
          turn_good_q <= 1'b0;
        end
        if (touched) begin
          clean_q <= 1'b0;
        end else if (write && write_last) begin
          clean_q <= (write_first || turn_good_q) && write_good;
        end
      end
    end

    assign ring_clean[ring] = clean_q && !upset_note[ring];

    c_at_once :
    cover property (@(posedge clk) disable iff (!rst_n) at_once);

    c_at_once_moving :
    cover property (@(posedge clk) disable iff (!rst_n) at_once && ring_move[ring]);

    c_next_write :
    cover property (@(posedge clk) disable iff (!rst_n) |invert);

    c_next_write_replaced :
    cover property (@(posedge clk) disable iff (!rst_n) arm && waiting_q);
  end

  // Taps of a clean ring show even words, and the unused taps show zero parity
  logic [LANE_COUNT-1:0][MAX_Q-1:0] line_tap_odd;
  logic [LANE_COUNT-1:0][MAX_Q-1:0] bit_tap_odd;
  logic [LANE_COUNT-1:0][MAX_Q-1:0] line_tap_unused;
  logic [LANE_COUNT-1:0][MAX_Q-1:0] bit_tap_unused;
  logic                             line_source_clean;
  logic                             bit_source_clean;

  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_tap_lane
    for (genvar k = 0; k < MAX_Q; k++) begin : g_tap
      assign line_tap_unused[lane][k] = k >= code_q(line_group.code);
      assign bit_tap_unused[lane][k] = k >= code_q(bit_group.code);
      assign line_tap_odd[lane][k] = line_taps.group.lane_valid[lane] && !line_tap_unused[lane][k] &&
          ^{line_taps.taps[lane][k], line_taps.parity[lane][k]};
      assign bit_tap_odd[lane][k] = bit_taps.group.lane_valid[lane] && !bit_tap_unused[lane][k] &&
          ^{bit_taps.taps[lane][k], bit_taps.parity[lane][k]};
    end
  end

  assign line_source_clean = line_group.from_channel ? ring_clean[CHAN_RING] : context_valid(
      line_group.context_id
  ) && ring_clean[LLR_RING+32'(line_group.context_id)];
  assign bit_source_clean = context_valid(
      bit_group.context_id
  ) && ring_clean[MSG_RING+32'(bit_group.context_id)];

  a_line_parity_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_issue && line_source_clean |-> line_tap_odd == '0)
  else begin
    failures++;
    $error("line step %0d reads odd words %h from a clean ring", $sampled(line_group.step),
           $sampled(line_tap_odd));
  end

  a_bit_parity_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      bit_issue && bit_source_clean |-> bit_tap_odd == '0)
  else begin
    failures++;
    $error("bit step %0d reads odd words %h from a clean ring", $sampled(bit_group.step),
           $sampled(bit_tap_odd));
  end

  a_unused_tap_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!line_issue || (line_taps.parity & line_tap_unused) == '0) &&
      (!bit_issue || (bit_taps.parity & bit_tap_unused) == '0))
  else begin
    failures++;
    $error("a tap past q carries a parity bit");
  end

  c_line_clean_read :
  cover property (@(posedge clk) disable iff (!rst_n) line_issue && line_source_clean);

  c_bit_clean_read :
  cover property (@(posedge clk) disable iff (!rst_n) bit_issue && bit_source_clean);

  // Loader group fields that no property looks at
  logic unused_fields;
  assign unused_fields = ^load_group;

endmodule

bind acf_mem_rings acf_mem_rings_chk u_chk (.*);

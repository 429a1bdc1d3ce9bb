// Assertions for the working-state rings and the ring controller
module acf_mem_rings_chk
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        phase_start,
    input logic                        phase_line_active,
    input logic  [  CONTEXT_WIDTH-1:0] phase_line_context,
    input logic                        phase_line_first,
    input code_e                       phase_line_code,
    input logic                        phase_bit_active,
    input logic  [  CONTEXT_WIDTH-1:0] phase_bit_context,
    input logic  [JOB_INDEX_WIDTH-1:0] phase_bit_job,
    input code_e                       phase_bit_code,
    input logic                        phase_done,

    input logic   load_valid,
    input group_t load_group,
    input code_e  load_code,
    input logic   line_return,
    input group_t line_return_group,
    input logic   bit_return,
    input group_t bit_return_group,
    input logic   line_issue,
    input group_t line_group,
    input logic   bit_issue,
    input group_t bit_group,

    input logic  [CONTEXT_COUNT-1:0] chan_load_move,
    input logic  [CONTEXT_COUNT-1:0] chan_read_move,
    input logic  [CONTEXT_COUNT-1:0] chan_move,
    input logic  [CONTEXT_COUNT-1:0] chan_last,
    input code_e                     chan_code     [CONTEXT_COUNT],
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

    input logic [CONTEXT_COUNT-1:0][LANE_COUNT-1:0] chan_invert,
    input logic [CONTEXT_COUNT-1:0][LANE_COUNT-1:0] llr_invert,
    input logic [CONTEXT_COUNT-1:0][LANE_COUNT-1:0] msg_invert,

    // Bound with the unit's own modports, which the checker only reads
    acf_inject_if.sink  inject,
    acf_chan_if.sink    load_chan,
    acf_msg_if.sink     line_msg,
    acf_llr_if.sink     vnu_llr,
    acf_tap_if.ring     line_taps,
    acf_msg_tap_if.ring bit_taps
);

  localparam int unsigned RING_COUNT = 3 * CONTEXT_COUNT;

  // Failures seen, read by unit testbenches
  int unsigned                        failures = 0;

  // Slot bookkeeping
  logic                               slot_open_q;
  logic                               slot_busy;
  logic        [STEP_COUNT_WIDTH-1:0] line_steps;
  logic        [STEP_COUNT_WIDTH-1:0] bit_steps;
  logic        [STEP_COUNT_WIDTH-1:0] line_sent_q;
  logic        [STEP_COUNT_WIDTH-1:0] bit_sent_q;
  logic        [STEP_COUNT_WIDTH-1:0] line_back_q;
  logic        [STEP_COUNT_WIDTH-1:0] bit_back_q;

  assign slot_busy  = phase_start || slot_open_q;
  assign line_steps = code_steps(phase_line_code);
  assign bit_steps  = code_steps(phase_bit_code);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_open_q <= 1'b0;
      line_sent_q <= '0;
      bit_sent_q  <= '0;
      line_back_q <= '0;
      bit_back_q  <= '0;
    end else begin
      if (phase_start) begin
        slot_open_q <= 1'b1;
        line_sent_q <= STEP_COUNT_WIDTH'(line_issue);
        bit_sent_q  <= STEP_COUNT_WIDTH'(bit_issue);
        line_back_q <= '0;
        bit_back_q  <= '0;
      end else begin
        if (phase_done) slot_open_q <= 1'b0;
        line_sent_q <= line_sent_q + STEP_COUNT_WIDTH'(line_issue);
        bit_sent_q  <= bit_sent_q + STEP_COUNT_WIDTH'(bit_issue);
        line_back_q <= line_back_q + STEP_COUNT_WIDTH'(line_return);
        bit_back_q  <= bit_back_q + STEP_COUNT_WIDTH'(bit_return);
      end
    end
  end

  // Slot handshake
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) phase_start |-> !slot_open_q)
  else begin
    failures++;
    $error("slot started before the previous one was done");
  end

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) phase_done |-> slot_open_q ##1 !phase_done)
  else begin
    failures++;
    $error("done outside a slot or longer than one cycle");
  end

  a_fields_stable :
  assert property (@(posedge clk) disable iff (!rst_n) slot_open_q |-> $stable(
      {
        phase_line_active,
        phase_line_context,
        phase_line_first,
        phase_line_code,
        phase_bit_active,
        phase_bit_context,
        phase_bit_job,
        phase_bit_code
      }
  ))
  else begin
    failures++;
    $error("phase fields changed between start and done");
  end

  a_contexts_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_start && phase_line_active && phase_bit_active |-> phase_line_context != phase_bit_context)
  else begin
    failures++;
    $error("line and bit phases of one slot on context %0d", phase_line_context);
  end

  // Issue
  a_line_issue_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_issue |-> slot_busy && phase_line_active && (phase_start || line_sent_q < line_steps))
  else begin
    failures++;
    $error("line group issued outside its phase");
  end

  a_bit_issue_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      bit_issue |-> slot_busy && phase_bit_active && (phase_start || bit_sent_q < bit_steps))
  else begin
    failures++;
    $error("bit group issued outside its phase");
  end

  a_line_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_issue |-> line_group.context_id == phase_line_context &&
          STEP_COUNT_WIDTH'(line_group.step) == (phase_start ? '0 : line_sent_q))
  else begin
    failures++;
    $error("line group of step %0d issued out of order", line_group.step);
  end

  a_bit_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      bit_issue |-> bit_group.context_id == phase_bit_context &&
          STEP_COUNT_WIDTH'(bit_group.step) == (phase_start ? '0 : bit_sent_q))
  else begin
    failures++;
    $error("bit group of step %0d issued out of order", bit_group.step);
  end

  // Returning groups: in step order, on the phase's context, never ahead of issue
  a_line_return_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_return |-> slot_open_q && phase_line_active && line_back_q < line_sent_q &&
          line_return_group.context_id == phase_line_context &&
          STEP_COUNT_WIDTH'(line_return_group.step) == line_back_q &&
          line_return_group.first == (line_back_q == '0) &&
          line_return_group.last == (line_back_q == line_steps - 1'b1))
  else begin
    failures++;
    $error("line group of step %0d came back out of order", line_return_group.step);
  end

  a_bit_return_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      bit_return |-> slot_open_q && phase_bit_active && bit_back_q < bit_sent_q &&
          bit_return_group.context_id == phase_bit_context &&
          STEP_COUNT_WIDTH'(bit_return_group.step) == bit_back_q &&
          bit_return_group.first == (bit_back_q == '0) &&
          bit_return_group.last == (bit_back_q == bit_steps - 1'b1))
  else begin
    failures++;
    $error("bit group of step %0d came back out of order", bit_return_group.step);
  end

  a_done_all_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_done |-> (phase_line_active ? line_back_q == line_steps && line_sent_q == line_steps :
                                          line_sent_q == '0) &&
          (phase_bit_active ? bit_back_q == bit_steps && bit_sent_q == bit_steps : bit_sent_q == '0))
  else begin
    failures++;
    $error("done with %0d of %0d line and %0d of %0d bit groups back", line_back_q, line_sent_q,
           bit_back_q, bit_sent_q);
  end

  // Loads never touch a channel ring that the running slot reads
  a_load_outside_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid |-> !(slot_busy && phase_line_active && phase_line_first &&
                       phase_line_context == load_group.context_id))
  else begin
    failures++;
    $error("load into channel ring %0d while the slot reads it", load_group.context_id);
  end

  // Rings: one mover at a time, a whole turn per phase and home at every done
  logic  [      RING_COUNT-1:0] ring_move;
  logic  [      RING_COUNT-1:0] ring_last;
  logic  [      RING_COUNT-1:0] ring_conflict;
  code_e                        ring_code     [RING_COUNT];
  logic  [      RING_COUNT-1:0] ring_loading;
  logic  [STEP_COUNT_WIDTH-1:0] ring_moves    [RING_COUNT];

  for (genvar ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin : g_context
    assign ring_move[ctx] = chan_move[ctx];
    assign ring_last[ctx] = chan_last[ctx];
    assign ring_code[ctx] = chan_code[ctx];
    assign ring_conflict[ctx] = chan_load_move[ctx] && chan_read_move[ctx];
    assign ring_move[CONTEXT_COUNT+ctx] = llr_move[ctx];
    assign ring_last[CONTEXT_COUNT+ctx] = llr_last[ctx];
    assign ring_code[CONTEXT_COUNT+ctx] = llr_code[ctx];
    assign ring_conflict[CONTEXT_COUNT+ctx] = llr_write_move[ctx] && llr_read_move[ctx];
    assign ring_move[2*CONTEXT_COUNT+ctx] = msg_move[ctx];
    assign ring_last[2*CONTEXT_COUNT+ctx] = msg_last[ctx];
    assign ring_code[2*CONTEXT_COUNT+ctx] = msg_code[ctx];
    assign ring_conflict[2*CONTEXT_COUNT+ctx] = msg_write_move[ctx] && msg_read_move[ctx];
  end

  // A channel ring part way through a load need not be home at done
  for (genvar ring = 0; ring < RING_COUNT; ring++) begin : g_ring
    logic  [STEP_COUNT_WIDTH-1:0] moves_q;
    code_e                        turn_code_q;
    logic  [STEP_COUNT_WIDTH-1:0] ring_steps;

    assign ring_steps = code_steps(ring_code[ring]);
    assign ring_moves[ring] = moves_q;

    if (ring < CONTEXT_COUNT) begin : g_load
      logic loading_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          loading_q <= 1'b0;
        end else if (chan_load_move[ring]) begin
          loading_q <= !chan_last[ring];
        end
      end

      assign ring_loading[ring] = loading_q;
    end else begin : g_no_load
      assign ring_loading[ring] = 1'b0;
    end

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

    a_home_at_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        phase_done |-> moves_q == '0 || ring_loading[ring])
    else begin
      failures++;
      $error("ring %0d is %0d moves from home at done", ring, moves_q);
    end
  end

  // Every ring the slot uses is home when it starts
  a_home_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_start |-> (!phase_line_active ||
                       ring_moves[(phase_line_first ? 0 : CONTEXT_COUNT) + phase_line_context] == '0 &&
                       ring_moves[2 * CONTEXT_COUNT + phase_line_context] == '0) &&
          (!phase_bit_active || ring_moves[2 * CONTEXT_COUNT + phase_bit_context] == '0 &&
                                ring_moves[CONTEXT_COUNT + phase_bit_context] == '0))
  else begin
    failures++;
    $error("slot starts on a ring that is not home");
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

  // Injection and parity, per ring of each context
  logic [RING_COUNT-1:0] ring_clean;

  for (genvar ring = 0; ring < RING_COUNT; ring++) begin : g_parity
    localparam int unsigned CONTEXT = ring % CONTEXT_COUNT;
    localparam store_e STORE = store_e'(ring / CONTEXT_COUNT);

    logic                  write;
    logic                  write_first;
    logic                  write_last;
    logic [ POS_WIDTH-1:0] write_base;
    logic [LANE_COUNT-1:0] write_lanes;
    logic [LANE_COUNT-1:0] invert;
    logic [LANE_COUNT-1:0] producer_odd;
    logic                  at_once;
    logic                  arm;

    if (STORE == STORE_CHAN) begin : g_chan
      assign write        = chan_load_move[CONTEXT];
      assign write_first  = load_group.first;
      assign write_last   = load_group.last;
      assign write_base   = load_group.group_base;
      assign write_lanes  = load_group.lane_valid;
      assign invert       = chan_invert[CONTEXT];
      assign producer_odd = load_odd;
    end else if (STORE == STORE_LLR) begin : g_llr
      assign write        = llr_write_move[CONTEXT];
      assign write_first  = bit_return_group.first;
      assign write_last   = bit_return_group.last;
      assign write_base   = bit_return_group.group_base;
      assign write_lanes  = bit_return_group.lane_valid;
      assign invert       = llr_invert[CONTEXT];
      assign producer_odd = bit_return_odd;
    end else begin : g_msg
      assign write        = msg_write_move[CONTEXT];
      assign write_first  = line_return_group.first;
      assign write_last   = line_return_group.last;
      assign write_base   = line_return_group.group_base;
      assign write_lanes  = line_return_group.lane_valid;
      assign invert       = msg_invert[CONTEXT];
      assign producer_odd = line_return_odd;
    end

    assign at_once = rst_n && inject.valid && inject.at_once && inject.store == STORE &&
        32'(inject.context_id) == CONTEXT;
    assign arm = inject.valid && !inject.at_once && inject.store == STORE &&
        32'(inject.context_id) == CONTEXT;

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

    assign touched    = at_once || |invert;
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

    assign ring_clean[ring] = clean_q;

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
      assign line_tap_unused[lane][k] = k >= code_q(phase_line_code);
      assign bit_tap_unused[lane][k] = k >= code_q(phase_bit_code);
      assign line_tap_odd[lane][k] = line_taps.group.lane_valid[lane] && !line_tap_unused[lane][k] &&
          ^{line_taps.taps[lane][k], line_taps.parity[lane][k]};
      assign bit_tap_odd[lane][k] = bit_taps.group.lane_valid[lane] && !bit_tap_unused[lane][k] &&
          ^{bit_taps.taps[lane][k], bit_taps.parity[lane][k]};
    end
  end

  assign line_source_clean = ring_clean[(phase_line_first?0 : CONTEXT_COUNT)+phase_line_context];
  assign bit_source_clean  = ring_clean[2*CONTEXT_COUNT+phase_bit_context];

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

  // Group fields that no property looks at
  logic unused_fields;
  assign unused_fields = ^{load_code, load_group, line_return_group, bit_return_group, line_group, bit_group};

endmodule

bind acf_mem_rings acf_mem_rings_chk u_chk (.*);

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
    input code_e                     msg_code      [CONTEXT_COUNT]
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

  // Group fields that no property looks at
  logic unused_fields;
  assign unused_fields = ^{load_code, load_group, line_return_group, bit_return_group, line_group, bit_group};

endmodule

bind acf_mem_rings acf_mem_rings_chk u_chk (.*);

// Working state of the iterative path: per context a channel ring, a working LLR ring and a line
// message ring, each read through fixed tap wires at its head. A ring moves once for every group it
// serves, either when the ring controller issues a group that reads it or when a unit returns a
// group that writes it, so every ring is home again at the end of each phase whatever the latency.
// Every slot keeps the producer's parity bit beside its word, and STATE_INJECT can invert one.
module acf_mem_rings
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    acf_phase_if.ring   phase,
    acf_chan_if.sink    load_chan,
    acf_tap_if.ring     line_taps,
    acf_msg_if.sink     line_msg,
    acf_msg_tap_if.ring bit_taps,
    acf_llr_if.sink     vnu_llr,
    acf_inject_if.sink  inject,

    // Channel LLR memory read for each issued bit group, same cycle as bit_taps.valid
    output logic                         chan_rd_en,
    output logic   [CHAN_ADDR_WIDTH-1:0] chan_rd_addr,
    output group_t                       chan_rd_group
);

  // Slot fields
  logic                        phase_start;
  logic                        phase_line_active;
  logic  [  CONTEXT_WIDTH-1:0] phase_line_context;
  logic                        phase_line_first;
  code_e                       phase_line_code;
  logic                        phase_bit_active;
  logic  [  CONTEXT_WIDTH-1:0] phase_bit_context;
  logic  [JOB_INDEX_WIDTH-1:0] phase_bit_job;
  logic  [  ATTEMPT_WIDTH-1:0] phase_bit_attempt;
  code_e                       phase_bit_code;
  logic                        phase_done;

  assign phase_start        = phase.start;
  assign phase_line_active  = phase.line_active;
  assign phase_line_context = phase.line_context;
  assign phase_line_first   = phase.line_first;
  assign phase_line_code    = phase.line_code;
  assign phase_bit_active   = phase.bit_active;
  assign phase_bit_context  = phase.bit_context;
  assign phase_bit_job      = phase.bit_job;
  assign phase_bit_attempt  = phase.bit_attempt;
  assign phase_bit_code     = phase.bit_code;
  assign phase_done         = phase.done;

  // Incoming groups
  logic   load_valid;
  group_t load_group;
  code_e  load_code;
  logic   line_return;
  group_t line_return_group;
  logic   bit_return;
  group_t bit_return_group;

  assign load_valid        = load_chan.valid;
  assign load_group        = load_chan.group;
  assign load_code         = load_chan.meta.code;
  assign line_return       = line_msg.valid;
  assign line_return_group = line_msg.group;
  assign bit_return        = vnu_llr.valid;
  assign bit_return_group  = vnu_llr.group;

  // Injection, gated by reset so that a pulse in a reset cycle is dropped
  logic                 inject_at_once;
  logic                 inject_next_write;
  logic [POS_WIDTH-1:0] inject_index;

  assign inject_at_once    = rst_n && inject.valid && inject.at_once;
  assign inject_next_write = inject.valid && !inject.at_once;
  assign inject_index      = inject.index;

  // Ring controller
  logic   line_issue;
  group_t line_group;
  logic   bit_issue;
  group_t bit_group;

  acf_mem_ring_ctl u_ctl (
      .clk          (clk),
      .rst_n        (rst_n),
      .phase        (phase),
      .line_return  (line_return),
      .bit_return   (bit_return),
      .line_issue   (line_issue),
      .line_group   (line_group),
      .bit_issue    (bit_issue),
      .bit_group    (bit_group),
      .chan_rd_en   (chan_rd_en),
      .chan_rd_addr (chan_rd_addr),
      .chan_rd_group(chan_rd_group)
  );

  // Rings and their taps, one set per context
  logic  [CONTEXT_COUNT-1:0]                                     chan_load_move;
  logic  [CONTEXT_COUNT-1:0]                                     chan_read_move;
  logic  [CONTEXT_COUNT-1:0]                                     chan_move;
  logic  [CONTEXT_COUNT-1:0]                                     chan_last;
  code_e                                                         chan_code         [CONTEXT_COUNT];
  logic  [CONTEXT_COUNT-1:0]                                     llr_write_move;
  logic  [CONTEXT_COUNT-1:0]                                     llr_read_move;
  logic  [CONTEXT_COUNT-1:0]                                     llr_move;
  logic  [CONTEXT_COUNT-1:0]                                     llr_last;
  code_e                                                         llr_code          [CONTEXT_COUNT];
  logic  [CONTEXT_COUNT-1:0]                                     msg_write_move;
  logic  [CONTEXT_COUNT-1:0]                                     msg_read_move;
  logic  [CONTEXT_COUNT-1:0]                                     msg_move;
  logic  [CONTEXT_COUNT-1:0]                                     msg_last;
  code_e                                                         msg_code          [CONTEXT_COUNT];
  logic  [CONTEXT_COUNT-1:0][LANE_COUNT-1:0]                     chan_invert;
  logic  [CONTEXT_COUNT-1:0][LANE_COUNT-1:0]                     llr_invert;
  logic  [CONTEXT_COUNT-1:0][LANE_COUNT-1:0]                     msg_invert;
  logic  [CONTEXT_COUNT-1:0][     MAX_N-1:0]                     inject_slot;

  logic  [   LANE_COUNT-1:0][     MAX_Q-1:0][     LLR_WIDTH-1:0] line_source_taps  [CONTEXT_COUNT];
  logic  [   LANE_COUNT-1:0][     MAX_Q-1:0]                     line_source_parity[CONTEXT_COUNT];
  logic  [   LANE_COUNT-1:0][     MAX_Q-1:0][LINE_MSG_WIDTH-1:0] msg_taps          [CONTEXT_COUNT];
  logic  [   LANE_COUNT-1:0][     MAX_Q-1:0]                     msg_tap_parity    [CONTEXT_COUNT];

  for (genvar ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin : g_context
    localparam logic [CONTEXT_WIDTH-1:0] CONTEXT_ID = CONTEXT_WIDTH'(ctx);

    logic [     MAX_N-1:0][CHAN_LLR_WIDTH-1:0]                   chan_slots;
    logic [     MAX_N-1:0][     LLR_WIDTH-1:0]                   llr_slots;
    logic [     MAX_N-1:0][LINE_MSG_WIDTH-1:0]                   msg_slots;
    logic [     MAX_N-1:0]                                       chan_parity;
    logic [     MAX_N-1:0]                                       llr_parity;
    logic [     MAX_N-1:0]                                       msg_parity;
    logic [     MAX_N-1:0][  CHAN_LLR_WIDTH:0]                   chan_stored;
    logic [     MAX_N-1:0][       LLR_WIDTH:0]                   llr_stored;
    logic [     MAX_N-1:0][  LINE_MSG_WIDTH:0]                   msg_stored;
    logic [LANE_COUNT-1:0][         MAX_Q-1:0][CHAN_LLR_WIDTH:0] chan_taps;
    logic [LANE_COUNT-1:0][         MAX_Q-1:0][     LLR_WIDTH:0] llr_taps;
    logic [LANE_COUNT-1:0][         MAX_Q-1:0][LINE_MSG_WIDTH:0] msg_stored_taps;

    // At-once flips: one slot decoder per context, shared by its three rings
    logic                                                        at_once_hit;
    logic [     MAX_N-1:0]                                       chan_flip;
    logic [     MAX_N-1:0]                                       llr_flip;
    logic [     MAX_N-1:0]                                       msg_flip;

    assign at_once_hit = inject_at_once && inject.context_id == CONTEXT_ID;

    for (genvar slot = 0; slot < MAX_N; slot++) begin : g_decode
      assign inject_slot[ctx][slot] = at_once_hit && inject_index == POS_WIDTH'(slot);
    end

    assign chan_flip = inject.store == STORE_CHAN ? inject_slot[ctx] : '0;
    assign llr_flip  = inject.store == STORE_LLR ? inject_slot[ctx] : '0;
    assign msg_flip  = inject.store == STORE_MSG ? inject_slot[ctx] : '0;

    // Next-write injections waiting for their position
    logic chan_arm;
    logic llr_arm;
    logic msg_arm;

    assign chan_arm = inject_next_write && inject.context_id == CONTEXT_ID && inject.store == STORE_CHAN;
    assign llr_arm  = inject_next_write && inject.context_id == CONTEXT_ID && inject.store == STORE_LLR;
    assign msg_arm  = inject_next_write && inject.context_id == CONTEXT_ID && inject.store == STORE_MSG;

    acf_mem_ring_inject u_chan_inject (
        .clk     (clk),
        .rst_n   (rst_n),
        .arm     (chan_arm),
        .position(inject_index),
        .write   (chan_load_move[ctx]),
        .group   (load_group),
        .invert  (chan_invert[ctx])
    );

    acf_mem_ring_inject u_llr_inject (
        .clk     (clk),
        .rst_n   (rst_n),
        .arm     (llr_arm),
        .position(inject_index),
        .write   (llr_write_move[ctx]),
        .group   (bit_return_group),
        .invert  (llr_invert[ctx])
    );

    acf_mem_ring_inject u_msg_inject (
        .clk     (clk),
        .rst_n   (rst_n),
        .arm     (msg_arm),
        .position(inject_index),
        .write   (msg_write_move[ctx]),
        .group   (line_return_group),
        .invert  (msg_invert[ctx])
    );

    for (genvar slot = 0; slot < MAX_N; slot++) begin : g_stored
      assign chan_stored[slot] = {chan_parity[slot], chan_slots[slot]};
      assign llr_stored[slot]  = {llr_parity[slot], llr_slots[slot]};
      assign msg_stored[slot]  = {msg_parity[slot], msg_slots[slot]};
    end

    // Channel ring: the loader writes it, the first line phase reads it
    assign chan_load_move[ctx] = load_valid && load_group.context_id == CONTEXT_ID;
    assign chan_read_move[ctx] = line_issue && phase_line_first && phase_line_context == CONTEXT_ID;
    assign chan_move[ctx] = chan_load_move[ctx] || chan_read_move[ctx];
    assign chan_last[ctx] = chan_load_move[ctx] ? load_group.last : line_group.last;
    assign chan_code[ctx] = chan_load_move[ctx] ? load_code : phase_line_code;

    acf_mem_ring #(
        .WIDTH(CHAN_LLR_WIDTH)
    ) u_chan_ring (
        .clk         (clk),
        .move        (chan_move[ctx]),
        .last        (chan_last[ctx]),
        .code        (chan_code[ctx]),
        .write_lanes (chan_load_move[ctx] ? load_group.lane_valid : '0),
        .write_data  (load_chan.llr),
        .write_parity(load_chan.parity ^ chan_invert[ctx]),
        .flip        (chan_flip),
        .slots       (chan_slots),
        .parity      (chan_parity)
    );

    acf_mem_taps #(
        .WIDTH    (CHAN_LLR_WIDTH + 1),
        .LINE_TAPS(1'b1)
    ) u_chan_taps (
        .code (phase_line_code),
        .slots(chan_stored),
        .taps (chan_taps)
    );

    // Working LLR ring: the bit phase writes it, later line phases read it
    assign llr_write_move[ctx] = bit_return && bit_return_group.context_id == CONTEXT_ID;
    assign llr_read_move[ctx] = line_issue && !phase_line_first && phase_line_context == CONTEXT_ID;
    assign llr_move[ctx] = llr_write_move[ctx] || llr_read_move[ctx];
    assign llr_last[ctx] = llr_write_move[ctx] ? bit_return_group.last : line_group.last;
    assign llr_code[ctx] = llr_write_move[ctx] ? phase_bit_code : phase_line_code;

    acf_mem_ring #(
        .WIDTH(LLR_WIDTH)
    ) u_llr_ring (
        .clk         (clk),
        .move        (llr_move[ctx]),
        .last        (llr_last[ctx]),
        .code        (llr_code[ctx]),
        .write_lanes (llr_write_move[ctx] ? bit_return_group.lane_valid : '0),
        .write_data  (vnu_llr.llr),
        .write_parity(vnu_llr.parity ^ llr_invert[ctx]),
        .flip        (llr_flip),
        .slots       (llr_slots),
        .parity      (llr_parity)
    );

    acf_mem_taps #(
        .WIDTH    (LLR_WIDTH + 1),
        .LINE_TAPS(1'b1)
    ) u_llr_taps (
        .code (phase_line_code),
        .slots(llr_stored),
        .taps (llr_taps)
    );

    // Line message ring: the line phase writes it, the bit phase reads it
    assign msg_write_move[ctx] = line_return && line_return_group.context_id == CONTEXT_ID;
    assign msg_read_move[ctx] = bit_issue && phase_bit_context == CONTEXT_ID;
    assign msg_move[ctx] = msg_write_move[ctx] || msg_read_move[ctx];
    assign msg_last[ctx] = msg_write_move[ctx] ? line_return_group.last : bit_group.last;
    assign msg_code[ctx] = msg_write_move[ctx] ? phase_line_code : phase_bit_code;

    acf_mem_ring #(
        .WIDTH(LINE_MSG_WIDTH)
    ) u_msg_ring (
        .clk         (clk),
        .move        (msg_move[ctx]),
        .last        (msg_last[ctx]),
        .code        (msg_code[ctx]),
        .write_lanes (msg_write_move[ctx] ? line_return_group.lane_valid : '0),
        .write_data  (line_msg.msg),
        .write_parity(line_msg.parity ^ msg_invert[ctx]),
        .flip        (msg_flip),
        .slots       (msg_slots),
        .parity      (msg_parity)
    );

    acf_mem_taps #(
        .WIDTH    (LINE_MSG_WIDTH + 1),
        .LINE_TAPS(1'b0)
    ) u_msg_taps (
        .code (phase_bit_code),
        .slots(msg_stored),
        .taps (msg_stored_taps)
    );

    // Channel LLRs widened to the working format for the first line phase. The two zero bits leave
    // the parity as stored.
    for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_lane
      for (genvar k = 0; k < MAX_Q; k++) begin : g_tap
        assign line_source_taps[ctx][lane][k] = phase_line_first ?
            {chan_taps[lane][k][CHAN_LLR_WIDTH-1:0], LLR_FRAC_BITS'(0)} :
            llr_taps[lane][k][LLR_WIDTH-1:0];
        assign line_source_parity[ctx][lane][k] = phase_line_first ?
            chan_taps[lane][k][CHAN_LLR_WIDTH] : llr_taps[lane][k][LLR_WIDTH];
        assign {msg_tap_parity[ctx][lane][k], msg_taps[ctx][lane][k]} = msg_stored_taps[lane][k];
      end
    end
  end

  // Tap outputs
  assign line_taps.valid = line_issue;
  assign line_taps.group = line_group;
  assign line_taps.taps   = line_source_taps[phase_line_context];
  assign line_taps.parity = line_source_parity[phase_line_context];
  assign bit_taps.valid   = bit_issue;
  assign bit_taps.group   = bit_group;
  assign bit_taps.taps    = msg_taps[phase_bit_context];
  assign bit_taps.parity  = msg_tap_parity[phase_bit_context];

  // Slot fields and inputs that only the checker looks at
  logic unused_inputs;
  assign unused_inputs = ^{
      phase_start,
      phase_line_active,
      phase_bit_active,
      phase_bit_job,
      phase_bit_attempt,
      phase_done,
      load_group,
      line_return_group,
      bit_return_group,
      load_chan.meta.job,
      load_chan.meta.shortening,
      load_chan.read0,
      vnu_llr.meta,
      vnu_llr.hard
  };

endmodule

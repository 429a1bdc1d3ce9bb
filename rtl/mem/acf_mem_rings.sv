// Working state of the iterative path: per context a working LLR ring and a line message ring, and
// one channel ring shared by all contexts, each read through fixed tap wires at its head. A ring
// moves once for every group it serves, with the issuing phase's code when the ring controller
// issues a group that reads it, or with the group's own code when a unit returns a group that
// writes it, so every ring is home again at the end of each phase whatever the latency. Every slot
// keeps the producer's parity bit beside its word, and STATE_INJECT can invert one.
module acf_mem_rings
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    acf_phase_if.ring   line_phase,
    acf_phase_if.ring   bit_phase,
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

  // Incoming groups
  logic   load_valid;
  group_t load_group;
  logic   line_return;
  group_t line_return_group;
  logic   bit_return;
  group_t bit_return_group;

  assign load_valid        = load_chan.valid;
  assign load_group        = load_chan.group;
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
  logic                                             line_accepted;
  logic                                             line_issue;
  group_t                                           line_group;
  logic                                             bit_accepted;
  logic                                             bit_issue;
  group_t                                           bit_group;
  logic   [CONTEXT_COUNT-1:0][STEP_COUNT_WIDTH-1:0] outstanding;

  acf_mem_ring_ctl u_ctl (
      .clk                (clk),
      .rst_n              (rst_n),
      .line_phase         (line_phase),
      .bit_phase          (bit_phase),
      .line_return        (line_return),
      .line_return_context(line_return_group.context_id),
      .bit_return         (bit_return),
      .bit_return_context (bit_return_group.context_id),
      .line_accepted      (line_accepted),
      .line_issue         (line_issue),
      .line_group         (line_group),
      .bit_accepted       (bit_accepted),
      .bit_issue          (bit_issue),
      .bit_group          (bit_group),
      .outstanding        (outstanding),
      .chan_rd_en         (chan_rd_en),
      .chan_rd_addr       (chan_rd_addr),
      .chan_rd_group      (chan_rd_group)
  );

  // At-once flips: one slot decoder shared by every ring, gated per ring by store and context
  logic [MAX_N-1:0] inject_slot;

  for (genvar slot = 0; slot < MAX_N; slot++) begin : g_decode
    assign inject_slot[slot] = inject_index == POS_WIDTH'(slot);
  end

  // Channel ring: the loader writes it, the first line phase of a job reads it. STATE_INJECT's
  // context field does not apply to it.
  logic                                                         chan_load_move;
  logic                                                         chan_read_move;
  logic                                                         chan_move;
  logic                                                         chan_last;
  code_e                                                        chan_code;
  logic                                                         chan_at_once;
  logic                                                         chan_arm;
  logic  [     MAX_N-1:0]                                       chan_flip;
  logic  [LANE_COUNT-1:0]                                       chan_invert;
  logic  [     MAX_N-1:0][CHAN_LLR_WIDTH-1:0]                   chan_slots;
  logic  [     MAX_N-1:0]                                       chan_parity;
  logic  [     MAX_N-1:0][  CHAN_LLR_WIDTH:0]                   chan_stored;
  logic  [LANE_COUNT-1:0][         MAX_Q-1:0][CHAN_LLR_WIDTH:0] chan_taps;

  assign chan_load_move = load_valid;
  assign chan_read_move = line_issue && line_group.from_channel;
  assign chan_move = chan_load_move || chan_read_move;
  assign chan_last = chan_load_move ? load_group.last : line_group.last;
  assign chan_code = chan_load_move ? load_group.code : line_group.code;

  assign chan_at_once = inject_at_once && inject.store == STORE_CHAN;
  assign chan_arm = inject_next_write && inject.store == STORE_CHAN;
  assign chan_flip = chan_at_once ? inject_slot : '0;

  acf_mem_ring_inject u_chan_inject (
      .clk     (clk),
      .rst_n   (rst_n),
      .arm     (chan_arm),
      .position(inject_index),
      .write   (chan_load_move),
      .group   (load_group),
      .invert  (chan_invert)
  );

  acf_mem_ring #(
      .WIDTH(CHAN_LLR_WIDTH)
  ) u_chan_ring (
      .clk         (clk),
      .move        (chan_move),
      .last        (chan_last),
      .code        (chan_code),
      .write_lanes (chan_load_move ? load_group.lane_valid : '0),
      .write_data  (load_chan.llr),
      .write_parity(load_chan.parity ^ chan_invert),
      .flip        (chan_flip),
      .slots       (chan_slots),
      .parity      (chan_parity)
  );

  for (genvar slot = 0; slot < MAX_N; slot++) begin : g_chan_stored
    assign chan_stored[slot] = {chan_parity[slot], chan_slots[slot]};
  end

  acf_mem_taps #(
      .WIDTH    (CHAN_LLR_WIDTH + 1),
      .LINE_TAPS(1'b1)
  ) u_chan_taps (
      .code (line_group.code),
      .slots(chan_stored),
      .taps (chan_taps)
  );

  // Working LLR and line message rings, one set per context
  logic  [CONTEXT_COUNT-1:0]                                   llr_write_move;
  logic  [CONTEXT_COUNT-1:0]                                   llr_read_move;
  logic  [CONTEXT_COUNT-1:0]                                   llr_move;
  logic  [CONTEXT_COUNT-1:0]                                   llr_last;
  code_e                                                       llr_code       [CONTEXT_COUNT];
  logic  [CONTEXT_COUNT-1:0]                                   msg_write_move;
  logic  [CONTEXT_COUNT-1:0]                                   msg_read_move;
  logic  [CONTEXT_COUNT-1:0]                                   msg_move;
  logic  [CONTEXT_COUNT-1:0]                                   msg_last;
  code_e                                                       msg_code       [CONTEXT_COUNT];
  logic  [CONTEXT_COUNT-1:0][LANE_COUNT-1:0]                   llr_invert;
  logic  [CONTEXT_COUNT-1:0][LANE_COUNT-1:0]                   msg_invert;

  logic  [   LANE_COUNT-1:0][     MAX_Q-1:0][     LLR_WIDTH:0] llr_taps       [CONTEXT_COUNT];
  logic  [   LANE_COUNT-1:0][     MAX_Q-1:0][LINE_MSG_WIDTH:0] msg_taps       [CONTEXT_COUNT];

  for (genvar ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin : g_context
    localparam logic [CONTEXT_WIDTH-1:0] CONTEXT_ID = CONTEXT_WIDTH'(ctx);

    logic [MAX_N-1:0][     LLR_WIDTH-1:0] llr_slots;
    logic [MAX_N-1:0][LINE_MSG_WIDTH-1:0] msg_slots;
    logic [MAX_N-1:0]                     llr_parity;
    logic [MAX_N-1:0]                     msg_parity;
    logic [MAX_N-1:0][       LLR_WIDTH:0] llr_stored;
    logic [MAX_N-1:0][  LINE_MSG_WIDTH:0] msg_stored;

    // Injections named for this context
    logic                                 context_hit;
    logic                                 llr_at_once;
    logic                                 msg_at_once;
    logic                                 llr_arm;
    logic                                 msg_arm;
    logic [MAX_N-1:0]                     llr_flip;
    logic [MAX_N-1:0]                     msg_flip;

    assign context_hit = inject.context_id == CONTEXT_ID;
    assign llr_at_once = inject_at_once && context_hit && inject.store == STORE_LLR;
    assign msg_at_once = inject_at_once && context_hit && inject.store == STORE_MSG;
    assign llr_arm = inject_next_write && context_hit && inject.store == STORE_LLR;
    assign msg_arm = inject_next_write && context_hit && inject.store == STORE_MSG;
    assign llr_flip = llr_at_once ? inject_slot : '0;
    assign msg_flip = msg_at_once ? inject_slot : '0;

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
      assign llr_stored[slot] = {llr_parity[slot], llr_slots[slot]};
      assign msg_stored[slot] = {msg_parity[slot], msg_slots[slot]};
    end

    // Working LLR ring: the bit phase writes it, later line phases read it
    assign llr_write_move[ctx] = bit_return && bit_return_group.context_id == CONTEXT_ID;
    assign llr_read_move[ctx] = line_issue && !line_group.from_channel &&
        line_group.context_id == CONTEXT_ID;
    assign llr_move[ctx] = llr_write_move[ctx] || llr_read_move[ctx];
    assign llr_last[ctx] = llr_write_move[ctx] ? bit_return_group.last : line_group.last;
    assign llr_code[ctx] = llr_write_move[ctx] ? bit_return_group.code : line_group.code;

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
        .code (line_group.code),
        .slots(llr_stored),
        .taps (llr_taps[ctx])
    );

    // Line message ring: the line phase writes it, the bit phase reads it
    assign msg_write_move[ctx] = line_return && line_return_group.context_id == CONTEXT_ID;
    assign msg_read_move[ctx] = bit_issue && bit_group.context_id == CONTEXT_ID;
    assign msg_move[ctx] = msg_write_move[ctx] || msg_read_move[ctx];
    assign msg_last[ctx] = msg_write_move[ctx] ? line_return_group.last : bit_group.last;
    assign msg_code[ctx] = msg_write_move[ctx] ? line_return_group.code : bit_group.code;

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
        .code (bit_group.code),
        .slots(msg_stored),
        .taps (msg_taps[ctx])
    );
  end

  // Line tap mux over the three working LLR rings and the channel ring. Channel LLRs are widened
  // to the working format, and the two zero bits leave the parity as stored.
  logic [LANE_COUNT-1:0][MAX_Q-1:0][     LLR_WIDTH:0] line_source;
  logic [LANE_COUNT-1:0][MAX_Q-1:0][LINE_MSG_WIDTH:0] bit_source;

  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_lane
    for (genvar k = 0; k < MAX_Q; k++) begin : g_tap
      logic [LLR_WIDTH:0] chan_wide;

      assign chan_wide = {chan_taps[lane][k], LLR_FRAC_BITS'(0)};

      always_comb begin
        if (line_group.from_channel) begin
          line_source[lane][k] = chan_wide;
        end else begin
          case (line_group.context_id)
            CONTEXT_WIDTH'(0): line_source[lane][k] = llr_taps[0][lane][k];
            CONTEXT_WIDTH'(1): line_source[lane][k] = llr_taps[1][lane][k];
            default:           line_source[lane][k] = llr_taps[2][lane][k];
          endcase
        end
      end

      always_comb begin
        case (bit_group.context_id)
          CONTEXT_WIDTH'(0): bit_source[lane][k] = msg_taps[0][lane][k];
          CONTEXT_WIDTH'(1): bit_source[lane][k] = msg_taps[1][lane][k];
          default:           bit_source[lane][k] = msg_taps[2][lane][k];
        endcase
      end

      assign {line_taps.parity[lane][k], line_taps.taps[lane][k]} = line_source[lane][k];
      assign {bit_taps.parity[lane][k], bit_taps.taps[lane][k]}   = bit_source[lane][k];
    end
  end

  // Tap outputs
  assign line_taps.valid = line_issue;
  assign line_taps.group = line_group;
  assign bit_taps.valid  = bit_issue;
  assign bit_taps.group  = bit_group;

  // Inputs and controller state that only the checker looks at
  logic unused_inputs;
  assign unused_inputs = ^{
      line_accepted,
      bit_accepted,
      outstanding,
      load_group,
      line_return_group,
      bit_return_group,
      load_chan.meta,
      load_chan.read0,
      vnu_llr.meta,
      vnu_llr.hard
  };

endmodule

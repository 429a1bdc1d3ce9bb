// One ring of MAX_N flop slots, each a word and its parity bit. A move shifts every slot of the code
// up by 16, or by 15 after the last group of a phase, and the lanes named in write_lanes replace the
// head as it moves. Slots past the code length hold their value so that the smaller codes leave
// them idle. A flip inverts the parity bit of a slot at the same edge, after any move.
module acf_mem_ring
  import acf_pkg::*;
  import acf_mem_rings_pkg::*;
#(
    parameter int unsigned WIDTH = LLR_WIDTH
) (
    input  logic                              clk,
    input  logic                              move,
    input  logic                              last,
    input  code_e                             code,
    input  logic  [LANE_COUNT-1:0]            write_lanes,
    input  logic  [LANE_COUNT-1:0][WIDTH-1:0] write_data,
    input  logic  [LANE_COUNT-1:0]            write_parity,
    input  logic  [     MAX_N-1:0]            flip,
    output logic  [     MAX_N-1:0][WIDTH-1:0] slots,
    output logic  [     MAX_N-1:0]            parity
);

  localparam int unsigned SMALL_N = code_n(CODE_63_45);
  localparam int unsigned MEDIUM_N = code_n(CODE_255_191);
  localparam int unsigned FULL_MOVE = LANE_COUNT;
  localparam int unsigned LAST_MOVE = PARTIAL_LANES;

  // Head with the returning group merged in, parity on top
  logic [MAX_N-1:0][WIDTH:0] source;

  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_head
    assign source[lane] = write_lanes[lane] ? {write_parity[lane], write_data[lane]} :
        {parity[lane], slots[lane]};
  end

  for (genvar slot = LANE_COUNT; slot < MAX_N; slot++) begin : g_body
    assign source[slot] = {parity[slot], slots[slot]};
  end

  // Next value of every slot
  logic [MAX_N-1:0][WIDTH:0] moved;

  for (genvar slot = 0; slot < MAX_N; slot++) begin : g_slot
    if (slot >= LANE_COUNT) begin : g_inner
      assign moved[slot] = last ? source[slot-LAST_MOVE] : source[slot-FULL_MOVE];
    end else begin : g_wrap
      localparam int unsigned SMALL_FULL = wrap(CODE_63_45, slot - FULL_MOVE);
      localparam int unsigned SMALL_LAST = wrap(CODE_63_45, slot - LAST_MOVE);
      localparam int unsigned MEDIUM_FULL = wrap(CODE_255_191, slot - FULL_MOVE);
      localparam int unsigned MEDIUM_LAST = wrap(CODE_255_191, slot - LAST_MOVE);
      localparam int unsigned LARGE_FULL = wrap(CODE_1023_813, slot - FULL_MOVE);
      localparam int unsigned LARGE_LAST = wrap(CODE_1023_813, slot - LAST_MOVE);

      always_comb begin
        case (code)
          CODE_63_45:   moved[slot] = last ? source[SMALL_LAST] : source[SMALL_FULL];
          CODE_255_191: moved[slot] = last ? source[MEDIUM_LAST] : source[MEDIUM_FULL];
          default:      moved[slot] = last ? source[LARGE_LAST] : source[LARGE_FULL];
        endcase
      end
    end
  end

  logic [MAX_N-1:0][WIDTH-1:0] moved_data;
  logic [MAX_N-1:0]            moved_parity;

  for (genvar slot = 0; slot < MAX_N; slot++) begin : g_split
    assign {moved_parity[slot], moved_data[slot]} = moved[slot];
  end

  // Slots beyond the code length stay put
  logic medium_move;
  logic large_move;

  assign medium_move = move && code != CODE_63_45;
  assign large_move  = move && code == CODE_1023_813;

  always_ff @(posedge clk) begin
    if (move) begin
      slots[SMALL_N-1:0] <= moved_data[SMALL_N-1:0];
    end
    if (medium_move) begin
      slots[MEDIUM_N-1:SMALL_N] <= moved_data[MEDIUM_N-1:SMALL_N];
    end
    if (large_move) begin
      slots[MAX_N-1:MEDIUM_N] <= moved_data[MAX_N-1:MEDIUM_N];
    end
  end

  // The flip sits on both arms of the enable so that the move select stays the last gate before
  // the parity flop, as it is for the word
  always_ff @(posedge clk) begin
    if (move) begin
      parity[SMALL_N-1:0] <= moved_parity[SMALL_N-1:0] ^ flip[SMALL_N-1:0];
    end else begin
      parity[SMALL_N-1:0] <= parity[SMALL_N-1:0] ^ flip[SMALL_N-1:0];
    end
    if (medium_move) begin
      parity[MEDIUM_N-1:SMALL_N] <= moved_parity[MEDIUM_N-1:SMALL_N] ^ flip[MEDIUM_N-1:SMALL_N];
    end else begin
      parity[MEDIUM_N-1:SMALL_N] <= parity[MEDIUM_N-1:SMALL_N] ^ flip[MEDIUM_N-1:SMALL_N];
    end
    if (large_move) begin
      parity[MAX_N-1:MEDIUM_N] <= moved_parity[MAX_N-1:MEDIUM_N] ^ flip[MAX_N-1:MEDIUM_N];
    end else begin
      parity[MAX_N-1:MEDIUM_N] <= parity[MAX_N-1:MEDIUM_N] ^ flip[MAX_N-1:MEDIUM_N];
    end
  end

endmodule

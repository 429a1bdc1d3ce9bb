// One ring of MAX_N flop slots. A move shifts every slot of the code up by 16, or by 15 after the
// last group of a phase, and the lanes named in write_lanes replace the head as it moves. Slots past
// the code length hold their value so that the smaller codes leave them idle.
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
    output logic  [     MAX_N-1:0][WIDTH-1:0] slots
);

  localparam int unsigned SMALL_N = code_n(CODE_63_45);
  localparam int unsigned MEDIUM_N = code_n(CODE_255_191);
  localparam int unsigned FULL_MOVE = LANE_COUNT;
  localparam int unsigned LAST_MOVE = PARTIAL_LANES;

  // Head with the returning group merged in
  logic [MAX_N-1:0][WIDTH-1:0] source;

  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_head
    assign source[lane] = write_lanes[lane] ? write_data[lane] : slots[lane];
  end

  assign source[MAX_N-1:LANE_COUNT] = slots[MAX_N-1:LANE_COUNT];

  // Next value of every slot
  logic [MAX_N-1:0][WIDTH-1:0] moved;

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

  // Slots beyond the code length stay put
  always_ff @(posedge clk) begin
    if (move) begin
      slots[SMALL_N-1:0] <= moved[SMALL_N-1:0];
      if (code != CODE_63_45) begin
        slots[MEDIUM_N-1:SMALL_N] <= moved[MEDIUM_N-1:SMALL_N];
      end
      if (code == CODE_1023_813) begin
        slots[MAX_N-1:MEDIUM_N] <= moved[MAX_N-1:MEDIUM_N];
      end
    end
  end

endmodule

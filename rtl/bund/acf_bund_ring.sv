// Bundle ring of one context: q + 1 totals that move by 16, or 15 after the last group, modulo q + 1
module acf_bund_ring
  import acf_pkg::*;
  import acf_bund_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     move,
    input  logic                     last,
    input  code_e                    code,
    input  logic                     write,
    input  logic                     clear,
    input  total_t [MAX_BUNDLES-1:0] add,
    input  logic   [MAX_BUNDLES-1:0] write_flip,
    input  logic   [MAX_BUNDLES-1:0] slot_flip,
    output total_t [MAX_BUNDLES-1:0] totals,
    output logic   [MAX_BUNDLES-1:0] parity
);

  localparam int unsigned SMALL_BUNDLES = code_bundles(CODE_63_45);
  localparam int unsigned MEDIUM_BUNDLES = code_bundles(CODE_255_191);

  // A total and its parity bit move as one word
  typedef struct packed {
    logic   parity;
    total_t total;
  } stored_t;

  // Add before the move. No saturation is needed, because a bundle holds q - 1 lines of at
  // most 63, at most 1953 in all, and the total's width holds 2047. A line group writes fresh
  // parity on every total, and a bit group carries the stored bit along unchecked.
  total_t  [MAX_BUNDLES-1:0] summed_total;
  stored_t [MAX_BUNDLES-1:0] summed;
  stored_t [MAX_BUNDLES-1:0] moved;

  // The sum has an array of its own, so that its parity does not read the word it is part of
  for (genvar slot = 0; slot < MAX_BUNDLES; slot++) begin : g_sum
    assign summed_total[slot] = (clear ? total_t'(0) : totals[slot]) + add[slot];
    assign summed[slot].total = summed_total[slot];
    assign summed[slot].parity = write ? ^summed_total[slot] ^ write_flip[slot] : parity[slot];
  end

  // Move
  for (genvar slot = 0; slot < MAX_BUNDLES; slot++) begin : g_move
    localparam int unsigned LARGE_FULL = bundle_slot(CODE_1023_813, slot - FULL_MOVE);
    localparam int unsigned LARGE_LAST = bundle_slot(CODE_1023_813, slot - LAST_MOVE);

    if (slot < SMALL_BUNDLES) begin : g_three
      localparam int unsigned SMALL_FULL = bundle_slot(CODE_63_45, slot - FULL_MOVE);
      localparam int unsigned SMALL_LAST = bundle_slot(CODE_63_45, slot - LAST_MOVE);
      localparam int unsigned MEDIUM_FULL = bundle_slot(CODE_255_191, slot - FULL_MOVE);
      localparam int unsigned MEDIUM_LAST = bundle_slot(CODE_255_191, slot - LAST_MOVE);

      always_comb begin
        case (code)
          CODE_63_45:   moved[slot] = last ? summed[SMALL_LAST] : summed[SMALL_FULL];
          CODE_255_191: moved[slot] = last ? summed[MEDIUM_LAST] : summed[MEDIUM_FULL];
          default:      moved[slot] = last ? summed[LARGE_LAST] : summed[LARGE_FULL];
        endcase
      end
    end else if (slot < MEDIUM_BUNDLES) begin : g_two
      localparam int unsigned MEDIUM_FULL = bundle_slot(CODE_255_191, slot - FULL_MOVE);
      localparam int unsigned MEDIUM_LAST = bundle_slot(CODE_255_191, slot - LAST_MOVE);

      always_comb begin
        case (code)
          CODE_63_45:   moved[slot] = '0;
          CODE_255_191: moved[slot] = last ? summed[MEDIUM_LAST] : summed[MEDIUM_FULL];
          default:      moved[slot] = last ? summed[LARGE_LAST] : summed[LARGE_FULL];
        endcase
      end
    end else begin : g_one
      assign moved[slot] = code == CODE_1023_813 ?
          (last ? summed[LARGE_LAST] : summed[LARGE_FULL]) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      totals <= '0;
    end else if (move) begin
      for (int unsigned slot = 0; slot < MAX_BUNDLES; slot++) begin
        totals[slot] <= moved[slot].total;
      end
    end
  end

  // An at-once flip lands on the word that ends the cycle in its slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity <= '0;
    end else begin
      for (int unsigned slot = 0; slot < MAX_BUNDLES; slot++) begin
        parity[slot] <= (move ? moved[slot].parity : parity[slot]) ^ slot_flip[slot];
      end
    end
  end

endmodule

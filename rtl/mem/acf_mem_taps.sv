// Fixed tap wires of one ring: lane l reads slot (l + b_k) mod n for a line group, or slot
// (l - b_k) mod n for a bit group. Taps at k >= q of the smaller codes carry zero.
module acf_mem_taps
  import acf_pkg::*;
  import acf_mem_rings_pkg::*;
#(
    parameter int unsigned WIDTH     = LLR_WIDTH,
    parameter bit          LINE_TAPS = 1'b1
) (
    input  code_e                                        code,
    input  logic  [     MAX_N-1:0][WIDTH-1:0]            slots,
    output logic  [LANE_COUNT-1:0][MAX_Q-1:0][WIDTH-1:0] taps
);

  localparam int unsigned SMALL_Q = code_q(CODE_63_45);
  localparam int unsigned MEDIUM_Q = code_q(CODE_255_191);

  function automatic int unsigned tap_slot(code_e tap_code, int lane, int unsigned k);
    int offset;
    offset = int'(base_point(tap_code, k));
    return wrap(tap_code, LINE_TAPS ? lane + offset : lane - offset);
  endfunction

  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_lane
    for (genvar k = 0; k < MAX_Q; k++) begin : g_tap
      localparam int unsigned LARGE_SLOT = tap_slot(CODE_1023_813, lane, k);

      if (k < SMALL_Q) begin : g_three
        localparam int unsigned SMALL_SLOT = tap_slot(CODE_63_45, lane, k);
        localparam int unsigned MEDIUM_SLOT = tap_slot(CODE_255_191, lane, k);

        always_comb begin
          case (code)
            CODE_63_45:   taps[lane][k] = slots[SMALL_SLOT];
            CODE_255_191: taps[lane][k] = slots[MEDIUM_SLOT];
            default:      taps[lane][k] = slots[LARGE_SLOT];
          endcase
        end
      end else if (k < MEDIUM_Q) begin : g_two
        localparam int unsigned MEDIUM_SLOT = tap_slot(CODE_255_191, lane, k);

        always_comb begin
          case (code)
            CODE_63_45:   taps[lane][k] = '0;
            CODE_255_191: taps[lane][k] = slots[MEDIUM_SLOT];
            default:      taps[lane][k] = slots[LARGE_SLOT];
          endcase
        end
      end else begin : g_one
        assign taps[lane][k] = (code == CODE_63_45 || code == CODE_255_191) ? '0 : slots[LARGE_SLOT];
      end
    end
  end

endmodule

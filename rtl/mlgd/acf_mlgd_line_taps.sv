// Line sums of step 1: lane l adds the q ring bits at offsets l + b_k of the selected code
module acf_mlgd_line_taps
  import acf_pkg::*;
  import acf_mlgd_pkg::*;
(
    input  code_e             code,
    input  logic  [MAX_N-1:0] ring,
    output logic  [LANES-1:0] parity
);

  localparam int unsigned SMALL_Q = code_q(CODE_63_45);
  localparam int unsigned MEDIUM_Q = code_q(CODE_255_191);
  localparam int unsigned LARGE_Q = code_q(CODE_1023_813);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [ SMALL_Q-1:0] small_taps;
    logic [MEDIUM_Q-1:0] medium_taps;
    logic [ LARGE_Q-1:0] large_taps;

    for (genvar k = 0; k < SMALL_Q; k++) begin : g_small
      assign small_taps[k] = ring[wrap(CODE_63_45, lane+base_point(CODE_63_45, k))];
    end
    for (genvar k = 0; k < MEDIUM_Q; k++) begin : g_medium
      assign medium_taps[k] = ring[wrap(CODE_255_191, lane+base_point(CODE_255_191, k))];
    end
    for (genvar k = 0; k < LARGE_Q; k++) begin : g_large
      assign large_taps[k] = ring[wrap(CODE_1023_813, lane+base_point(CODE_1023_813, k))];
    end

    always_comb begin
      case (code)
        CODE_63_45:   parity[lane] = ^small_taps;
        CODE_255_191: parity[lane] = ^medium_taps;
        default:      parity[lane] = ^large_taps;
      endcase
    end
  end

endmodule

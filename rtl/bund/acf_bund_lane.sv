// Super values of one bit lane: for each of its q lines, the line's bundle total minus its own value,
// with the line's minima in min-sum or its S in table mode
module acf_bund_lane
  import acf_pkg::*;
  import acf_bund_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  code_e                        code,
    input  algorithm_e                   algorithm,
    input  total_t     [MAX_BUNDLES-1:0] totals,
    input  line_tap_t  [      MAX_Q-1:0] taps,
    output svar_t      [      MAX_Q-1:0] svar
);

  localparam int unsigned SMALL_Q = code_q(CODE_63_45);
  localparam int unsigned MEDIUM_Q = code_q(CODE_255_191);
  localparam int unsigned SVAR_SUM_WIDTH = 2 * MSG_MAG_WIDTH;

  for (genvar k = 0; k < MAX_Q; k++) begin : g_tap
    localparam int unsigned LARGE_SLOT = tap_slot(CODE_1023_813, LANE, k);

    total_t total;
    logic   used;

    // Bundle of the line, through a code mux
    if (k < SMALL_Q) begin : g_three
      localparam int unsigned SMALL_SLOT = tap_slot(CODE_63_45, LANE, k);
      localparam int unsigned MEDIUM_SLOT = tap_slot(CODE_255_191, LANE, k);

      always_comb begin
        case (code)
          CODE_63_45:   total = totals[SMALL_SLOT];
          CODE_255_191: total = totals[MEDIUM_SLOT];
          default:      total = totals[LARGE_SLOT];
        endcase
      end
      assign used = 1'b1;
    end else if (k < MEDIUM_Q) begin : g_two
      localparam int unsigned MEDIUM_SLOT = tap_slot(CODE_255_191, LANE, k);

      assign total = code == CODE_255_191 ? totals[MEDIUM_SLOT] : totals[LARGE_SLOT];
      assign used  = code != CODE_63_45;
    end else begin : g_one
      assign total = totals[LARGE_SLOT];
      assign used  = code == CODE_1023_813;
    end

    // Taps k >= q leave as zero. S takes the low bits of min1 and min2 (svar_phi_sum).
    always_comb begin
      svar[k] = '0;
      if (used) begin
        svar[k].sign = taps[k].sign;
        if (algorithm == ALGORITHM_TABLE) begin
          {svar[k].min1, svar[k].min2} = SVAR_SUM_WIDTH'({taps[k].min2, taps[k].min_index});
        end else begin
          svar[k].min1       = taps[k].min1;
          svar[k].min2       = taps[k].min2;
          svar[k].at_minimum = taps[k].min_index == BIT_INDEX_WIDTH'(k);
        end
        svar[k].super_value = super_value(total, line_value(taps[k].sign, taps[k].min1));
      end
    end
  end

endmodule

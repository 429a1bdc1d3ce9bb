// Step 2 votes: lane i counts the line errors E(j - b_k) of the bit j at ring offset -i
module acf_mlgd_bit_votes
  import acf_pkg::*;
  import acf_mlgd_pkg::*;
(
    input  logic  [MAX_N-1:0]                 received,
    input  logic  [MAX_N-1:0]                 line_error,
    input  code_e                             code,
    output logic  [LANES-1:0]                 lane_bits,
    output logic  [LANES-1:0][VOTE_WIDTH-1:0] votes
);

  localparam int unsigned SMALL_Q = code_q(CODE_63_45);
  localparam int unsigned MEDIUM_Q = code_q(CODE_255_191);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [MAX_Q-1:0] small_taps;
    logic [MAX_Q-1:0] medium_taps;
    logic [MAX_Q-1:0] large_taps;
    logic [MAX_Q-1:0] taps;

    for (genvar k = 0; k < MAX_Q; k++) begin : g_tap
      assign large_taps[k] = line_error[wrap(
          CODE_1023_813, -lane-int'(base_point(CODE_1023_813, k))
      )];
      if (k < MEDIUM_Q) begin : g_medium
        assign medium_taps[k] = line_error[wrap(
            CODE_255_191, -lane-int'(base_point(CODE_255_191, k))
        )];
      end else begin : g_medium_unused
        assign medium_taps[k] = 1'b0;
      end
      if (k < SMALL_Q) begin : g_small
        assign small_taps[k] = line_error[wrap(CODE_63_45, -lane-int'(base_point(CODE_63_45, k)))];
      end else begin : g_small_unused
        assign small_taps[k] = 1'b0;
      end
    end

    always_comb begin
      case (code)
        CODE_63_45: begin
          taps = small_taps;
          lane_bits[lane] = received[wrap(CODE_63_45, -lane)];
        end
        CODE_255_191: begin
          taps = medium_taps;
          lane_bits[lane] = received[wrap(CODE_255_191, -lane)];
        end
        default: begin
          taps = large_taps;
          lane_bits[lane] = received[wrap(CODE_1023_813, -lane)];
        end
      endcase
    end

    acf_mlgd_popcount #(
        .WIDTH(MAX_Q)
    ) u_count (
        .bits (taps),
        .count(votes[lane])
    );
  end

endmodule

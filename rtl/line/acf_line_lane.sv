// One line of a group. In min-sum it forms the sign product, own sign, the two smallest tap
// magnitudes and the index of the smallest, then scales both magnitudes by tau. The 32-input minimum
// tree is cut after its quads, which follow the magnitude step in the first stage, and the code picks
// the subtree of its q taps in the second. In table mode the same registers carry F of the taps,
// summed per quad in the first stage and over the code's quads in the second, and the message stage
// looks up G(min(S, 63)). Taps at k >= q never reach the tree or the sum.
module acf_line_lane
  import acf_pkg::*;
  import acf_line_pkg::*;
  import acf_phi_tables_pkg::*;
(
    input logic clk,

    input logic       [      MAX_Q-1:0][LLR_WIDTH-1:0] taps,
    input code_e                                       tap_code,
    input algorithm_e                                  tap_algorithm,
    input code_e                                       quad_code,
    input algorithm_e                                  quad_algorithm,
    input logic       [SCALE_WIDTH-1:0]                line_tau8,
    input algorithm_e                                  line_algorithm,
    input logic                                        line_lane_valid,

    output line_msg_t msg,
    output logic      msg_parity
);

  localparam int unsigned PAIR_COUNT = MAX_Q / 2;
  localparam int unsigned OCTET_COUNT = QUAD_COUNT / 2;
  localparam int unsigned HALF_COUNT = OCTET_COUNT / 2;

  // Signs, magnitudes and F
  logic      [          MAX_Q-1:0]                    negative;
  logic      [          MAX_Q-1:0][MSG_MAG_WIDTH-1:0] magnitude;
  logic      [          MAX_Q-1:0][    PHI_WIDTH-1:0] phi;
  partial_t                                           leaf            [      MAX_Q];
  partial_t                                           pair            [ PAIR_COUNT];
  partial_t                                           quad            [ QUAD_COUNT];
  quad_min_t                                          quad_min        [ QUAD_COUNT];
  quad_phi_t                                          quad_phi        [ QUAD_COUNT];

  // Quad stage
  logic                                               quad_own_sign;
  logic                                               quad_sign;
  quad_min_t                                          quad_q          [ QUAD_COUNT];
  quad_phi_t                                          quad_table      [ QUAD_COUNT];
  partial_t                                           quad_partial    [ QUAD_COUNT];
  partial_t                                           octet           [OCTET_COUNT];
  partial_t                                           half            [ HALF_COUNT];
  partial_t                                           whole;
  partial_t                                           line_select;
  logic      [OCTET_SUM_WIDTH-1:0]                    octet_sum       [OCTET_COUNT];
  logic      [ HALF_SUM_WIDTH-1:0]                    half_sum        [ HALF_COUNT];
  logic      [  PHI_SUM_WIDTH-1:0]                    whole_sum;
  line_phi_t                                          line_phi;

  // Line stage
  logic                                               line_own_sign;
  logic                                               line_sign;
  partial_t                                           line_min;
  line_phi_t                                          line_table;
  logic      [  MSG_MAG_WIDTH-1:0]                    table_magnitude;

  always_comb begin
    for (int unsigned k = 0; k < MAX_Q; k++) begin
      negative[k] = taps[k][LLR_WIDTH-1];
      magnitude[k] = negative[k] ? MSG_MAG_WIDTH'(-taps[k]) : MSG_MAG_WIDTH'(taps[k]);
      leaf[k] = tap_partial(magnitude[k]);
      phi[k] = phi_forward(magnitude[k]);
    end
    for (int unsigned p = 0; p < PAIR_COUNT; p++) begin
      pair[p] = merge_partials(leaf[2*p], leaf[2*p+1], 0);
    end
    for (int unsigned c = 0; c < QUAD_COUNT; c++) begin
      quad[c] = merge_partials(pair[2*c], pair[2*c+1], 1);
    end
  end

  // Both views of each quad register
  always_comb begin
    for (int unsigned c = 0; c < QUAD_COUNT; c++) begin
      quad_min[c].min1 = quad[c].min1;
      quad_min[c].min2 = quad[c].min2;
      quad_min[c].index = quad[c].index[QUAD_INDEX_WIDTH-1:0];
      quad_phi[c].sum = QUAD_SUM_WIDTH'(phi[QUAD_TAPS*c]) + QUAD_SUM_WIDTH'(phi[QUAD_TAPS*c+1]) +
          QUAD_SUM_WIDTH'(phi[QUAD_TAPS*c+2]) + QUAD_SUM_WIDTH'(phi[QUAD_TAPS*c+3]);
      quad_phi[c].own_phi = c == 0 ? phi[0] : '0;
    end
  end

  always_ff @(posedge clk) begin
    quad_own_sign <= negative[0];
    quad_sign     <= ^(negative & code_tap_mask(tap_code));
    for (int unsigned c = 0; c < QUAD_COUNT; c++) begin
      quad_q[c] <= tap_algorithm == ALGORITHM_TABLE ? quad_min_t'(quad_phi[c]) : quad_min[c];
    end
  end

  // Rest of the tree
  always_comb begin
    for (int unsigned c = 0; c < QUAD_COUNT; c++) begin
      quad_partial[c].min1  = quad_q[c].min1;
      quad_partial[c].min2  = quad_q[c].min2;
      quad_partial[c].index = BIT_INDEX_WIDTH'(quad_q[c].index);
    end
    for (int unsigned o = 0; o < OCTET_COUNT; o++) begin
      octet[o] = merge_partials(quad_partial[2*o], quad_partial[2*o+1], 2);
    end
    for (int unsigned h = 0; h < HALF_COUNT; h++) begin
      half[h] = merge_partials(octet[2*h], octet[2*h+1], 3);
    end
    whole = merge_partials(half[0], half[1], 4);

    case (quad_code)
      CODE_63_45:   line_select = octet[0];
      CODE_255_191: line_select = half[0];
      default:      line_select = whole;
    endcase
  end

  // Rest of the sum, over the same subtrees
  always_comb begin
    for (int unsigned c = 0; c < QUAD_COUNT; c++) begin
      quad_table[c] = quad_phi_t'(quad_q[c]);
    end
    for (int unsigned o = 0; o < OCTET_COUNT; o++) begin
      octet_sum[o] = OCTET_SUM_WIDTH'(quad_table[2*o].sum) +
          OCTET_SUM_WIDTH'(quad_table[2*o+1].sum);
    end
    for (int unsigned h = 0; h < HALF_COUNT; h++) begin
      half_sum[h] = HALF_SUM_WIDTH'(octet_sum[2*h]) + HALF_SUM_WIDTH'(octet_sum[2*h+1]);
    end
    whole_sum = PHI_SUM_WIDTH'(half_sum[0]) + PHI_SUM_WIDTH'(half_sum[1]);

    line_phi.own_phi = quad_table[0].own_phi;
    case (quad_code)
      CODE_63_45:   line_phi.sum = PHI_SUM_WIDTH'(octet_sum[0]);
      CODE_255_191: line_phi.sum = PHI_SUM_WIDTH'(half_sum[0]);
      default:      line_phi.sum = whole_sum;
    endcase
  end

  always_ff @(posedge clk) begin
    line_own_sign <= quad_own_sign;
    line_sign     <= quad_sign;
    line_min      <= quad_algorithm == ALGORITHM_TABLE ? partial_t'(line_phi) : line_select;
  end

  assign line_table      = line_phi_t'(line_min);
  assign table_magnitude = line_magnitude(line_table.sum);

  // Scale and hold. A masked lane leaves an all-zero message, whose parity is 0. In table mode
  // min2 and min_index take S, and the parity bit is formed after G.
  always_ff @(posedge clk) begin
    if (!line_lane_valid) begin
      msg        <= '0;
      msg_parity <= 1'b0;
    end else if (line_algorithm == ALGORITHM_TABLE) begin
      msg.own_sign <= line_own_sign;
      msg.own_phi <= line_table.own_phi;
      msg.sign <= line_sign;
      msg.min1 <= table_magnitude;
      {msg.min2, msg.min_index} <= line_table.sum;
      msg_parity <= ^{line_own_sign, line_table.own_phi, line_sign, table_magnitude, line_table.sum};
    end else begin
      msg.own_sign <= line_own_sign;
      msg.own_phi <= '0;
      msg.sign <= line_sign;
      msg.min1 <= scale_by_tau(line_min.min1, line_tau8);
      msg.min2 <= scale_by_tau(line_min.min2, line_tau8);
      msg.min_index <= line_min.index;
      msg_parity <= ^{line_own_sign, line_sign, line_min.index} ^ scaled_parity(
          line_min.min1, line_tau8
      ) ^ scaled_parity(
          line_min.min2, line_tau8
      );
    end
  end

endmodule

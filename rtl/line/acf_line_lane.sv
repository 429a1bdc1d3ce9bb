// One line of a group: sign product, own sign, the two smallest tap magnitudes and the index of the
// smallest, then both magnitudes scaled by tau. The 32-input minimum tree is cut after its quads,
// which follow the magnitude step in the first stage, and the code picks the subtree of its q taps
// in the second. Taps at k >= q never reach the tree.
module acf_line_lane
  import acf_pkg::*;
  import acf_line_pkg::*;
(
    input logic clk,

    input logic  [      MAX_Q-1:0][LLR_WIDTH-1:0] taps,
    input code_e                                  tap_code,
    input code_e                                  quad_code,
    input logic  [SCALE_WIDTH-1:0]                line_tau8,
    input logic                                   line_lane_valid,

    output line_msg_t msg,
    output logic      msg_parity
);

  localparam int unsigned PAIR_COUNT = MAX_Q / 2;
  localparam int unsigned OCTET_COUNT = QUAD_COUNT / 2;
  localparam int unsigned HALF_COUNT = OCTET_COUNT / 2;

  // Signs and magnitudes
  logic     [           MAX_Q-1:0]                    negative;
  logic     [           MAX_Q-1:0][MSG_MAG_WIDTH-1:0] magnitude;
  partial_t                                           leaf          [      MAX_Q];
  partial_t                                           pair          [ PAIR_COUNT];
  partial_t                                           quad          [ QUAD_COUNT];

  // Quad stage
  logic                                               quad_own_sign;
  logic                                               quad_sign;
  logic     [   MSG_MAG_WIDTH-1:0]                    quad_min1     [ QUAD_COUNT];
  logic     [   MSG_MAG_WIDTH-1:0]                    quad_min2     [ QUAD_COUNT];
  logic     [QUAD_INDEX_WIDTH-1:0]                    quad_index    [ QUAD_COUNT];
  partial_t                                           quad_partial  [ QUAD_COUNT];
  partial_t                                           octet         [OCTET_COUNT];
  partial_t                                           half          [ HALF_COUNT];
  partial_t                                           whole;
  partial_t                                           line_select;

  // Line stage
  logic                                               line_own_sign;
  logic                                               line_sign;
  partial_t                                           line_min;

  always_comb begin
    for (int unsigned k = 0; k < MAX_Q; k++) begin
      negative[k] = taps[k][LLR_WIDTH-1];
      magnitude[k] = negative[k] ? MSG_MAG_WIDTH'(-taps[k]) : MSG_MAG_WIDTH'(taps[k]);
      leaf[k] = tap_partial(magnitude[k]);
    end
    for (int unsigned p = 0; p < PAIR_COUNT; p++) begin
      pair[p] = merge_partials(leaf[2*p], leaf[2*p+1], 0);
    end
    for (int unsigned c = 0; c < QUAD_COUNT; c++) begin
      quad[c] = merge_partials(pair[2*c], pair[2*c+1], 1);
    end
  end

  always_ff @(posedge clk) begin
    quad_own_sign <= negative[0];
    quad_sign     <= ^(negative & code_tap_mask(tap_code));
    for (int unsigned c = 0; c < QUAD_COUNT; c++) begin
      quad_min1[c]  <= quad[c].min1;
      quad_min2[c]  <= quad[c].min2;
      quad_index[c] <= quad[c].index[QUAD_INDEX_WIDTH-1:0];
    end
  end

  // Rest of the tree
  always_comb begin
    for (int unsigned c = 0; c < QUAD_COUNT; c++) begin
      quad_partial[c].min1  = quad_min1[c];
      quad_partial[c].min2  = quad_min2[c];
      quad_partial[c].index = BIT_INDEX_WIDTH'(quad_index[c]);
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

  always_ff @(posedge clk) begin
    line_own_sign <= quad_own_sign;
    line_sign     <= quad_sign;
    line_min      <= line_select;
  end

  // Scale and hold. A masked lane leaves an all-zero message, whose parity is 0.
  always_ff @(posedge clk) begin
    if (line_lane_valid) begin
      msg.own_sign <= line_own_sign;
      msg.sign <= line_sign;
      msg.min1 <= scale_by_tau(line_min.min1, line_tau8);
      msg.min2 <= scale_by_tau(line_min.min2, line_tau8);
      msg.min_index <= line_min.index;
      msg_parity <= ^{line_own_sign, line_sign, line_min.index} ^ scaled_parity(
          line_min.min1, line_tau8
      ) ^ scaled_parity(
          line_min.min2, line_tau8
      );
    end else begin
      msg        <= '0;
      msg_parity <= 1'b0;
    end
  end

endmodule

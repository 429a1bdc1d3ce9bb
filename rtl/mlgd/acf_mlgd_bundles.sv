// Bundle weights W(b) for step 1 and the line error estimates E(u) built from them.
// Group c of 32 lines puts line 32c + l into bundle (32c + l) mod (q + 1), so the counters sit in
// a ring of q + 1 slots that turns by 32 mod (q + 1) per group and lane l always adds into slot
// l mod (q + 1). After the last group, bundle b is in slot (b - 1) mod (q + 1).
module acf_mlgd_bundles
  import acf_pkg::*;
  import acf_mlgd_pkg::*;
(
    input  logic              clk,
    input  code_e             code,
    input  logic              update,
    input  logic              restart,
    input  logic  [LANES-1:0] group_parity,
    input  logic  [MAX_N-1:0] line_parity,
    output logic  [MAX_N-1:0] line_error
);

  localparam int unsigned SMALL_BUNDLES = code_bundles(CODE_63_45);
  localparam int unsigned MEDIUM_BUNDLES = code_bundles(CODE_255_191);
  localparam int unsigned LARGE_BUNDLES = code_bundles(CODE_1023_813);
  localparam int unsigned SMALL_N = code_n(CODE_63_45);
  localparam int unsigned MEDIUM_N = code_n(CODE_255_191);

  logic [MAX_BUNDLES-1:0][WEIGHT_WIDTH-1:0] weight;
  logic [MAX_BUNDLES-1:0][WEIGHT_WIDTH-1:0] weight_next;
  logic [MAX_BUNDLES-1:0][WEIGHT_WIDTH-1:0] small_sum;
  logic [MAX_BUNDLES-1:0][WEIGHT_WIDTH-1:0] medium_sum;
  logic [MAX_BUNDLES-1:0][WEIGHT_WIDTH-1:0] large_sum;
  logic [MAX_BUNDLES-1:0]                   heavy;

  // Ones of this group per slot
  always_comb begin
    for (int unsigned slot = 0; slot < MAX_BUNDLES; slot++) begin
      large_sum[slot]  = restart ? '0 : weight[slot];
      medium_sum[slot] = large_sum[slot];
      small_sum[slot]  = large_sum[slot];
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      large_sum[lane%LARGE_BUNDLES] += WEIGHT_WIDTH'(group_parity[lane]);
      medium_sum[lane%MEDIUM_BUNDLES] += WEIGHT_WIDTH'(group_parity[lane]);
      small_sum[lane%SMALL_BUNDLES] += WEIGHT_WIDTH'(group_parity[lane]);
    end
  end

  // Turn the slot ring by one group
  for (genvar slot = 0; slot < MAX_BUNDLES; slot++) begin : g_slot
    localparam int unsigned FROM_LARGE = (slot + LANES) % LARGE_BUNDLES;
    if (slot < SMALL_BUNDLES) begin : g_three
      localparam int unsigned FROM_SMALL = (slot + LANES) % SMALL_BUNDLES;
      localparam int unsigned FROM_MEDIUM = (slot + LANES) % MEDIUM_BUNDLES;
      always_comb begin
        case (code)
          CODE_63_45:   weight_next[slot] = small_sum[FROM_SMALL];
          CODE_255_191: weight_next[slot] = medium_sum[FROM_MEDIUM];
          default:      weight_next[slot] = large_sum[FROM_LARGE];
        endcase
      end
    end else if (slot < MEDIUM_BUNDLES) begin : g_two
      localparam int unsigned FROM_MEDIUM = (slot + LANES) % MEDIUM_BUNDLES;
      assign weight_next[slot] = (code == CODE_255_191) ? medium_sum[FROM_MEDIUM] :
          large_sum[FROM_LARGE];
    end else begin : g_one
      assign weight_next[slot] = large_sum[FROM_LARGE];
    end

    // More than J1 / 2 check sums disagree with S(u) exactly when S(u) differs from W(b) >= q / 2
    always_comb begin
      case (code)
        CODE_63_45:   heavy[slot] = weight[slot] >= WEIGHT_WIDTH'(code_q(CODE_63_45) / 2);
        CODE_255_191: heavy[slot] = weight[slot] >= WEIGHT_WIDTH'(code_q(CODE_255_191) / 2);
        default:      heavy[slot] = weight[slot] >= WEIGHT_WIDTH'(code_q(CODE_1023_813) / 2);
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (update) begin
      weight <= weight_next;
    end
  end

  // Line errors
  for (genvar line = 0; line < MAX_N; line++) begin : g_line
    localparam int unsigned LARGE_SLOT = final_slot(CODE_1023_813, line);
    if (line < SMALL_N) begin : g_three
      localparam int unsigned SMALL_SLOT = final_slot(CODE_63_45, line);
      localparam int unsigned MEDIUM_SLOT = final_slot(CODE_255_191, line);
      always_comb begin
        case (code)
          CODE_63_45:   line_error[line] = line_parity[line] ^ heavy[SMALL_SLOT];
          CODE_255_191: line_error[line] = line_parity[line] ^ heavy[MEDIUM_SLOT];
          default:      line_error[line] = line_parity[line] ^ heavy[LARGE_SLOT];
        endcase
      end
    end else if (line < MEDIUM_N) begin : g_two
      localparam int unsigned MEDIUM_SLOT = final_slot(CODE_255_191, line);
      assign line_error[line] = line_parity[line] ^
          ((code == CODE_255_191) ? heavy[MEDIUM_SLOT] : heavy[LARGE_SLOT]);
    end else begin : g_one
      assign line_error[line] = line_parity[line] ^ heavy[LARGE_SLOT];
    end
  end

endmodule

// Step 1 of the majority-logic decoder: line sums S(u) and bundle weights for one codeword.
// The ring loads the filled word and turns 32 positions per cycle, so 32 lanes with fixed taps
// produce the sums of lines 32c .. 32c + 31 in cycle c. The sums land in a line register at
// their line index. The word and the line errors wait here until step 2 takes them, and only
// then is the ring free for the next word.
module acf_mlgd_step1
  import acf_pkg::*;
  import acf_mlgd_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   fill_full,
    input  word_meta_t             fill_meta,
    input  logic       [MAX_N-1:0] fill_bits,
    output logic                   fill_take,
    input  logic                   take,
    output logic                   full,
    output word_meta_t             meta,
    output logic       [MAX_N-1:0] received,
    output logic       [MAX_N-1:0] line_error
);

  localparam int unsigned SMALL_N = code_n(CODE_63_45);
  localparam int unsigned MEDIUM_N = code_n(CODE_255_191);

  logic                        running;
  logic [WORD_INDEX_WIDTH-1:0] group;
  logic                        last_group;
  logic [           MAX_N-1:0] ring;
  logic [           LANES-1:0] lane_parity;
  logic [           LANES-1:0] group_parity;
  logic [           MAX_N-1:0] line_parity;

  assign fill_take  = fill_full && !running && (!full || take);
  assign last_group = group == WORD_INDEX_WIDTH'(code_groups(meta.code) - 1);

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      full    <= 1'b0;
      group   <= '0;
      meta    <= '0;
    end else begin
      if (fill_take) begin
        running <= 1'b1;
        group   <= '0;
        meta    <= fill_meta;
      end else if (running) begin
        group <= group + 1'b1;
        if (last_group) begin
          running <= 1'b0;
        end
      end
      if (running && last_group) begin
        full <= 1'b1;
      end else if (take) begin
        full <= 1'b0;
      end
    end
  end

  // Line sums
  acf_mlgd_ring #(
      .STEP(LANES)
  ) u_ring (
      .clk      (clk),
      .code     (meta.code),
      .load     (fill_take),
      .load_bits(fill_bits),
      .rotate   (running),
      .bits     (ring)
  );

  acf_mlgd_line_taps u_taps (
      .code  (meta.code),
      .ring  (ring),
      .parity(lane_parity)
  );

  // The last lane of the last group is line n, which does not exist
  assign group_parity = last_group ? {1'b0, lane_parity[LANES-2:0]} : lane_parity;

  for (genvar word = 0; word < MAX_WORDS; word++) begin : g_line_word
    localparam int unsigned WIDTH = (word * LANES + LANES > MAX_N) ? MAX_N - word * LANES : LANES;
    always_ff @(posedge clk) begin
      if (running && group == WORD_INDEX_WIDTH'(unsigned'(word))) begin
        line_parity[word*LANES+:WIDTH] <= group_parity[WIDTH-1:0];
      end
    end
  end

  // Bundle weights and line errors
  acf_mlgd_bundles u_bundles (
      .clk         (clk),
      .code        (meta.code),
      .update      (running),
      .restart     (group == '0),
      .group_parity(group_parity),
      .line_parity (line_parity),
      .line_error  (line_error)
  );

  // After its (n + 1) / 32 groups the ring has turned n + 1 positions, one past home
  for (genvar x = 0; x < MAX_N; x++) begin : g_received
    localparam int unsigned FROM_LARGE = wrap(CODE_1023_813, x - 1);
    if (x < SMALL_N) begin : g_three
      localparam int unsigned FROM_SMALL = wrap(CODE_63_45, x - 1);
      localparam int unsigned FROM_MEDIUM = wrap(CODE_255_191, x - 1);
      always_comb begin
        case (meta.code)
          CODE_63_45:   received[x] = ring[FROM_SMALL];
          CODE_255_191: received[x] = ring[FROM_MEDIUM];
          default:      received[x] = ring[FROM_LARGE];
        endcase
      end
    end else if (x < MEDIUM_N) begin : g_two
      localparam int unsigned FROM_MEDIUM = wrap(CODE_255_191, x - 1);
      assign received[x] = (meta.code == CODE_255_191) ? ring[FROM_MEDIUM] : ring[FROM_LARGE];
    end else begin : g_one
      assign received[x] = ring[FROM_LARGE];
    end
  end

endmodule

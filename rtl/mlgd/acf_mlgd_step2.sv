// Step 2 of the majority-logic decoder: 32 bits per cycle, highest degree first.
// The word and its line errors load into two rings that turn back 32 positions per cycle, so
// lane i always sees bit j = n - i - 32r at a fixed offset. Every code walks its full length of
// (n + 1) / 32 frames and frames above the shortened word are dropped, which keeps the load a
// plain copy. Votes are registered after the count, and flips are applied the cycle after.
module acf_mlgd_step2
  import acf_pkg::*;
  import acf_mlgd_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               line_full,
    input  word_meta_t                         line_meta,
    input  logic       [            MAX_N-1:0] received,
    input  logic       [            MAX_N-1:0] line_error,
    output logic                               line_take,
    input  logic       [QUEUE_COUNT_WIDTH-1:0] queued,
    output logic                               word_valid,
    output logic                               word_first,
    output logic                               word_last,
    output logic       [ WORD_INDEX_WIDTH-1:0] word_index,
    output word_meta_t                         word_meta,
    output logic       [       WORD_WIDTH-1:0] word_data,
    output logic       [       FLIP_WIDTH-1:0] word_flips,
    output logic       [       FLIP_WIDTH-1:0] word_ups
);

  logic                                              running;
  word_meta_t                                        meta;
  logic       [WORD_INDEX_WIDTH-1:0]                 frame;
  logic       [WORD_INDEX_WIDTH-1:0]                 skip;
  logic       [ BIT_INDEX_WIDTH-1:0]                 pad;
  logic       [ BIT_COUNT_WIDTH-1:0]                 take_length;
  logic                                              on_word;
  logic                                              last_frame;
  logic                                              room;
  logic                                              advance;
  logic       [           MAX_N-1:0]                 bit_ring;
  logic       [           MAX_N-1:0]                 error_ring;
  logic       [           LANES-1:0]                 lane_bits;
  logic       [           LANES-1:0][VOTE_WIDTH-1:0] votes;

  logic                                              valid_a;
  logic                                              first_a;
  logic                                              last_a;
  logic       [WORD_INDEX_WIDTH-1:0]                 index_a;
  word_meta_t                                        meta_a;
  logic       [ BIT_INDEX_WIDTH-1:0]                 pad_a;
  logic       [           LANES-1:0]                 bits_a;
  logic       [           LANES-1:0][VOTE_WIDTH-1:0] votes_a;
  logic       [      VOTE_WIDTH-1:0]                 threshold_a;
  logic       [           LANES-1:0]                 pinned_a;
  logic       [           LANES-1:0]                 flip_a;
  logic       [      FLIP_WIDTH-1:0]                 flip_count_a;
  logic       [           LANES-1:0]                 up_a;
  logic       [      FLIP_WIDTH-1:0]                 up_count_a;

  // Frame control
  assign on_word = frame >= skip;
  assign last_frame = frame == WORD_INDEX_WIDTH'(code_groups(meta.code) - 1);
  assign room = (QUEUE_COUNT_WIDTH + 1)'(queued) + (QUEUE_COUNT_WIDTH + 1)'(valid_a) +
      (QUEUE_COUNT_WIDTH + 1)'(word_valid) < (QUEUE_COUNT_WIDTH + 1)'(QUEUE_DEPTH);
  assign advance = running && (!on_word || room);
  assign line_take = line_full && (!running || (advance && last_frame));
  assign take_length = pass_bits(line_meta.code, line_meta.shortening, OP_DECODE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      frame   <= '0;
      skip    <= '0;
      pad     <= '0;
      meta    <= '0;
    end else if (line_take) begin
      running <= 1'b1;
      frame   <= '0;
      skip    <= WORD_INDEX_WIDTH'(code_groups(line_meta.code) - 32'(bits_to_words(take_length)));
      pad     <= pad_bits(take_length);
      meta    <= line_meta;
    end else if (advance) begin
      frame <= frame + 1'b1;
      if (last_frame) begin
        running <= 1'b0;
      end
    end
  end

  // Rings
  acf_mlgd_ring #(
      .STEP(-LANES)
  ) u_bit_ring (
      .clk      (clk),
      .code     (meta.code),
      .load     (line_take),
      .load_bits(received),
      .rotate   (advance),
      .bits     (bit_ring)
  );

  acf_mlgd_ring #(
      .STEP(-LANES)
  ) u_error_ring (
      .clk      (clk),
      .code     (meta.code),
      .load     (line_take),
      .load_bits(line_error),
      .rotate   (advance),
      .bits     (error_ring)
  );

  acf_mlgd_bit_votes u_votes (
      .received  (bit_ring),
      .line_error(error_ring),
      .code      (meta.code),
      .lane_bits (lane_bits),
      .votes     (votes)
  );

  // Vote register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_a <= 1'b0;
    end else begin
      valid_a <= advance && on_word;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && on_word) begin
      first_a <= frame == skip;
      last_a  <= last_frame;
      index_a <= frame - skip;
      meta_a  <= meta;
      pad_a   <= pad;
      bits_a  <= lane_bits;
      votes_a <= votes;
    end
  end

  // Flips, with the pad positions of the first word pinned to zero
  always_comb begin
    case (meta_a.code)
      CODE_63_45:   threshold_a = VOTE_WIDTH'(code_q(CODE_63_45) / 2);
      CODE_255_191: threshold_a = VOTE_WIDTH'(code_q(CODE_255_191) / 2);
      default:      threshold_a = VOTE_WIDTH'(code_q(CODE_1023_813) / 2);
    endcase
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      pinned_a[lane] = first_a && (BIT_INDEX_WIDTH'(lane) < pad_a);
      flip_a[lane]   = (votes_a[lane] > threshold_a) && !pinned_a[lane];
    end
  end

  acf_mlgd_popcount #(
      .WIDTH(LANES)
  ) u_flip_count (
      .bits (flip_a),
      .count(flip_count_a)
  );

  // Flips from 0 to 1
  assign up_a = flip_a & ~bits_a;

  acf_mlgd_popcount #(
      .WIDTH(LANES)
  ) u_up_count (
      .bits (up_a),
      .count(up_count_a)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
    end else begin
      word_valid <= valid_a;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a) begin
      word_first <= first_a;
      word_last  <= last_a;
      word_index <= index_a;
      word_meta  <= meta_a;
      word_data  <= (bits_a ^ flip_a) & ~pinned_a;
      word_flips <= flip_count_a;
      word_ups   <= up_count_a;
    end
  end

endmodule

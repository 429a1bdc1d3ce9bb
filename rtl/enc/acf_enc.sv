// Systematic encoder, 32 information bits per cycle for all three codes.
// Aligned information words are divided by g(X) after premultiplying by X^(n-k), while their raw beats go
// straight to encoder staging. After the last word the remainder is reversed into wire order, shifted to
// the bit offset where the information ends and written as the tail of the codeword, merged with the
// unfinished last information beat. The input is held off only while that tail is written.
module acf_enc
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    acf_word_if.sink      words,
    acf_sram_wr_if.writer staging_wr,
    acf_verdict_if.source done
);

  localparam int unsigned PARITY_63 = code_parity(CODE_63_45);
  localparam int unsigned PARITY_255 = code_parity(CODE_255_191);
  localparam int unsigned PARITY_1023 = code_parity(CODE_1023_813);

  // The tail holds up to 31 information bits and the parity
  localparam int unsigned TAIL_WORDS = (MAX_PARITY + 2 * WORD_WIDTH - 2) / WORD_WIDTH;
  localparam int unsigned TAIL_WIDTH = TAIL_WORDS * WORD_WIDTH;
  localparam int unsigned TAIL_COUNT_WIDTH = $clog2(TAIL_WORDS + 1);

  // Input stream
  logic                                   word_valid;
  logic                                   word_ready;
  logic       [           WORD_WIDTH-1:0] word_data;
  logic       [           WORD_WIDTH-1:0] word_raw;
  logic                                   word_first;
  logic                                   word_last;
  word_meta_t                             word_meta;
  logic                                   word_take;

  // Entry stage
  logic                                   entry_valid;
  logic       [           WORD_WIDTH-1:0] entry_data;
  logic       [           WORD_WIDTH-1:0] entry_raw;
  logic                                   entry_first;
  logic                                   entry_last;
  word_meta_t                             entry_meta;
  logic       [     WORD_INDEX_WIDTH-1:0] entry_index;
  logic       [     WORD_INDEX_WIDTH-1:0] next_index;
  logic       [      BIT_INDEX_WIDTH-1:0] entry_offset;
  logic       [           WORD_WIDTH-1:0] entry_mask;
  logic                                   entry_merge;
  logic                                   info_write;
  logic       [       WORD_INDEX_WIDTH:0] entry_total;

  // Division state
  logic       [           MAX_PARITY-1:0] remainder;
  logic       [           MAX_PARITY-1:0] seed;
  logic       [           MAX_PARITY-1:0] next_remainder;

  // Tail writer
  logic                                   tail_active;
  logic                                   tail_first;
  logic       [     TAIL_COUNT_WIDTH-1:0] tail_left;
  logic       [      JOB_INDEX_WIDTH-1:0] tail_job;
  code_e                                  tail_code;
  logic       [      BIT_INDEX_WIDTH-1:0] tail_offset;
  logic       [           WORD_WIDTH-1:0] tail_raw;
  logic       [     WORD_INDEX_WIDTH-1:0] tail_index;
  logic       [           MAX_PARITY-1:0] parity_wire;
  logic       [           TAIL_WIDTH-1:0] tail_vector;
  logic       [TAIL_WIDTH-WORD_WIDTH-1:0] tail_shift;
  logic       [           WORD_WIDTH-1:0] tail_word;

  // Staging write and completion
  logic                                   write_valid;
  logic       [    REGION_ADDR_WIDTH-1:0] write_addr;
  logic       [           WORD_WIDTH-1:0] write_data;
  logic                                   done_valid;
  logic       [      JOB_INDEX_WIDTH-1:0] done_job;

  assign word_valid = words.valid;
  assign word_data = words.data;
  assign word_raw = words.raw;
  assign word_first = words.first;
  assign word_last = words.last;
  assign word_meta = words.meta;
  assign words.ready = word_ready;

  // A word taken now is written next cycle, so hold off while the next cycle belongs to the tail
  assign word_ready = !(entry_valid && entry_last) &&
      !(tail_active && tail_left > TAIL_COUNT_WIDTH'(1'b1));
  assign word_take = word_valid && word_ready;

  // Entry registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
    end else begin
      entry_valid <= word_take;
    end
  end

  always_ff @(posedge clk) begin
    if (word_take) begin
      entry_data  <= word_data;
      entry_raw   <= word_raw;
      entry_first <= word_first;
      entry_last  <= word_last;
      entry_meta  <= word_meta;
    end
  end

  // Word position inside the job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_index <= '0;
    end else if (entry_valid) begin
      next_index <= entry_index + WORD_INDEX_WIDTH'(1'b1);
    end
  end

  assign entry_index  = entry_first ? '0 : next_index;

  // Information bits in the last beat, and the codeword length in words (as long as a decode pass)
  assign entry_offset = BIT_INDEX_WIDTH'(code_k(entry_meta.code) - 32'(entry_meta.shortening));
  assign entry_total  = bits_to_words(pass_bits(entry_meta.code, entry_meta.shortening, OP_DECODE));

  always_comb begin
    for (int unsigned position = 0; position < WORD_WIDTH; position++) begin
      entry_mask[position] = position < 32'(entry_offset);
    end
  end

  // A partly filled last beat waits for the parity
  assign entry_merge = entry_last && entry_offset != '0;
  assign info_write  = entry_valid && !entry_merge;

  // Division by g(X), premultiplied by X^(n-k)
  assign seed        = entry_first ? '0 : remainder;

  acf_div_codes #(
      .STEP_WIDTH (WORD_WIDTH),
      .PREMULTIPLY(1'b1)
  ) u_divide (
      .code          (entry_meta.code),
      .remainder     (seed),
      .word          (entry_data),
      .next_remainder(next_remainder)
  );

  always_ff @(posedge clk) begin
    if (entry_valid) remainder <= next_remainder;
  end

  // Tail bookkeeping, taken from the last word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_active <= 1'b0;
      tail_first  <= 1'b0;
      tail_left   <= '0;
    end else if (entry_valid && entry_last) begin
      tail_active <= 1'b1;
      tail_first <= 1'b1;
      tail_left   <= TAIL_COUNT_WIDTH'(entry_total - (WORD_INDEX_WIDTH + 1)'(entry_index) -
                                       (WORD_INDEX_WIDTH + 1)'(!entry_merge));
    end else if (tail_active) begin
      tail_active <= tail_left > TAIL_COUNT_WIDTH'(1'b1);
      tail_first  <= 1'b0;
      tail_left   <= tail_left - TAIL_COUNT_WIDTH'(1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (entry_valid && entry_last) begin
      tail_job    <= entry_meta.job;
      tail_code   <= entry_meta.code;
      tail_offset <= entry_offset;
      tail_raw    <= entry_raw & entry_mask;
      tail_index  <= entry_merge ? entry_index : entry_index + WORD_INDEX_WIDTH'(1'b1);
    end else if (tail_active) begin
      tail_index <= tail_index + WORD_INDEX_WIDTH'(1'b1);
    end
  end

  // Parity in wire order, X^(n-k-1) first
  always_comb begin
    parity_wire = '0;
    case (tail_code)
      CODE_63_45: begin
        for (int unsigned position = 0; position < PARITY_63; position++) begin
          parity_wire[position] = remainder[PARITY_63-1-position];
        end
      end
      CODE_255_191: begin
        for (int unsigned position = 0; position < PARITY_255; position++) begin
          parity_wire[position] = remainder[PARITY_255-1-position];
        end
      end
      CODE_1023_813: begin
        for (int unsigned position = 0; position < PARITY_1023; position++) begin
          parity_wire[position] = remainder[PARITY_1023-1-position];
        end
      end
      default: ;
    endcase
  end

  assign tail_vector = (TAIL_WIDTH'(parity_wire) << tail_offset) | TAIL_WIDTH'(tail_raw);
  assign tail_word   = tail_first ? tail_vector[WORD_WIDTH-1:0] : tail_shift[WORD_WIDTH-1:0];

  always_ff @(posedge clk) begin
    if (tail_first) begin
      tail_shift <= tail_vector[TAIL_WIDTH-1:WORD_WIDTH];
    end else if (tail_active) begin
      tail_shift <= tail_shift >> WORD_WIDTH;
    end
  end

  // Staging port, shared by information beats and the tail
  assign write_valid = info_write || tail_active;
  assign write_addr = tail_active ? {tail_job, tail_index} : {entry_meta.job, entry_index};
  assign write_data = tail_active ? tail_word : entry_raw;

  assign staging_wr.valid = write_valid;
  assign staging_wr.addr = write_addr;
  assign staging_wr.data = write_data;

  // Completion, the cycle after the last tail write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= tail_active && tail_left == TAIL_COUNT_WIDTH'(1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (tail_active) done_job <= tail_job;
  end

  assign done.valid     = done_valid;
  assign done.job       = done_job;
  assign done.attempt   = '0;
  assign done.zero      = 1'b1;
  assign done.corrected = '0;
  assign done.up        = '0;

  // Encoder jobs have one attempt only
  logic unused_attempt;
  assign unused_attempt = ^entry_meta.attempt;

endmodule

// Output side of the majority-logic decoder. Corrected aligned words go through a short queue
// to the remainder unit, with the running flip and up counts. The information words are shifted
// back to raw format, one word behind, and written to hard staging. When the information ends in
// the last aligned word, its final raw word is held and written in the following cycle, which
// is free because the next job's first word never writes.
module acf_mlgd_realign
  import acf_pkg::*;
  import acf_mlgd_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               word_valid,
    input  logic                               word_first,
    input  logic                               word_last,
    input  logic       [ WORD_INDEX_WIDTH-1:0] word_index,
    input  word_meta_t                         word_meta,
    input  logic       [       WORD_WIDTH-1:0] word_data,
    input  logic       [       FLIP_WIDTH-1:0] word_flips,
    input  logic       [       FLIP_WIDTH-1:0] word_ups,
    output logic       [QUEUE_COUNT_WIDTH-1:0] queued,
    output logic                               out_valid,
    input  logic                               out_ready,
    output logic       [       WORD_WIDTH-1:0] out_data,
    output logic                               out_first,
    output logic                               out_last,
    output word_meta_t                         out_meta,
    output logic       [  BIT_COUNT_WIDTH-1:0] out_count,
    output logic       [  BIT_COUNT_WIDTH-1:0] out_up,
    output logic                               stage_valid,
    output logic       [REGION_ADDR_WIDTH-1:0] stage_addr,
    output logic       [       WORD_WIDTH-1:0] stage_data
);

  localparam int unsigned QUEUE_INDEX_WIDTH = $clog2(QUEUE_DEPTH);

  typedef struct packed {
    logic [WORD_WIDTH-1:0]      data;
    logic                       first;
    logic                       last;
    word_meta_t                 meta;
    logic [BIT_COUNT_WIDTH-1:0] count;
    logic [BIT_COUNT_WIDTH-1:0] up;
  } entry_t;

  entry_t                         queue         [QUEUE_DEPTH];
  logic   [QUEUE_INDEX_WIDTH-1:0] write_index;
  logic   [QUEUE_INDEX_WIDTH-1:0] read_index;
  logic                           pop;
  logic   [  BIT_COUNT_WIDTH-1:0] flip_total;
  logic   [  BIT_COUNT_WIDTH-1:0] running_flips;
  logic   [  BIT_COUNT_WIDTH-1:0] up_total;
  logic   [  BIT_COUNT_WIDTH-1:0] running_ups;

  logic   [       WORD_WIDTH-1:0] previous;
  logic   [  BIT_COUNT_WIDTH-1:0] info_length;
  logic   [  BIT_INDEX_WIDTH-1:0] pad;
  logic   [   WORD_INDEX_WIDTH:0] info_words;
  logic   [  BIT_INDEX_WIDTH-1:0] info_tail;
  logic   [ WORD_INDEX_WIDTH-1:0] raw_index;
  logic   [       WORD_WIDTH-1:0] tail_mask;
  logic   [       WORD_WIDTH-1:0] joined;
  logic   [       WORD_WIDTH-1:0] closing;
  logic                           write_now;
  logic                           hold_now;
  logic                           held_valid;
  logic   [REGION_ADDR_WIDTH-1:0] held_addr;
  logic   [       WORD_WIDTH-1:0] held_data;

  // Flip and up counts
  assign flip_total = (word_first ? '0 : running_flips) + BIT_COUNT_WIDTH'(word_flips);
  assign up_total   = (word_first ? '0 : running_ups) + BIT_COUNT_WIDTH'(word_ups);

  always_ff @(posedge clk) begin
    if (word_valid) begin
      running_flips <= flip_total;
      running_ups   <= up_total;
      previous      <= word_data;
    end
  end

  // Output queue
  assign pop       = out_valid && out_ready;
  assign out_valid = rst_n && (queued != '0);
  assign out_data  = queue[read_index].data;
  assign out_first = queue[read_index].first;
  assign out_last  = queue[read_index].last;
  assign out_meta  = queue[read_index].meta;
  assign out_count = queue[read_index].count;
  assign out_up    = queue[read_index].up;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      queued      <= '0;
    end else begin
      if (word_valid) begin
        write_index <= write_index + 1'b1;
      end
      if (pop) begin
        read_index <= read_index + 1'b1;
      end
      queued <= queued + QUEUE_COUNT_WIDTH'(word_valid) - QUEUE_COUNT_WIDTH'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      queue[write_index] <= '{
          data: word_data,
          first: word_first,
          last: word_last,
          meta: word_meta,
          count: flip_total,
          up: up_total
      };
    end
  end

  // Raw information words: raw word r is aligned words r + 1 and r shifted down by the pad
  assign info_length = pass_bits(word_meta.code, word_meta.shortening, OP_ENCODE);
  assign info_words = bits_to_words(info_length);
  assign info_tail = info_length[BIT_INDEX_WIDTH-1:0];
  assign pad = pad_bits(pass_bits(word_meta.code, word_meta.shortening, OP_DECODE));
  assign raw_index = word_index - 1'b1;
  assign joined = WORD_WIDTH'({word_data, previous} >> pad);
  assign closing = word_data >> pad;
  assign write_now = word_valid && (word_index != '0) &&
      ((WORD_INDEX_WIDTH + 1)'(word_index) <= info_words);
  assign hold_now = word_valid && word_last &&
      ((WORD_INDEX_WIDTH + 1)'(word_index) + 1'b1 == info_words);

  always_comb begin
    tail_mask = '1;
    if (info_tail != '0) begin
      tail_mask = ~({WORD_WIDTH{1'b1}} << info_tail);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid  <= 1'b0;
      stage_valid <= 1'b0;
    end else begin
      held_valid  <= hold_now;
      stage_valid <= write_now || held_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_now) begin
      held_addr <= {word_meta.job, word_index};
      held_data <= closing & tail_mask;
    end
    if (write_now) begin
      stage_addr <= {word_meta.job, raw_index};
      stage_data <= joined & (((WORD_INDEX_WIDTH + 1)'(word_index) == info_words) ? tail_mask : '1);
    end else begin
      stage_addr <= held_addr;
      stage_data <= held_data;
    end
  end

endmodule

// Soft loader: reads one job's one or three passes from the read buffer, maps every position to
// its channel LLR and hands out the job's groups of 16 in step order, one a cycle. We treat the
// pass as if s + 1 shortened positions came before wire bit 0, so step i is bits 16 i to 16 i + 15
// of that stream, and each 32-bit virtual word (two groups) is a funnel shift of two read buffer
// words by an amount fixed per job. Leading virtual words that hold only shortened positions need
// no read at all.
module acf_soft_load
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    acf_load_if.loader    load,
    acf_sram_rd_if.reader load0_rd,
    acf_sram_rd_if.reader load1_rd,
    acf_sram_rd_if.reader load2_rd,
    acf_chan_if.source    load_chan,
    acf_word_if.source    load_words
);

  localparam int unsigned LEAD_WIDTH = POS_WIDTH;
  localparam int unsigned LANE_COUNT_WIDTH = LANE_INDEX_WIDTH + 1;

  // Job registers, held from the request until the last group leaves. Nothing else outlives a
  // load, which lets a restart load the same job again.
  logic                                             busy;
  logic  [ JOB_INDEX_WIDTH-1:0]                     job;
  logic  [   ATTEMPT_WIDTH-1:0]                     attempt;
  code_e                                            code;
  logic  [       POS_WIDTH-1:0]                     shortening;
  logic                                             three_reads;
  logic  [    MAP1_ENTRIES-1:0][CHAN_LLR_WIDTH-1:0] map1;
  logic  [    MAP3_ENTRIES-1:0][CHAN_LLR_WIDTH-1:0] map3;
  logic  [ BIT_INDEX_WIDTH-1:0]                     shift;
  logic  [  WORD_INDEX_WIDTH:0]                     lead_words;
  logic  [  WORD_INDEX_WIDTH:0]                     virtual_words;
  logic  [  WORD_INDEX_WIDTH:0]                     fetch_words;
  logic  [STEP_INDEX_WIDTH-1:0]                     last_step;

  logic                                             start;
  logic  [      LEAD_WIDTH-1:0]                     request_lead;
  logic  [  WORD_INDEX_WIDTH:0]                     request_virtual;

  assign load.ready = rst_n && !busy;
  assign start = load.valid && load.ready;

  // A pass of n - s bits behind s + 1 shortened positions fills exactly (n + 1) / 32 virtual words
  assign request_lead = load.shortening + 1'b1;
  assign request_virtual = (WORD_INDEX_WIDTH + 1)'(code_steps(load.code) >> 1);

  always_ff @(posedge clk) begin
    if (start) begin
      job <= load.job;
      attempt <= load.attempt;
      code <= load.code;
      shortening <= load.shortening;
      three_reads <= load.three_reads;
      map1 <= load.map1;
      map3 <= load.map3;
      shift <= request_lead[BIT_INDEX_WIDTH-1:0];
      lead_words <= (WORD_INDEX_WIDTH + 1)'(request_lead >> BIT_INDEX_WIDTH);
      virtual_words <= request_virtual;
      fetch_words <= request_virtual - (WORD_INDEX_WIDTH + 1)'(request_lead >> BIT_INDEX_WIDTH);
      last_step <= STEP_INDEX_WIDTH'(code_steps(load.code) - 1'b1);
    end
  end

  // Bank prefetch
  logic [PASS_COUNT-1:0]                 fetch_enable;
  logic [PASS_COUNT-1:0]                 fetch_valid;
  logic [PASS_COUNT-1:0][WORD_WIDTH-1:0] fetch_data;
  logic [PASS_COUNT-1:0]                 fetch_pop;

  assign fetch_enable = busy ? {three_reads, three_reads, 1'b1} : '0;

  acf_soft_load_fetch u_fetch0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .enable    (fetch_enable[0]),
      .job       (job),
      .words     (fetch_words),
      .rd        (load0_rd),
      .pop       (fetch_pop[0]),
      .word_valid(fetch_valid[0]),
      .word_data (fetch_data[0])
  );

  acf_soft_load_fetch u_fetch1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .enable    (fetch_enable[1]),
      .job       (job),
      .words     (fetch_words),
      .rd        (load1_rd),
      .pop       (fetch_pop[1]),
      .word_valid(fetch_valid[1]),
      .word_data (fetch_data[1])
  );

  acf_soft_load_fetch u_fetch2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .enable    (fetch_enable[2]),
      .job       (job),
      .words     (fetch_words),
      .rd        (load2_rd),
      .pop       (fetch_pop[2]),
      .word_valid(fetch_valid[2]),
      .word_data (fetch_data[2])
  );

  // Virtual word assembly
  logic [  WORD_INDEX_WIDTH:0]                     next_virtual;
  logic                                            lead;
  logic                                            banks_ready;
  logic                                            slot_free;
  logic                                            assemble;
  logic [      PASS_COUNT-1:0][    WORD_WIDTH-1:0] current;
  logic [      PASS_COUNT-1:0][    WORD_WIDTH-1:0] previous;
  logic [      PASS_COUNT-1:0][    WORD_WIDTH-1:0] shifted;
  logic [      WORD_WIDTH-1:0]                     shortened;

  // Virtual word being split into its two groups
  logic                                            word_valid;
  logic                                            word_upper;
  logic [WORD_INDEX_WIDTH-1:0]                     word_index;
  logic [      WORD_WIDTH-1:0][CHAN_LLR_WIDTH-1:0] word_llr;
  logic [      WORD_WIDTH-1:0]                     word_read0;
  logic                                            emit;
  logic [STEP_INDEX_WIDTH-1:0]                     emit_step;

  assign lead = next_virtual < lead_words;
  assign banks_ready = fetch_valid[0] && (!three_reads || (fetch_valid[1] && fetch_valid[2]));
  assign slot_free = !word_valid || word_upper;
  assign assemble = busy && next_virtual != virtual_words && slot_free && (lead || banks_ready);
  assign fetch_pop = (assemble && !lead) ? fetch_enable : '0;

  always_comb begin
    for (int unsigned bank = 0; bank < PASS_COUNT; bank++) begin
      current[bank] = lead ? '0 : fetch_data[bank];
      shifted[bank] = WORD_WIDTH'({current[bank], previous[bank]} >> (WORD_WIDTH - 32'(shift)));
    end
    if (lead) shortened = '1;
    else if (next_virtual == lead_words) shortened = ~({WORD_WIDTH{1'b1}} << shift);
    else shortened = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      next_virtual <= '0;
    end else if (assemble) begin
      next_virtual <= next_virtual + 1'b1;
    end
  end

  // The word before a job's first read is all shortened positions, so it starts as zeros
  always_ff @(posedge clk) begin
    if (start) previous <= '0;
    else if (assemble) previous <= current;
  end

  assign emit = word_valid;
  assign emit_step = {word_index, word_upper};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
      word_upper <= 1'b0;
    end else if (assemble) begin
      word_valid <= 1'b1;
      word_upper <= 1'b0;
    end else if (emit) begin
      word_valid <= !word_upper;
      word_upper <= 1'b1;
    end
  end

  // Read combiner. It maps the whole virtual word as it is assembled, so that the group stage after
  // it only selects a half and counts, which keeps the map out of the count's path.
  logic [WORD_WIDTH-1:0][CHAN_LLR_WIDTH-1:0] position_llr;
  logic [WORD_WIDTH-1:0]                     position_read0;

  always_comb begin
    for (int unsigned position = 0; position < WORD_WIDTH; position++) begin
      logic [PASS_COUNT-1:0] reads;
      for (int unsigned bank = 0; bank < PASS_COUNT; bank++) begin
        reads[bank] = shifted[bank][position];
      end
      if (shortened[position]) position_llr[position] = CHAN_LLR_MAX;
      else if (three_reads) position_llr[position] = map3[reads];
      else position_llr[position] = map1[reads[0]];
      position_read0[position] = reads[0] && !shortened[position];
    end
  end

  always_ff @(posedge clk) begin
    if (assemble) begin
      word_index <= next_virtual[WORD_INDEX_WIDTH-1:0];
      word_llr   <= position_llr;
      word_read0 <= position_read0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) busy <= 1'b0;
    else if (start) busy <= 1'b1;
    else if (emit && emit_step == last_step) busy <= 1'b0;
  end

  // Group stage: half of the virtual word, lane l at bit 15 - l of the half
  logic [      LANE_COUNT-1:0][CHAN_LLR_WIDTH-1:0] lane_llr;
  logic [      LANE_COUNT-1:0]                     lane_parity;
  logic [      LANE_COUNT-1:0]                     lane_read0;
  logic [      LANE_COUNT-1:0]                     lane_hard;
  logic [      LANE_COUNT-1:0]                     lane_valid;
  logic [LANE_COUNT_WIDTH-1:0]                     differ_count;
  logic [LANE_COUNT_WIDTH-1:0]                     up_count;
  logic [ BIT_COUNT_WIDTH-1:0]                     job_count;
  logic [ BIT_COUNT_WIDTH-1:0]                     job_up;
  logic [ BIT_COUNT_WIDTH-1:0]                     next_count;
  logic [ BIT_COUNT_WIDTH-1:0]                     next_up;
  logic                                            emit_first;
  logic                                            emit_last;

  assign emit_first = emit_step == '0;
  assign emit_last  = emit_step == last_step;
  assign lane_valid = step_lanes(emit_step);

  // Shortened positions and step 0's masked lane map to +15 with read 0 clear, so they never count
  always_comb begin
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      lane_llr[lane] = word_llr[{word_upper, LANE_INDEX_WIDTH'(LANE_COUNT-1-lane)}];
      lane_parity[lane] = ^lane_llr[lane];
      lane_read0[lane] = word_read0[{word_upper, LANE_INDEX_WIDTH'(LANE_COUNT-1-lane)}];
      lane_hard[lane] = lane_llr[lane][CHAN_LLR_WIDTH-1] && lane_valid[lane];
    end
    differ_count = '0;
    up_count = '0;
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      differ_count += LANE_COUNT_WIDTH'(lane_llr[lane][CHAN_LLR_WIDTH-1] != lane_read0[lane]);
      up_count += LANE_COUNT_WIDTH'(lane_llr[lane][CHAN_LLR_WIDTH-1] && !lane_read0[lane]);
    end
  end

  assign next_count = (emit_first ? '0 : job_count) + BIT_COUNT_WIDTH'(differ_count);
  assign next_up = (emit_first ? '0 : job_up) + BIT_COUNT_WIDTH'(up_count);

  always_ff @(posedge clk) begin
    if (emit) begin
      job_count <= next_count;
      job_up <= next_up;
    end
  end

  // Group outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_chan.valid  <= 1'b0;
      load_words.valid <= 1'b0;
    end else begin
      load_chan.valid  <= emit;
      load_words.valid <= emit;
    end
  end

  // Groups fill the shared channel ring, which belongs to no context, and carry no scale factors
  // and no algorithm
  always_ff @(posedge clk) begin
    if (emit) begin
      load_chan.group <= '{
          context_id: '0,
          job: job,
          attempt: attempt,
          code: code,
          from_channel: 1'b0,
          shortening: shortening,
          algorithm: ALGORITHM_MINSUM,
          tau8: '0,
          lambda8: '0,
          step: emit_step,
          first: emit_first,
          last: emit_last,
          group_base: step_base(code, emit_step),
          lane_valid: lane_valid
      };
      load_chan.meta <= '{job: job, attempt: attempt, code: code, shortening: shortening};
      load_chan.llr <= lane_llr;
      load_chan.parity <= lane_parity;
      load_chan.read0 <= lane_read0;
      load_words.data <= {<<{lane_hard}};
      load_words.raw <= {<<{lane_hard}};
      load_words.first <= emit_first;
      load_words.last <= emit_last;
      load_words.meta <= '{job: job, attempt: attempt, code: code, shortening: shortening};
      load_words.count <= emit_last ? next_count : '0;
      load_words.up <= emit_last ? next_up : '0;
    end
  end

  logic unused_ready;
  assign unused_ready = load_words.ready;

endmodule

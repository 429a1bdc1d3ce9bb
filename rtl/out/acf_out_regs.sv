// Per-slot completion and state parity error counters, the last state parity error, the tracker's
// offset and accumulator registers and the interrupt registers, at 0x400 and above
module acf_out_regs
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          cpl_handshake,
    input status_e                       cpl_status,
    input stage_e                        cpl_stage,
    input logic    [     ITER_WIDTH-1:0] cpl_iterations,
    input logic    [BIT_COUNT_WIDTH-1:0] cpl_corrected,
    input logic    [BIT_COUNT_WIDTH-1:0] cpl_up,
    input logic    [     SLOT_WIDTH-1:0] cpl_slot,

    input logic                       error_valid,
    input logic   [    TAG_WIDTH-1:0] error_tag,
    input logic   [   SLOT_WIDTH-1:0] error_slot,
    input logic   [CONTEXT_WIDTH-1:0] error_context,
    input store_e                     error_store,
    input logic                       error_bit_phase,

    // Tracker state and offset writes
    input  logic         [BOUND_WIDTH-1:0] bound,
    input  offset_t      [ SLOT_COUNT-1:0] offset,
    input  accumulator_t [ SLOT_COUNT-1:0] accumulator,
    input  logic                           at_bound,
    output logic                           offset_write,
    output logic         [ SLOT_WIDTH-1:0] offset_write_slot,
    output offset_t                        offset_write_value,

    output logic irq,

    acf_stat_if.out stat
);

  localparam int unsigned REG_WORD_LSB = 2;
  localparam int unsigned COUNTER_SLOT_LSB = $clog2(COUNTER_SLOT_STRIDE);
  localparam int unsigned COUNTER_WORD_WIDTH = COUNTER_SLOT_LSB - REG_WORD_LSB;
  localparam int unsigned CORRECTED_WORD = COUNTER_CORRECTED_OFFSET >> REG_WORD_LSB;
  localparam int unsigned UNCORRECTABLE_WORD = COUNTER_UNCORRECTABLE_OFFSET >> REG_WORD_LSB;
  localparam int unsigned HISTOGRAM_WORD = COUNTER_HISTOGRAM_OFFSET >> REG_WORD_LSB;
  localparam int unsigned STATE_ERRORS_WORD = COUNTER_STATE_ERRORS_OFFSET >> REG_WORD_LSB;
  localparam int unsigned UP_WORD = COUNTER_UP_OFFSET >> REG_WORD_LSB;
  localparam int unsigned TRACK_RANGE_LSB = REG_WORD_LSB + SLOT_WIDTH;
  localparam logic [APB_ADDR_WIDTH-1:0] COUNTER_END =
      REG_COUNTER_BASE + APB_ADDR_WIDTH'(SLOT_COUNT * COUNTER_SLOT_STRIDE);

  // Counter halves. The carry out of the low half is kept in its own bit and added to the high half
  // in the next cycle, so no adder spans the whole counter. Reads and saturation take the carry in.
  localparam int unsigned LOW_WIDTH = WORD_WIDTH / 2;
  localparam int unsigned HIGH_WIDTH = WORD_WIDTH - LOW_WIDTH;

  typedef logic [WORD_WIDTH-1:0] counter_t;
  typedef logic [BIT_COUNT_WIDTH-1:0] amount_t;

  typedef struct packed {
    logic     carry;
    counter_t value;
  } counter_state_t;

  if (BIT_COUNT_WIDTH > LOW_WIDTH) begin : g_amount_check
    $error("an amount must fit the low half of a counter");
  end

  // One cycle of a counter: the pending carry goes into the high half and the amount into the low
  // half. A carry into a full high half saturates the counter.
  function automatic counter_state_t counter_step(counter_t value, logic carry, amount_t amount,
                                                  logic clear);
    logic [LOW_WIDTH:0] low_sum;
    logic [HIGH_WIDTH-1:0] high;
    counter_state_t next;
    low_sum = {1'b0, value[LOW_WIDTH-1:0]} + (LOW_WIDTH + 1)'(amount);
    high = value[WORD_WIDTH-1:LOW_WIDTH] + HIGH_WIDTH'(carry);
    if (clear) begin
      next = '0;
    end else if (carry && &value[WORD_WIDTH-1:LOW_WIDTH]) begin
      next = '{carry: 1'b0, value: '1};
    end else begin
      next = '{carry: low_sum[LOW_WIDTH], value: {high, low_sum[LOW_WIDTH-1:0]}};
    end
    return next;
  endfunction

  // The value that software sees
  function automatic counter_t counter_value(counter_t value, logic carry);
    if (carry && &value[WORD_WIDTH-1:LOW_WIDTH]) return '1;
    return {value[WORD_WIDTH-1:LOW_WIDTH] + HIGH_WIDTH'(carry), value[LOW_WIDTH-1:0]};
  endfunction

  // Address decode
  logic                                   access_write;
  logic                                   irq_status_hit;
  logic                                   irq_enable_hit;
  logic                                   error_last_hit;
  logic [COUNTER_SLOT_LSB+SLOT_WIDTH-1:0] counter_offset;
  logic [                 SLOT_WIDTH-1:0] counter_slot;
  logic [         COUNTER_WORD_WIDTH-1:0] counter_word;
  logic                                   counter_hit;
  logic                                   offset_hit;
  logic                                   accumulator_hit;
  logic [                 SLOT_WIDTH-1:0] track_slot;
  logic                                   mapped;

  assign access_write = stat.req && stat.write;
  assign irq_status_hit = stat.addr == REG_IRQ_STATUS;
  assign irq_enable_hit = stat.addr == REG_IRQ_ENABLE;
  assign error_last_hit = stat.addr == REG_STATE_ERROR_LAST;
  assign counter_offset = (COUNTER_SLOT_LSB + SLOT_WIDTH)'(stat.addr - REG_COUNTER_BASE);
  assign counter_slot = counter_offset[COUNTER_SLOT_LSB+:SLOT_WIDTH];
  assign counter_word = counter_offset[REG_WORD_LSB+:COUNTER_WORD_WIDTH];
  assign counter_hit = stat.addr >= REG_COUNTER_BASE && stat.addr < COUNTER_END &&
      counter_offset[REG_WORD_LSB-1:0] == '0 &&
      counter_word <= COUNTER_WORD_WIDTH'(UP_WORD);
  assign offset_hit = stat.addr[APB_ADDR_WIDTH-1:TRACK_RANGE_LSB] ==
      REG_TRACK_OFFSET_BASE[APB_ADDR_WIDTH-1:TRACK_RANGE_LSB] &&
      stat.addr[REG_WORD_LSB-1:0] == '0;
  assign accumulator_hit = stat.addr[APB_ADDR_WIDTH-1:TRACK_RANGE_LSB] ==
      REG_TRACK_ACCUMULATOR_BASE[APB_ADDR_WIDTH-1:TRACK_RANGE_LSB] &&
      stat.addr[REG_WORD_LSB-1:0] == '0;
  assign track_slot = stat.addr[REG_WORD_LSB+:SLOT_WIDTH];
  assign mapped = irq_status_hit || irq_enable_hit || error_last_hit || counter_hit ||
      offset_hit || accumulator_hit;

  if (STATE_ERRORS_WORD != HISTOGRAM_WORD + HISTOGRAM_BINS || UP_WORD != STATE_ERRORS_WORD + 1)
  begin : g_counter_map_check
    $error("the counters of a slot must sit in consecutive words");
  end

  // Offset write. The value is a 32-bit two's complement number that must lie within the bound,
  // and only a whole-word write is taken.
  logic signed [WORD_WIDTH-1:0] offset_request;
  logic signed [WORD_WIDTH-1:0] offset_limit;
  logic                         offset_accepted;

  assign offset_request = signed'(stat.wdata);
  assign offset_limit = signed'(WORD_WIDTH'(bound));
  assign offset_accepted = stat.strb == '1 && offset_request <= offset_limit &&
      offset_request >= -offset_limit;

  assign offset_write = access_write && offset_hit && offset_accepted;
  assign offset_write_slot = track_slot;
  assign offset_write_value = offset_t'(stat.wdata[READ_OFFSET_WIDTH-1:0]);

  // Counters
  counter_t [     SLOT_COUNT-1:0]                     corrected_count;
  counter_t [     SLOT_COUNT-1:0]                     uncorrectable_count;
  counter_t [     SLOT_COUNT-1:0][HISTOGRAM_BINS-1:0] histogram_count;
  logic     [     SLOT_COUNT-1:0]                     corrected_carry;
  logic     [     SLOT_COUNT-1:0]                     uncorrectable_carry;
  logic     [     SLOT_COUNT-1:0][HISTOGRAM_BINS-1:0] histogram_carry;
  counter_t [     SLOT_COUNT-1:0]                     state_count;
  logic     [     SLOT_COUNT-1:0]                     state_carry;
  counter_t [     SLOT_COUNT-1:0]                     up_count;
  logic     [     SLOT_COUNT-1:0]                     up_carry;
  logic                                               count_corrected;
  logic                                               count_uncorrectable;
  logic                                               count_histogram;

  // The completion is registered before the counters see it, and every counter has its own
  // saturating adder, so no slot mux sits in front of a 32-bit add.
  logic                                               event_valid;
  logic                                               event_corrected;
  logic                                               event_uncorrectable;
  logic                                               event_histogram;
  logic     [     ITER_WIDTH-1:0]                     event_iterations;
  logic     [BIT_COUNT_WIDTH-1:0]                     event_amount;
  logic     [BIT_COUNT_WIDTH-1:0]                     event_up;
  logic     [     SLOT_WIDTH-1:0]                     event_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
    end else begin
      event_valid <= cpl_handshake;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_handshake) begin
      event_corrected <= cpl_status == STATUS_OK;
      event_uncorrectable <= cpl_status == STATUS_UNCORRECTABLE;
      event_histogram <= (cpl_stage == STAGE_SOFT1 || cpl_stage == STAGE_SOFT3) &&
          (cpl_status == STATUS_OK || cpl_status == STATUS_UNCORRECTABLE) &&
          cpl_iterations < ITER_WIDTH'(HISTOGRAM_BINS);
      event_iterations <= cpl_iterations;
      event_amount <= cpl_corrected;
      event_up <= cpl_up;
      event_slot <= cpl_slot;
    end
  end

  assign count_corrected = event_valid && event_corrected;
  assign count_uncorrectable = event_valid && event_uncorrectable;
  assign count_histogram = event_valid && event_histogram;

  // State parity errors are registered the same way, so that the counter, the last error and the
  // interrupt bit all change in the cycle after the error is reported
  logic                       error_event_valid;
  logic   [    TAG_WIDTH-1:0] error_event_tag;
  logic   [   SLOT_WIDTH-1:0] error_event_slot;
  logic   [CONTEXT_WIDTH-1:0] error_event_context;
  store_e                     error_event_store;
  logic                       error_event_bit_phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_event_valid <= 1'b0;
    end else begin
      error_event_valid <= error_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (error_valid) begin
      error_event_tag <= error_tag;
      error_event_slot <= error_slot;
      error_event_context <= error_context;
      error_event_store <= error_store;
      error_event_bit_phase <= error_bit_phase;
    end
  end

  // A clear written in the same cycle as an update wins, and drops a pending carry with it
  logic           [SLOT_COUNT-1:0]                     clear_corrected;
  logic           [SLOT_COUNT-1:0]                     clear_uncorrectable;
  logic           [SLOT_COUNT-1:0][HISTOGRAM_BINS-1:0] clear_histogram;
  amount_t        [SLOT_COUNT-1:0]                     add_corrected;
  amount_t        [SLOT_COUNT-1:0]                     add_uncorrectable;
  amount_t        [SLOT_COUNT-1:0][HISTOGRAM_BINS-1:0] add_histogram;
  counter_state_t [SLOT_COUNT-1:0]                     next_corrected;
  counter_state_t [SLOT_COUNT-1:0]                     next_uncorrectable;
  counter_state_t [SLOT_COUNT-1:0][HISTOGRAM_BINS-1:0] next_histogram;
  logic           [SLOT_COUNT-1:0]                     clear_state;
  amount_t        [SLOT_COUNT-1:0]                     add_state;
  counter_state_t [SLOT_COUNT-1:0]                     next_state;
  logic           [SLOT_COUNT-1:0]                     clear_up;
  amount_t        [SLOT_COUNT-1:0]                     add_up;
  counter_state_t [SLOT_COUNT-1:0]                     next_up;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
      clear_corrected[slot] = access_write && counter_hit && counter_slot == SLOT_WIDTH'(slot) &&
          counter_word == COUNTER_WORD_WIDTH'(CORRECTED_WORD);
      clear_uncorrectable[slot] = access_write && counter_hit &&
          counter_slot == SLOT_WIDTH'(slot) &&
          counter_word == COUNTER_WORD_WIDTH'(UNCORRECTABLE_WORD);
      add_corrected[slot] = (count_corrected && event_slot == SLOT_WIDTH'(slot)) ?
          event_amount : '0;
      add_uncorrectable[slot] = amount_t'(count_uncorrectable && event_slot == SLOT_WIDTH'(slot));
      next_corrected[slot] = counter_step(corrected_count[slot], corrected_carry[slot],
                                          add_corrected[slot], clear_corrected[slot]);
      next_uncorrectable[slot] = counter_step(
        uncorrectable_count[slot],
        uncorrectable_carry[slot],
        add_uncorrectable[slot],
        clear_uncorrectable[slot]
      );
      for (int unsigned bin = 0; bin < HISTOGRAM_BINS; bin++) begin
        clear_histogram[slot][bin] = access_write && counter_hit &&
            counter_slot == SLOT_WIDTH'(slot) &&
            counter_word == COUNTER_WORD_WIDTH'(HISTOGRAM_WORD + bin);
        add_histogram[slot][bin] = amount_t'(count_histogram && event_slot == SLOT_WIDTH'(slot) &&
                                             event_iterations == ITER_WIDTH'(bin));
        next_histogram[slot][bin] = counter_step(
          histogram_count[slot][bin],
          histogram_carry[slot][bin],
          add_histogram[slot][bin],
          clear_histogram[slot][bin]
        );
      end
      clear_state[slot] = access_write && counter_hit && counter_slot == SLOT_WIDTH'(slot) &&
          counter_word == COUNTER_WORD_WIDTH'(STATE_ERRORS_WORD);
      add_state[slot] = amount_t'(error_event_valid && error_event_slot == SLOT_WIDTH'(slot));
      next_state[slot] =
          counter_step(state_count[slot], state_carry[slot], add_state[slot], clear_state[slot]);
      clear_up[slot] = access_write && counter_hit && counter_slot == SLOT_WIDTH'(slot) &&
          counter_word == COUNTER_WORD_WIDTH'(UP_WORD);
      add_up[slot] = (count_corrected && event_slot == SLOT_WIDTH'(slot)) ? event_up : '0;
      next_up[slot] = counter_step(up_count[slot], up_carry[slot], add_up[slot], clear_up[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected_count <= '0;
      uncorrectable_count <= '0;
      histogram_count <= '0;
      corrected_carry <= '0;
      uncorrectable_carry <= '0;
      histogram_carry <= '0;
      state_count <= '0;
      state_carry <= '0;
      up_count <= '0;
      up_carry <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
        {corrected_carry[slot], corrected_count[slot]} <= next_corrected[slot];
        {uncorrectable_carry[slot], uncorrectable_count[slot]} <= next_uncorrectable[slot];
        for (int unsigned bin = 0; bin < HISTOGRAM_BINS; bin++) begin
          {histogram_carry[slot][bin], histogram_count[slot][bin]} <= next_histogram[slot][bin];
        end
        {state_carry[slot], state_count[slot]} <= next_state[slot];
        {up_carry[slot], up_count[slot]} <= next_up[slot];
      end
    end
  end

  // Last state parity error
  logic                       last_recorded;
  logic   [    TAG_WIDTH-1:0] last_tag;
  store_e                     last_store;
  logic   [CONTEXT_WIDTH-1:0] last_context;
  logic                       last_bit_phase;
  logic   [   WORD_WIDTH-1:0] error_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_recorded <= 1'b0;
      last_tag <= '0;
      last_store <= STORE_CHAN;
      last_context <= '0;
      last_bit_phase <= 1'b0;
    end else if (error_event_valid) begin
      last_recorded <= 1'b1;
      last_tag <= error_event_tag;
      last_store <= error_event_store;
      last_context <= error_event_context;
      last_bit_phase <= error_event_bit_phase;
    end
  end

  always_comb begin
    error_last = '0;
    error_last[ERROR_LAST_TAG_LSB+:TAG_WIDTH] = last_tag;
    error_last[ERROR_LAST_STORE_LSB+:STORE_WIDTH] = last_store;
    error_last[ERROR_LAST_CONTEXT_LSB+:CONTEXT_WIDTH] = last_context;
    error_last[ERROR_LAST_BIT_PHASE_BIT] = last_bit_phase;
    error_last[ERROR_LAST_VALID_BIT] = last_recorded;
  end

  // Interrupt status and enable. An event in the same cycle as its clear leaves the bit set.
  logic [IRQ_WIDTH-1:0] irq_status;
  logic [IRQ_WIDTH-1:0] irq_enable;
  logic [IRQ_WIDTH-1:0] irq_event;
  logic [IRQ_WIDTH-1:0] irq_clear;
  logic                 irq_line;

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_DONE] = cpl_handshake;
    irq_event[IRQ_UNCORRECTABLE] = cpl_handshake && cpl_status == STATUS_UNCORRECTABLE;
    irq_event[IRQ_ERROR] = cpl_handshake && (cpl_status == STATUS_PROFILE_ERROR ||
        cpl_status == STATUS_FRAMING_ERROR || cpl_status == STATUS_INVALID ||
        cpl_status == STATUS_STATE_ERROR);
    irq_event[IRQ_DROP] = stat.event_drop;
    irq_event[IRQ_COMMIT] = stat.event_commit;
    irq_event[IRQ_STATE] = error_event_valid;
    irq_event[IRQ_TRACK] = at_bound;
  end

  assign irq_clear = (access_write && irq_status_hit && stat.strb[0]) ?
      stat.wdata[IRQ_WIDTH-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq_line   <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_event;
      if (access_write && irq_enable_hit && stat.strb[0]) irq_enable <= stat.wdata[IRQ_WIDTH-1:0];
      irq_line <= |(irq_status & irq_enable);
    end
  end

  assign irq = rst_n && irq_line;

  // Counter read, with the pending carry added after the mux
  counter_t                  read_count;
  logic                      read_carry;
  logic     [WORD_WIDTH-1:0] read_value;

  always_comb begin
    read_count = '0;
    read_carry = 1'b0;
    if (counter_word == COUNTER_WORD_WIDTH'(CORRECTED_WORD)) begin
      read_count = corrected_count[counter_slot];
      read_carry = corrected_carry[counter_slot];
    end
    if (counter_word == COUNTER_WORD_WIDTH'(UNCORRECTABLE_WORD)) begin
      read_count = uncorrectable_count[counter_slot];
      read_carry = uncorrectable_carry[counter_slot];
    end
    for (int unsigned bin = 0; bin < HISTOGRAM_BINS; bin++) begin
      if (counter_word == COUNTER_WORD_WIDTH'(HISTOGRAM_WORD + bin)) begin
        read_count = histogram_count[counter_slot][bin];
        read_carry = histogram_carry[counter_slot][bin];
      end
    end
    if (counter_word == COUNTER_WORD_WIDTH'(STATE_ERRORS_WORD)) begin
      read_count = state_count[counter_slot];
      read_carry = state_carry[counter_slot];
    end
    if (counter_word == COUNTER_WORD_WIDTH'(UP_WORD)) begin
      read_count = up_count[counter_slot];
      read_carry = up_carry[counter_slot];
    end
  end

  // Register read, answered in the next cycle
  always_comb begin
    read_value = '0;
    if (irq_status_hit) read_value = WORD_WIDTH'(irq_status);
    if (irq_enable_hit) read_value = WORD_WIDTH'(irq_enable);
    if (error_last_hit) read_value = error_last;
    if (counter_hit) read_value = counter_value(read_count, read_carry);
    if (offset_hit) begin
      read_value = {
        {(WORD_WIDTH - READ_OFFSET_WIDTH) {offset[track_slot][READ_OFFSET_WIDTH-1]}}, offset[track_slot]
      };
    end
    if (accumulator_hit) begin
      read_value = {
        {(WORD_WIDTH - ACCUMULATOR_WIDTH) {accumulator[track_slot][ACCUMULATOR_WIDTH-1]}},
        accumulator[track_slot]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.rdata <= '0;
      stat.error <= 1'b0;
    end else begin
      stat.rdata <= (stat.req && !stat.write) ? read_value : '0;
      stat.error <= stat.req && (!mapped || (stat.write && (error_last_hit || accumulator_hit ||
          (offset_hit && !offset_accepted))));
    end
  end

endmodule

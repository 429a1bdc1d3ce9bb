// Assertions for acf_out
module acf_out_chk
  import acf_pkg::*;
#(
    parameter  int unsigned PREFETCH_DEPTH       = 4,
    localparam int unsigned PREFETCH_INDEX_WIDTH = $clog2(PREFETCH_DEPTH),
    localparam int unsigned PREFETCH_COUNT_WIDTH = PREFETCH_INDEX_WIDTH + 1
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic   [          WORD_WIDTH-1:0] m_axis_tdata,
    input logic                              m_axis_tvalid,
    input logic                              m_axis_tready,
    input logic                              m_axis_tlast,
    input logic   [      OUT_USER_WIDTH-1:0] m_axis_tuser,
    input logic                              cpl_valid,
    input logic                              cpl_ready,
    input logic   [           TAG_WIDTH-1:0] cpl_tag,
    input logic   [        STATUS_WIDTH-1:0] cpl_status,
    input logic                              cpl_retry,
    input logic   [         STAGE_WIDTH-1:0] cpl_stage,
    input logic   [          ITER_WIDTH-1:0] cpl_iterations,
    input logic   [     BIT_COUNT_WIDTH-1:0] cpl_corrected,
    input logic   [     BIT_COUNT_WIDTH-1:0] cpl_up,
    input logic   [          SLOT_WIDTH-1:0] cpl_slot,
    input logic                              cpl_bank,
    input logic   [       RESTART_WIDTH-1:0] cpl_restarts,
    input logic                              irq,
    // verilator lint_off UNUSEDSIGNAL
    // Only some fields of the records are checked here
    input done_t                             record,
    input logic   [      WORD_INDEX_WIDTH:0] record_words,
    input logic                              streaming,
    input logic                              take,
    input logic                              pick_soft,
    input done_t                             incoming,
    // verilator lint_on UNUSEDSIGNAL
    input logic   [PREFETCH_COUNT_WIDTH-1:0] prefetch_count,
    input logic   [PREFETCH_INDEX_WIDTH-1:0] prefetch_head,
    input logic   [PREFETCH_INDEX_WIDTH-1:0] prefetch_tail,
    input logic                              prefetch_push,
    input logic                              prefetch_pop,
    input logic   [PREFETCH_COUNT_WIDTH-1:0] reads_in_flight,
    input logic                              response_expected,
    input logic                              response_present,
    input logic                              error_valid,
    input logic   [           TAG_WIDTH-1:0] error_tag,
    input logic   [          SLOT_WIDTH-1:0] error_slot,
    input logic   [       CONTEXT_WIDTH-1:0] error_context,
    input store_e                            error_store,
    input logic                              error_bit_phase,

    // Register accesses and the tracker
          acf_stat_if.out                                     stat,
          acf_track_if.out                                    track,
    input logic                                               cpl_handshake,
    input logic            [SLOT_COUNT*READ_OFFSET_WIDTH-1:0] read_offset,
    input logic                                               offset_write,
    input logic            [                  SLOT_WIDTH-1:0] offset_write_slot,
    input offset_t                                            offset_write_value,
    input accumulator_t    [                  SLOT_COUNT-1:0] track_accumulator,
    input logic                                               track_at_bound,
    input logic            [                  SLOT_COUNT-1:0] track_mark
);

  // Failures seen, read by unit testbenches
  int unsigned failures = 0;

  logic [WORD_INDEX_WIDTH:0] beats_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) beats_sent <= '0;
    else if (cpl_valid && cpl_ready) beats_sent <= '0;
    else if (m_axis_tvalid && m_axis_tready) beats_sent <= beats_sent + 1'b1;
  end

  // Handshakes
  a_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else begin
    failures++;
    $error("output beat changed or withdrawn before it was accepted");
  end

  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      {
        cpl_tag,
        cpl_status,
        cpl_retry,
        cpl_stage,
        cpl_iterations,
        cpl_corrected,
        cpl_up,
        cpl_slot,
        cpl_bank,
        cpl_restarts
      }
  ))
  else begin
    failures++;
    $error("completion changed or withdrawn before it was accepted");
  end

  // One job at a time, beats before completion
  a_beat_or_completion :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_axis_tvalid && cpl_valid))
  else begin
    failures++;
    $error("output beat and completion presented together");
  end

  a_beat_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> streaming && beats_sent < record_words && m_axis_tuser == record.tag)
  else begin
    failures++;
    $error("output beat outside the held job");
  end

  a_tlast_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tlast == (beats_sent == record_words - 1'b1))
  else begin
    failures++;
    $error("TLAST on beat %0d of %0d", beats_sent, record_words);
  end

  a_cpl_after_data :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> beats_sent == record_words)
  else begin
    failures++;
    $error("completion after %0d of %0d beats", beats_sent, record_words);
  end

  a_cpl_iterations :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> 32'(cpl_iterations) <= MAX_ITERATIONS)
  else begin
    failures++;
    $error("completion with %0d iterations", cpl_iterations);
  end

  // A status without data carries no beats and no decoding figures
  a_no_data_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && cpl_status inside {STATUS_PROFILE_ERROR, STATUS_FRAMING_ERROR, STATUS_INVALID,
                                      STATUS_ABORTED, STATUS_STATE_ERROR} |->
      record_words == '0 && cpl_stage == STAGE_NONE && !cpl_retry && cpl_iterations == '0 &&
      cpl_corrected == '0 && cpl_up == '0)
  else begin
    failures++;
    $error("completion with status %0d reports data or decoding figures", cpl_status);
  end

  // Up errors are some of the corrected positions
  a_cpl_up_within_corrected :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> cpl_up <= cpl_corrected)
  else begin
    failures++;
    $error("completion with %0d up errors of %0d corrected", cpl_up, cpl_corrected);
  end

  // Restarts: none in the hard path, and kept through an abort
  a_hard_no_restarts :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !pick_soft |-> incoming.restarts == '0)
  else begin
    failures++;
    $error("hard-path record with %0d restarts", incoming.restarts);
  end

  a_restarts_kept :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> record.restarts == $past(
      incoming.restarts
  ))
  else begin
    failures++;
    $error("restart count changed on intake");
  end

  a_state_error_soft :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && incoming.status == STATUS_STATE_ERROR |-> pick_soft &&
      incoming.source == SOURCE_NONE)
  else begin
    failures++;
    $error("STATE_ERROR record outside the soft path or with data");
  end

  a_state_error_known :
  assert property (@(posedge clk) disable iff (!rst_n) error_valid |-> !$isunknown(
      {error_tag, error_slot, error_context, error_store, error_bit_phase}
  ))
  else begin
    failures++;
    $error("state parity error reported with unknown fields");
  end

  // Only contexts 0 to 2 exist
  a_state_error_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      error_valid |-> 32'(error_context) < CONTEXT_COUNT)
  else begin
    failures++;
    $error("state parity error reported in context %0d", error_context);
  end

  // Stale marks of the held record: taken with the mark of the take cycle, set by a write of its
  // slot while it streams or waits for its handshake, and never cleared before the handshake
  logic taken_stale;

  always_ff @(posedge clk) begin
    taken_stale <= incoming.stale || track_mark[incoming.slot];
  end

  a_record_stale_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> record.stale == taken_stale)
  else begin
    failures++;
    $error("record took stale mark %0d", record.stale);
  end

  a_record_stale_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      (streaming || cpl_valid) && !take && track_mark[record.slot] |=> record.stale)
  else begin
    failures++;
    $error("offset write of slot %0d left its held record unmarked", record.slot);
  end

  a_record_stale_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (streaming || cpl_valid) && !take && record.stale |=> record.stale)
  else begin
    failures++;
    $error("stale mark of the held record cleared before its handshake");
  end

  // Record intake
  a_take_when_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> prefetch_count == '0 && reads_in_flight == '0)
  else begin
    failures++;
    $error("record taken while data of the previous job is still held");
  end

  // Every source a record can name has a read port
  a_source_supported :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> incoming.source inside {SOURCE_NONE, SOURCE_HARD_STAGING, SOURCE_ENC_STAGING,
                                       SOURCE_READ0, SOURCE_SOFT_STAGING})
  else begin
    failures++;
    $error("record names source %0d, which acf_out cannot read", incoming.source);
  end

  // Soft staging holds OK soft results only
  a_soft_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && incoming.source == SOURCE_SOFT_STAGING |->
      incoming.status == STATUS_OK && incoming.stage inside {STAGE_SOFT1, STAGE_SOFT3})
  else begin
    failures++;
    $error("soft staging named by a record that is not an OK soft result");
  end

  // Prefetch FIFO
  a_prefetch_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      prefetch_push && !prefetch_pop |-> prefetch_count == '0 || prefetch_head != prefetch_tail)
  else begin
    failures++;
    $error("prefetch FIFO overflow");
  end

  a_prefetch_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_pop |-> prefetch_count != '0)
  else begin
    failures++;
    $error("prefetch FIFO underflow");
  end

  a_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(prefetch_count) + 32'(reads_in_flight) <= PREFETCH_DEPTH)
  else begin
    failures++;
    $error("more reads requested than the prefetch FIFO can hold");
  end

  a_read_data_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) response_expected |-> response_present)
  else begin
    failures++;
    $error("read data missing %0d cycles after the request", SRAM_READ_LATENCY);
  end

  // Outputs stay low in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid && !cpl_valid && !irq)
  else begin
    failures++;
    $error("valid or interrupt high during reset");
  end

  // Tracker registers on the forwarded APB requests. A write to TRACK_OFFSET must carry all four
  // strobes and a 32-bit two's complement value within the bound of that cycle.
  localparam int unsigned TRACK_RANGE_LSB = 2 + SLOT_WIDTH;
  localparam int unsigned COUNTER_SLOT_LSB = $clog2(COUNTER_SLOT_STRIDE);

  logic                         offset_access;
  logic                         accumulator_access;
  logic        [SLOT_WIDTH-1:0] access_slot;
  logic signed [WORD_WIDTH-1:0] request_value;
  logic signed [WORD_WIDTH-1:0] request_bound;
  logic                         offset_allowed;

  assign offset_access = stat.req && stat.addr[1:0] == '0 &&
      stat.addr[APB_ADDR_WIDTH-1:TRACK_RANGE_LSB] ==
      REG_TRACK_OFFSET_BASE[APB_ADDR_WIDTH-1:TRACK_RANGE_LSB];
  assign accumulator_access = stat.req && stat.addr[1:0] == '0 &&
      stat.addr[APB_ADDR_WIDTH-1:TRACK_RANGE_LSB] ==
      REG_TRACK_ACCUMULATOR_BASE[APB_ADDR_WIDTH-1:TRACK_RANGE_LSB];
  assign access_slot = stat.addr[2+:SLOT_WIDTH];
  assign request_value = signed'(stat.wdata);
  assign request_bound = signed'(WORD_WIDTH'(track.bound));
  assign offset_allowed = stat.strb == '1 && request_value <= request_bound &&
      request_value >= -request_bound;

  function automatic logic [WORD_WIDTH-1:0] sign_extend_offset(offset_t value);
    return {{(WORD_WIDTH - READ_OFFSET_WIDTH) {value[READ_OFFSET_WIDTH-1]}}, value};
  endfunction

  function automatic logic [WORD_WIDTH-1:0] saturating_add(logic [WORD_WIDTH-1:0] count,
                                                           logic [BIT_COUNT_WIDTH-1:0] amount);
    logic [WORD_WIDTH:0] sum;
    sum = {1'b0, count} + (WORD_WIDTH + 1)'(amount);
    return sum[WORD_WIDTH] ? '1 : sum[WORD_WIDTH-1:0];
  endfunction

  function automatic logic [WORD_WIDTH-1:0] sign_extend_accumulator(accumulator_t value);
    return {{(WORD_WIDTH - ACCUMULATOR_WIDTH) {value[ACCUMULATOR_WIDTH-1]}}, value};
  endfunction

  a_offset_write_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      offset_write == (offset_access && stat.write && offset_allowed))
  else begin
    failures++;
    $error("offset write pulse %0b for a request that allows %0b", offset_write,
           offset_access && stat.write && offset_allowed);
  end

  a_offset_write_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      offset_write |-> offset_write_slot == access_slot &&
      offset_write_value == offset_t'(stat.wdata[READ_OFFSET_WIDTH-1:0]))
  else begin
    failures++;
    $error("offset write to slot %0d with value %0d", offset_write_slot, offset_write_value);
  end

  a_offset_write_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      offset_access && stat.write |=> stat.error == !$past(
      offset_allowed
  ))
  else begin
    failures++;
    $error("TRACK_OFFSET write answered with PSLVERR %0b", stat.error);
  end

  logic                     written_due;
  logic    [SLOT_WIDTH-1:0] written_slot;
  offset_t                  written_value;

  always_ff @(posedge clk) begin
    if (!rst_n) written_due <= 1'b0;
    else written_due <= offset_write;
    written_slot  <= offset_write_slot;
    written_value <= offset_write_value;
  end

  a_offset_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      written_due |-> read_offset[written_slot*READ_OFFSET_WIDTH+:READ_OFFSET_WIDTH] == written_value)
  else begin
    failures++;
    $error("offset port does not show the offset written to slot %0d", written_slot);
  end

  a_accumulator_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) accumulator_access && stat.write |=> stat.error)
  else begin
    failures++;
    $error("TRACK_ACCUMULATOR write accepted");
  end

  a_at_bound_after_completion :
  assert property (@(posedge clk) disable iff (!rst_n) track_at_bound |-> $past(cpl_handshake))
  else begin
    failures++;
    $error("TRACK interrupt event without a completion in the cycle before");
  end

  // Shadows of the UP counters and of the TRACK interrupt bits. A completion counts in the cycle
  // after its handshake, and a write in that cycle clears the counter and wins.
  logic [     SLOT_COUNT-1:0][WORD_WIDTH-1:0] up_shadow;
  logic                                       up_event;
  logic [     SLOT_WIDTH-1:0]                 up_event_slot;
  logic [BIT_COUNT_WIDTH-1:0]                 up_event_amount;
  logic                                       up_access;
  logic [     SLOT_WIDTH-1:0]                 up_access_slot;
  logic                                       track_status;
  logic                                       track_enable;
  logic                                       track_clear;
  logic                                       read_due;
  logic [     WORD_WIDTH-1:0]                 read_expected;
  logic [     WORD_WIDTH-1:0]                 read_mask;
  logic [ APB_ADDR_WIDTH-1:0]                 read_addr;

  assign up_access = stat.req && stat.addr >= REG_COUNTER_BASE &&
      32'(stat.addr - REG_COUNTER_BASE) < SLOT_COUNT * COUNTER_SLOT_STRIDE &&
      32'(stat.addr - REG_COUNTER_BASE) % COUNTER_SLOT_STRIDE == COUNTER_UP_OFFSET;
  assign up_access_slot = SLOT_WIDTH'((stat.addr - REG_COUNTER_BASE) >> COUNTER_SLOT_LSB);
  assign track_clear = stat.req && stat.write && stat.addr == REG_IRQ_STATUS && stat.strb[0] &&
      stat.wdata[IRQ_TRACK];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_event <= 1'b0;
      up_shadow <= '0;
      track_status <= 1'b0;
      track_enable <= 1'b0;
    end else begin
      up_event <= cpl_handshake && cpl_status == STATUS_OK;
      for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
        if (up_access && stat.write && up_access_slot == SLOT_WIDTH'(slot)) begin
          up_shadow[slot] <= '0;
        end else if (up_event && up_event_slot == SLOT_WIDTH'(slot)) begin
          up_shadow[slot] <= saturating_add(up_shadow[slot], up_event_amount);
        end
      end
      track_status <= (track_status && !track_clear) || track_at_bound;
      if (stat.req && stat.write && stat.addr == REG_IRQ_ENABLE && stat.strb[0]) begin
        track_enable <= stat.wdata[IRQ_TRACK];
      end
    end
    up_event_slot   <= cpl_slot;
    up_event_amount <= cpl_up;
  end

  // Expected answer to a read, taken in the request cycle as the unit does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_due <= 1'b0;
    end else begin
      read_due <= stat.req && !stat.write &&
          (up_access || offset_access || accumulator_access || stat.addr == REG_IRQ_STATUS ||
           stat.addr == REG_IRQ_ENABLE);
    end
    read_addr <= stat.addr;
    read_mask <= '1;
    if (up_access) begin
      read_expected <= up_shadow[up_access_slot];
    end else if (offset_access) begin
      read_expected <= sign_extend_offset(
          offset_t'(read_offset[access_slot*READ_OFFSET_WIDTH+:READ_OFFSET_WIDTH]));
    end else if (accumulator_access) begin
      read_expected <= sign_extend_accumulator(track_accumulator[access_slot]);
    end else begin
      read_expected <= WORD_WIDTH'(stat.addr == REG_IRQ_STATUS ? track_status : track_enable) <<
          IRQ_TRACK;
      read_mask <= '0;
      read_mask[IRQ_TRACK] <= 1'b1;
    end
  end

  a_tracking_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_due |-> (stat.rdata & read_mask) == read_expected)
  else begin
    failures++;
    $error("read of 0x%0h returned %08h, expected %08h under mask %08h", $sampled(read_addr),
           $sampled(stat.rdata), $sampled(read_expected), $sampled(read_mask));
  end

  a_track_irq_line :
  assert property (@(posedge clk) disable iff (!rst_n) track_status && track_enable |=> irq)
  else begin
    failures++;
    $error("TRACK status and enable set without the interrupt line");
  end

endmodule

bind acf_out acf_out_chk u_chk (.*);

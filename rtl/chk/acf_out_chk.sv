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
    input logic                              error_bit_phase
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
      cpl_corrected == '0)
  else begin
    failures++;
    $error("completion with status %0d reports data or decoding figures", cpl_status);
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

endmodule

bind acf_out acf_out_chk u_chk (.*);

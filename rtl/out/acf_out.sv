// Output unit: takes finished jobs from the hard and soft paths one at a time, alternating
// between the paths when both have one, streams the job's data from its staging or read-buffer
// region and then presents its completion. Reads start in the cycle a record is taken and run
// ahead into a small prefetch FIFO, so the next job's first beat follows a completion handshake
// after two idle cycles. The unit also holds the per-slot counters, the last state parity error,
// the interrupt registers and the read-threshold tracker, which the OK decodes of each slot steer.
module acf_out
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic [    WORD_WIDTH-1:0] m_axis_tdata,
    output logic                      m_axis_tvalid,
    input  logic                      m_axis_tready,
    output logic                      m_axis_tlast,
    output logic [OUT_USER_WIDTH-1:0] m_axis_tuser,

    output logic                       cpl_valid,
    input  logic                       cpl_ready,
    output logic [      TAG_WIDTH-1:0] cpl_tag,
    output logic [   STATUS_WIDTH-1:0] cpl_status,
    output logic                       cpl_retry,
    output logic [    STAGE_WIDTH-1:0] cpl_stage,
    output logic [     ITER_WIDTH-1:0] cpl_iterations,
    output logic [BIT_COUNT_WIDTH-1:0] cpl_corrected,
    output logic [BIT_COUNT_WIDTH-1:0] cpl_up,
    output logic [     SLOT_WIDTH-1:0] cpl_slot,
    output logic                       cpl_bank,
    output logic [  RESTART_WIDTH-1:0] cpl_restarts,

    output logic [SLOT_COUNT*READ_OFFSET_WIDTH-1:0] read_offset,

    output logic irq,

    acf_done_if.out hard_done,
    acf_done_if.out soft_done,

    acf_sram_rd_if.reader hard_rd,
    acf_sram_rd_if.reader enc_rd,
    acf_sram_rd_if.reader read0_rd,
    acf_sram_rd_if.reader soft_rd,

    acf_abort_if.sink      abort,
    acf_stat_if.out        stat,
    acf_state_error_if.out state_error,
    acf_track_if.out       track,
    acf_stale_if.out       stale
);

  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_INDEX_WIDTH = $clog2(PREFETCH_DEPTH);
  localparam int unsigned PREFETCH_COUNT_WIDTH = PREFETCH_INDEX_WIDTH + 1;
  localparam int unsigned BEAT_COUNT_WIDTH = WORD_INDEX_WIDTH + 1;
  localparam logic [BEAT_COUNT_WIDTH-1:0] ONE_BEAT = 1;

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_STREAM,
    OUT_COMPLETE
  } out_state_e;

  typedef enum logic {
    PATH_HARD = 1'b0,
    PATH_SOFT = 1'b1
  } path_e;

  typedef struct packed {
    logic    valid;
    source_e source;
    logic    last;
  } read_slot_t;

  typedef struct packed {
    logic [WORD_WIDTH-1:0] data;
    logic                  last;
  } beat_t;

  function automatic logic source_readable(source_e source);
    return source == SOURCE_HARD_STAGING || source == SOURCE_ENC_STAGING ||
        source == SOURCE_READ0 || source == SOURCE_SOFT_STAGING;
  endfunction

  function automatic logic [BEAT_COUNT_WIDTH-1:0] record_beats(
      source_e source, logic [BIT_COUNT_WIDTH-1:0] bit_count);
    return source_readable(source) ? bits_to_words(bit_count) : '0;
  endfunction

  // Bits of the last beat that carry data. Read-buffer words hold a whole pass, so the parity
  // bits above an UNCORRECTABLE job's information bits must be cleared on the way out.
  function automatic logic [WORD_WIDTH-1:0] last_beat_mask(logic [BIT_INDEX_WIDTH-1:0] tail);
    return tail == '0 ? '1 : ~({WORD_WIDTH{1'b1}} << tail);
  endfunction

  function automatic done_t make_aborted(done_t rec);
    done_t result;
    result = rec;
    result.status = STATUS_ABORTED;
    result.source = SOURCE_NONE;
    result.corrected = '0;
    result.up = '0;
    result.retry = 1'b0;
    result.stage = STAGE_NONE;
    result.iterations = '0;
    result.bit_count = '0;
    return result;
  endfunction

  out_state_e                            state;
  done_t                                 record;
  path_e                                 record_path;
  logic       [    BEAT_COUNT_WIDTH-1:0] record_words;
  logic                                  streaming;
  logic                                  started;
  logic       [    BEAT_COUNT_WIDTH-1:0] read_word;
  path_e                                 last_path;

  // Prefetch FIFO and reads in flight
  beat_t      [      PREFETCH_DEPTH-1:0] prefetch;
  logic       [PREFETCH_INDEX_WIDTH-1:0] prefetch_head;
  logic       [PREFETCH_INDEX_WIDTH-1:0] prefetch_tail;
  logic       [PREFETCH_COUNT_WIDTH-1:0] prefetch_count;
  logic                                  prefetch_push;
  logic                                  prefetch_pop;
  read_slot_t [   SRAM_READ_LATENCY-1:0] read_pipe;
  logic       [PREFETCH_COUNT_WIDTH-1:0] reads_in_flight;

  // Record intake and arbitration
  logic                                  cpl_handshake;
  logic                                  intake_open;
  logic                                  running;
  logic                                  pick_soft;
  logic                                  take;
  done_t                                 incoming;
  logic       [    BEAT_COUNT_WIDTH-1:0] incoming_words;
  logic                                  abort_incoming;
  logic                                  abort_held;
  logic       [          SLOT_COUNT-1:0] track_mark;

  assign streaming = state == OUT_STREAM;
  // Out of reset since the last edge. Record intake uses this flag rather than rst_n, so that the
  // reset pin does not reach job tracking's completion registers through the ready signals.
  always_ff @(posedge clk) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  assign cpl_valid = rst_n && state == OUT_COMPLETE;
  assign cpl_handshake = cpl_valid && cpl_ready;
  assign intake_open = running && (state == OUT_IDLE || (state == OUT_COMPLETE && cpl_ready));

  assign pick_soft = soft_done.valid && (!hard_done.valid || last_path == PATH_HARD);
  assign hard_done.ready = intake_open && !pick_soft;
  assign soft_done.ready = intake_open && pick_soft;
  assign take = (hard_done.valid && hard_done.ready) || (soft_done.valid && soft_done.ready);
  assign incoming = pick_soft ? soft_done.rec : hard_done.rec;
  assign incoming_words = record_beats(incoming.source, incoming.bit_count);

  // Abort applies until the job has presented anything
  assign abort_incoming = abort.valid && incoming.owner && abort.tag == incoming.tag;
  assign abort_held = abort.valid && record.owner && abort.tag == record.tag && streaming &&
      !started && !m_axis_tvalid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= OUT_IDLE;
      last_path <= PATH_SOFT;
      started <= 1'b0;
    end else begin
      if (take) begin
        last_path <= pick_soft ? PATH_SOFT : PATH_HARD;
        started   <= 1'b0;
        if (abort_incoming || incoming_words == '0) state <= OUT_COMPLETE;
        else state <= OUT_STREAM;
      end else begin
        case (state)
          OUT_STREAM: begin
            if (m_axis_tvalid) started <= 1'b1;
            if (abort_held || (prefetch_pop && m_axis_tlast)) state <= OUT_COMPLETE;
          end
          OUT_COMPLETE: begin
            if (cpl_handshake) state <= OUT_IDLE;
          end
          OUT_IDLE: ;
          default:  state <= OUT_IDLE;
        endcase
      end
    end
  end

  // The record is live until its completion handshake, so offset writes of its slot mark it stale
  // while it streams and waits, and a take keeps the mark of its own cycle
  always_ff @(posedge clk) begin
    if (take) begin
      record <= stale_marked(abort_incoming ? make_aborted(incoming) : incoming, track_mark);
      record_path <= pick_soft ? PATH_SOFT : PATH_HARD;
      record_words <= abort_incoming ? '0 : incoming_words;
    end else if (abort_held) begin
      record <= make_aborted(stale_marked(record, track_mark));
      record_words <= '0;
    end else if (state != OUT_IDLE && track_mark[record.slot]) begin
      record.stale <= 1'b1;
    end
  end

  // Read issue
  source_e                         read_source;
  logic    [  JOB_INDEX_WIDTH-1:0] read_job;
  logic    [ WORD_INDEX_WIDTH-1:0] read_index;
  logic                            read_last;
  logic                            read_wanted;
  logic                            read_request;
  logic                            read_granted;
  logic    [REGION_ADDR_WIDTH-1:0] read_addr;

  assign read_source = take ? incoming.source : record.source;
  assign read_job = take ? incoming.job : record.job;
  assign read_index = take ? '0 : read_word[WORD_INDEX_WIDTH-1:0];
  assign read_last = take ? incoming_words == ONE_BEAT : read_word == record_words - ONE_BEAT;
  assign read_wanted = take ? !abort_incoming && incoming_words != '0 :
      streaming && !abort_held && read_word != record_words;
  assign read_request = read_wanted &&
      prefetch_count + reads_in_flight < PREFETCH_COUNT_WIDTH'(PREFETCH_DEPTH);
  assign read_addr = {read_job, read_index};

  assign hard_rd.req = read_request && read_source == SOURCE_HARD_STAGING;
  assign enc_rd.req = read_request && read_source == SOURCE_ENC_STAGING;
  assign read0_rd.req = read_request && read_source == SOURCE_READ0;
  assign soft_rd.req = read_request && read_source == SOURCE_SOFT_STAGING;
  assign hard_rd.addr = read_addr;
  assign enc_rd.addr = read_addr;
  assign read0_rd.addr = read_addr;
  assign soft_rd.addr = read_addr;
  assign read_granted = (hard_rd.req && hard_rd.gnt) || (enc_rd.req && enc_rd.gnt) ||
      (read0_rd.req && read0_rd.gnt) || (soft_rd.req && soft_rd.gnt);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_word <= '0;
    end else if (take) begin
      read_word <= BEAT_COUNT_WIDTH'(read_granted);
    end else if (read_granted) begin
      read_word <= read_word + ONE_BEAT;
    end
  end

  // Reads in flight. An abort drops them, so their data never reaches the FIFO.
  always_ff @(posedge clk) begin
    if (!rst_n || abort_held) begin
      read_pipe <= '0;
    end else begin
      read_pipe[0] <= '{valid: read_granted, source: read_source, last: read_last};
      for (int unsigned stage = 1; stage < SRAM_READ_LATENCY; stage++) begin
        read_pipe[stage] <= read_pipe[stage-1];
      end
    end
  end

  always_comb begin
    reads_in_flight = '0;
    for (int unsigned stage = 0; stage < SRAM_READ_LATENCY; stage++) begin
      reads_in_flight = reads_in_flight + PREFETCH_COUNT_WIDTH'(read_pipe[stage].valid);
    end
  end

  // Read data
  read_slot_t                  response;
  logic                        response_expected;
  logic                        response_present;
  logic       [WORD_WIDTH-1:0] response_data;

  assign response = read_pipe[SRAM_READ_LATENCY-1];
  assign response_expected = response.valid;

  always_comb begin
    if (response.source == SOURCE_HARD_STAGING) begin
      response_present = hard_rd.rvalid;
      response_data = hard_rd.rdata;
    end else if (response.source == SOURCE_ENC_STAGING) begin
      response_present = enc_rd.rvalid;
      response_data = enc_rd.rdata;
    end else if (response.source == SOURCE_SOFT_STAGING) begin
      response_present = soft_rd.rvalid;
      response_data = soft_rd.rdata;
    end else begin
      response_present = read0_rd.rvalid;
      response_data = read0_rd.rdata;
    end
  end

  // Prefetch FIFO
  assign prefetch_push = response_expected && response_present && !abort_held;
  assign prefetch_pop  = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk) begin
    if (!rst_n || abort_held) begin
      prefetch_head  <= '0;
      prefetch_tail  <= '0;
      prefetch_count <= '0;
    end else begin
      if (prefetch_push) prefetch_tail <= prefetch_tail + 1'b1;
      if (prefetch_pop) prefetch_head <= prefetch_head + 1'b1;
      if (prefetch_push && !prefetch_pop) prefetch_count <= prefetch_count + 1'b1;
      else if (prefetch_pop && !prefetch_push) prefetch_count <= prefetch_count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (prefetch_push) begin
      prefetch[prefetch_tail] <= '{
          data:
          response.last
          ?
          response_data & last_beat_mask(record.bit_count[BIT_INDEX_WIDTH-1:0])
          :
          response_data,
          last: response.last
      };
    end
  end

  // Output stream
  assign m_axis_tvalid = rst_n && streaming && prefetch_count != '0;
  assign m_axis_tdata = prefetch[prefetch_head].data;
  assign m_axis_tlast = prefetch[prefetch_head].last;
  assign m_axis_tuser = record.tag;

  // Completion
  assign cpl_tag = record.tag;
  assign cpl_status = record.status;
  assign cpl_retry = record.retry;
  assign cpl_stage = record.stage;
  assign cpl_iterations = record.iterations;
  assign cpl_corrected = record.corrected;
  assign cpl_up = record.up;
  assign cpl_slot = record.slot;
  assign cpl_bank = record.bank;
  assign cpl_restarts = record.restarts;

  assign hard_done.complete_valid = cpl_handshake && record_path == PATH_HARD;
  assign soft_done.complete_valid = cpl_handshake && record_path == PATH_SOFT;
  assign hard_done.complete_rec = record;
  assign soft_done.complete_rec = record;

  // Counted state parity errors
  logic                       error_valid;
  logic   [    TAG_WIDTH-1:0] error_tag;
  logic   [   SLOT_WIDTH-1:0] error_slot;
  logic   [CONTEXT_WIDTH-1:0] error_context;
  store_e                     error_store;
  logic                       error_bit_phase;

  assign error_valid = state_error.valid;
  assign error_tag = state_error.tag;
  assign error_slot = state_error.slot;
  assign error_context = state_error.context_id;
  assign error_store = state_error.store;
  assign error_bit_phase = state_error.bit_phase;

  // Read-threshold tracking
  logic                          offset_write;
  logic         [SLOT_WIDTH-1:0] offset_write_slot;
  offset_t                       offset_write_value;
  offset_t      [SLOT_COUNT-1:0] track_offset;
  accumulator_t [SLOT_COUNT-1:0] track_accumulator;
  logic                          track_at_bound;

  acf_out_track u_track (
      .clk               (clk),
      .rst_n             (rst_n),
      .cpl_handshake     (cpl_handshake),
      .cpl_status        (record.status),
      .cpl_stage         (record.stage),
      .cpl_slot          (record.slot),
      .cpl_limit         (record.limit),
      .cpl_stale         (record.stale),
      .cpl_corrected     (record.corrected),
      .cpl_up            (record.up),
      .offset_write      (offset_write),
      .offset_write_slot (offset_write_slot),
      .offset_write_value(offset_write_value),
      .track             (track),
      .offset            (track_offset),
      .accumulator       (track_accumulator),
      .mark              (track_mark),
      .at_bound          (track_at_bound)
  );

  // Zero from the first cycle of a reset, before the tracker's registers have seen it
  assign read_offset = rst_n ? track_offset : '0;
  assign stale.mark  = track_mark;

  acf_out_regs u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .cpl_handshake     (cpl_handshake),
      .cpl_status        (record.status),
      .cpl_stage         (record.stage),
      .cpl_iterations    (record.iterations),
      .cpl_corrected     (record.corrected),
      .cpl_up            (record.up),
      .cpl_slot          (record.slot),
      .error_valid       (error_valid),
      .error_tag         (error_tag),
      .error_slot        (error_slot),
      .error_context     (error_context),
      .error_store       (error_store),
      .error_bit_phase   (error_bit_phase),
      .bound             (track.bound),
      .offset            (track_offset),
      .accumulator       (track_accumulator),
      .at_bound          (track_at_bound),
      .offset_write      (offset_write),
      .offset_write_slot (offset_write_slot),
      .offset_write_value(offset_write_value),
      .irq               (irq),
      .stat              (stat)
  );

endmodule

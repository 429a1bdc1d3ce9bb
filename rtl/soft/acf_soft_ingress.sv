// Input framing for acf_soft. Dispatched jobs wait in a four-entry queue, and the head job's next pass is
// the one expected on the wire. A first beat is compared with every job that still expects passes (the
// queue and the pending jobs of job tracking's waiting list) and is taken as pass data, dropped as stray
// at once, or held while the passes ahead of it close and its job is dispatched. Pass data is aligned to
// its own length and routed to the hard or encoder stream and the read buffer.
module acf_soft_ingress
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [   WORD_WIDTH-1:0] s_axis_tdata,
    input  logic                     s_axis_tvalid,
    output logic                     s_axis_tready,
    input  logic                     s_axis_tlast,
    input  logic [IN_USER_WIDTH-1:0] s_axis_tuser,

    acf_dispatch_if.ingress dispatch,
    acf_pass_if.ingress     pass,
    acf_word_if.source      hard_words,
    acf_word_if.source      enc_words,
    acf_sram_wr_if.writer   read_buffer_wr
);

  localparam int unsigned QUEUE_COUNT_WIDTH = JOB_INDEX_WIDTH + 1;

  typedef struct packed {
    logic [JOB_INDEX_WIDTH-1:0]  job;
    logic [TAG_WIDTH-1:0]        tag;
    logic [PASS_WIDTH-1:0]       last_pass;
    route_e                      route;
    code_e                       code;
    logic [POS_WIDTH-1:0]        shortening;
    logic [WORD_INDEX_WIDTH-1:0] last_word;
    logic [BIT_INDEX_WIDTH-1:0]  pad;
  } job_entry_t;

  localparam int unsigned JOB_ENTRY_WIDTH = $bits(job_entry_t);

  typedef struct packed {
    logic [WORD_WIDTH-1:0]      data;
    logic [WORD_WIDTH-1:0]      raw;
    logic                       first;
    logic                       last;
    word_meta_t                 meta;
    logic [BIT_COUNT_WIDTH-1:0] count;
    logic [BIT_COUNT_WIDTH-1:0] up;
  } stream_word_t;

  localparam int unsigned STREAM_WORD_WIDTH = $bits(stream_word_t);

  typedef enum logic [1:0] {
    PASS_IDLE,
    PASS_OPEN,
    PASS_FILL
  } pass_state_e;

  // Dispatch queue, entry 0 is the head
  job_entry_t   [     FLIGHT_COUNT-1:0] queue;
  job_entry_t   [     FLIGHT_COUNT-1:0] queue_shifted;
  logic         [QUEUE_COUNT_WIDTH-1:0] queue_count;
  logic                                 queue_take;
  logic                                 queue_pop;
  job_entry_t                           dispatched_entry;
  logic         [  BIT_COUNT_WIDTH-1:0] dispatched_bits;
  job_entry_t                           head;
  logic                                 head_valid;
  logic         [     FLIGHT_COUNT-1:0] queue_valid;
  logic         [     FLIGHT_COUNT-1:0] write_kept;
  logic         [     FLIGHT_COUNT-1:0] write_popped;

  // Pass tracking
  pass_state_e                          pass_state;
  logic         [       PASS_WIDTH-1:0] expect_pass;
  logic         [ WORD_INDEX_WIDTH-1:0] word_index;
  logic         [       WORD_WIDTH-1:0] previous_raw;

  // Beat fields and classification
  logic                                 beat_first;
  logic         [       PASS_WIDTH-1:0] beat_pass;
  logic         [        TAG_WIDTH-1:0] beat_tag;
  logic                                 head_match;
  logic         [     FLIGHT_COUNT-1:1] queue_named;
  logic         [    PENDING_DEPTH-1:0] waiting_named;
  logic                                 names_expected;
  logic                                 names_ahead;
  logic                                 pass_idle;
  logic                                 pass_open;
  logic                                 beat_data;
  logic                                 beat_stray;
  logic                                 beat_accept;
  logic                                 close_ahead;

  // Current pass routing
  logic                                 to_hard;
  logic                                 to_enc;
  logic                                 to_stream;
  logic                                 to_read_buffer;
  logic                                 stream_room;
  logic                                 hard_in_ready;
  logic                                 enc_in_ready;
  logic                                 hard_push;
  logic                                 enc_push;

  // Word datapath
  logic                                 at_last_word;
  logic                                 data_word;
  logic                                 fill_word;
  logic         [       WORD_WIDTH-1:0] raw_mask;
  logic         [       WORD_WIDTH-1:0] current_raw;
  logic         [       WORD_WIDTH-1:0] prior_raw;
  logic         [       WORD_WIDTH-1:0] aligned;
  stream_word_t                         stream_word;
  stream_word_t                         hard_out;
  stream_word_t                         enc_out;

  // Close decision
  logic                                 close_now;
  logic                                 close_framing;
  logic                                 short_fill;

  // Dispatch queue
  assign dispatched_bits = pass_bits(dispatch.code, dispatch.shortening, dispatch.op);

  always_comb begin
    dispatched_entry.job        = dispatch.job;
    dispatched_entry.tag        = dispatch.tag;
    dispatched_entry.last_pass  = dispatch.pass_count - 1'b1;
    dispatched_entry.route      = dispatch.route;
    dispatched_entry.code       = dispatch.code;
    dispatched_entry.shortening = dispatch.shortening;
    dispatched_entry.last_word  = WORD_INDEX_WIDTH'(bits_to_words(dispatched_bits) - 1'b1);
    dispatched_entry.pad        = pad_bits(dispatched_bits);
  end

  assign dispatch.ready = queue_count != QUEUE_COUNT_WIDTH'(FLIGHT_COUNT);
  assign queue_take = dispatch.valid && dispatch.ready;
  assign queue_pop = close_now && expect_pass == head.last_pass;
  assign queue_shifted = queue >> JOB_ENTRY_WIDTH;

  // Entry writes for both outcomes of the pop, which is picked last because it settles late
  always_comb begin
    for (int unsigned entry = 0; entry < FLIGHT_COUNT; entry++) begin
      write_kept[entry]   = queue_take && queue_count == QUEUE_COUNT_WIDTH'(entry);
      write_popped[entry] = queue_take && queue_count == QUEUE_COUNT_WIDTH'(entry + 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count <= '0;
    end else begin
      case ({
        queue_take, queue_pop
      })
        2'b10:   queue_count <= queue_count + 1'b1;
        2'b01:   queue_count <= queue_count - 1'b1;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < FLIGHT_COUNT; entry++) begin
      if (queue_pop) begin
        queue[entry] <= write_popped[entry] ? dispatched_entry : queue_shifted[entry];
      end else if (write_kept[entry]) begin
        queue[entry] <= dispatched_entry;
      end
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < FLIGHT_COUNT; entry++) begin
      queue_valid[entry] = queue_count > QUEUE_COUNT_WIDTH'(entry);
    end
  end

  assign head = queue[0];
  assign head_valid = queue_valid[0];

  // Routing of the expected pass
  assign to_hard = head.route == ROUTE_HARD && expect_pass == '0;
  assign to_enc = head.route == ROUTE_ENC;
  assign to_stream = to_hard || to_enc;
  assign to_read_buffer = head.route == ROUTE_HARD || head.route == ROUTE_SOFT;
  assign stream_room = (!to_hard || hard_in_ready) && (!to_enc || enc_in_ready);

  // Beat classification
  assign beat_first = s_axis_tuser[IN_USER_FIRST_BIT];
  assign beat_pass = s_axis_tuser[IN_USER_PASS_LSB+:PASS_WIDTH];
  assign beat_tag = s_axis_tuser[IN_USER_TAG_LSB+:TAG_WIDTH];

  // Tags are unique among the jobs that still expect passes, so we compare the beat with all of
  // them in parallel and OR the matches, which keeps the path from tuser to tready short
  always_comb begin
    for (int unsigned entry = 1; entry < FLIGHT_COUNT; entry++) begin
      queue_named[entry] = queue_valid[entry] && beat_tag == queue[entry].tag
          && beat_pass <= queue[entry].last_pass;
    end
    for (int unsigned index = 0; index < PENDING_DEPTH; index++) begin
      waiting_named[index] = dispatch.waiting_valid[index] && beat_tag == dispatch.waiting_tag[index]
          && beat_pass <= dispatch.waiting_last_pass[index];
    end
  end

  assign head_match = head_valid && beat_tag == head.tag;
  assign names_expected = head_match && beat_pass == expect_pass;
  assign names_ahead = (head_match && beat_pass > expect_pass && beat_pass <= head.last_pass)
      || |queue_named || |waiting_named;

  assign pass_idle = pass_state == PASS_IDLE;
  assign pass_open = pass_state == PASS_OPEN;

  assign beat_data = (pass_open && !beat_first) || (pass_idle && beat_first && names_expected);
  assign beat_stray = pass_idle && (!beat_first || !(names_expected || names_ahead));

  // A first beat that closes the open pass or passes ahead of its own waits here until they are
  // closed. With the queue empty it waits for its job's dispatch and closes nothing.
  assign close_ahead = head_valid && s_axis_tvalid && beat_first
      && (pass_open || (pass_idle && names_ahead));

  assign s_axis_tready = rst_n && (beat_stray || (beat_data && stream_room));
  assign beat_accept = s_axis_tvalid && s_axis_tready;

  // Word datapath
  assign at_last_word = word_index == head.last_word;
  // The same as beat_accept && beat_data, without the wait for the stray check
  assign data_word = rst_n && head_valid && s_axis_tvalid && beat_data && stream_room;
  assign fill_word = pass_state == PASS_FILL && stream_room;

  assign raw_mask = at_last_word ? {WORD_WIDTH{1'b1}} >> head.pad : {WORD_WIDTH{1'b1}};
  assign current_raw = pass_state == PASS_FILL ? '0 : s_axis_tdata & raw_mask;
  assign prior_raw = word_index == '0 ? '0 : previous_raw;
  assign aligned = WORD_WIDTH'({current_raw, prior_raw} << head.pad >> WORD_WIDTH);

  always_comb begin
    stream_word.data            = aligned;
    stream_word.raw             = current_raw;
    stream_word.first           = word_index == '0;
    stream_word.last            = at_last_word;
    stream_word.meta.job        = head.job;
    stream_word.meta.attempt    = '0;
    stream_word.meta.code       = head.code;
    stream_word.meta.shortening = head.shortening;
    stream_word.count           = '0;
    stream_word.up              = '0;
  end

  always_ff @(posedge clk) begin
    if (data_word || fill_word) begin
      previous_raw <= current_raw;
    end
  end

  // Close decision
  assign short_fill = data_word && !at_last_word && s_axis_tlast && to_stream;

  always_comb begin
    close_now     = 1'b0;
    close_framing = 1'b1;
    if (data_word && at_last_word) begin
      close_now     = 1'b1;
      close_framing = !s_axis_tlast;
    end else if (data_word && s_axis_tlast && !to_stream) begin
      close_now = 1'b1;
    end else if (fill_word && at_last_word) begin
      close_now = 1'b1;
    end else if (close_ahead && !to_stream) begin
      close_now = 1'b1;
    end
  end

  // Pass state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_state  <= PASS_IDLE;
      expect_pass <= '0;
      word_index  <= '0;
    end else if (close_now) begin
      pass_state  <= PASS_IDLE;
      expect_pass <= queue_pop ? '0 : expect_pass + 1'b1;
      word_index  <= '0;
    end else if (data_word || fill_word) begin
      pass_state <= (short_fill || pass_state == PASS_FILL) ? PASS_FILL : PASS_OPEN;
      word_index <= word_index + 1'b1;
    end else if (close_ahead) begin
      pass_state <= PASS_FILL;
    end
  end

  // Output streams
  assign hard_push = (data_word || fill_word) && to_hard;
  assign enc_push  = (data_word || fill_word) && to_enc;

  acf_soft_skid #(
      .WIDTH(STREAM_WORD_WIDTH)
  ) u_hard_skid (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (hard_push),
      .in_ready   (hard_in_ready),
      .in_payload (stream_word),
      .out_valid  (hard_words.valid),
      .out_ready  (hard_words.ready),
      .out_payload(hard_out)
  );

  acf_soft_skid #(
      .WIDTH(STREAM_WORD_WIDTH)
  ) u_enc_skid (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (enc_push),
      .in_ready   (enc_in_ready),
      .in_payload (stream_word),
      .out_valid  (enc_words.valid),
      .out_ready  (enc_words.ready),
      .out_payload(enc_out)
  );

  assign hard_words.data  = hard_out.data;
  assign hard_words.raw   = hard_out.raw;
  assign hard_words.first = hard_out.first;
  assign hard_words.last  = hard_out.last;
  assign hard_words.meta  = hard_out.meta;
  assign hard_words.count = hard_out.count;
  assign hard_words.up    = hard_out.up;

  assign enc_words.data   = enc_out.data;
  assign enc_words.raw    = enc_out.raw;
  assign enc_words.first  = enc_out.first;
  assign enc_words.last   = enc_out.last;
  assign enc_words.meta   = enc_out.meta;
  assign enc_words.count  = enc_out.count;
  assign enc_words.up     = enc_out.up;

  // Read buffer writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_buffer_wr.valid <= 1'b0;
    end else begin
      read_buffer_wr.valid <= data_word && to_read_buffer;
    end
  end

  always_ff @(posedge clk) begin
    if (data_word) begin
      read_buffer_wr.addr <= {expect_pass, head.job, word_index};
      read_buffer_wr.data <= current_raw;
    end
  end

  // Close events and drops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass.close_valid <= 1'b0;
      pass.drop        <= 1'b0;
    end else begin
      pass.close_valid <= close_now;
      pass.drop        <= beat_accept && beat_stray;
    end
  end

  always_ff @(posedge clk) begin
    if (close_now) begin
      pass.close_job           <= head.job;
      pass.close_pass          <= expect_pass;
      pass.close_last          <= queue_pop;
      pass.close_framing_error <= close_framing;
    end
  end

endmodule

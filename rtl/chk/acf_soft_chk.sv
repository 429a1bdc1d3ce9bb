// Assertions for acf_soft
module acf_soft_chk
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     s_axis_tvalid,
    input logic                     s_axis_tready,
    input logic [IN_USER_WIDTH-1:0] s_axis_tuser,

    // The ingress has no pass open or filling, holds a job, and pops its head
    input logic ingress_idle,
    input logic ingress_has_job,
    input logic ingress_pop,

    // Bound with the unit's own modports, which the checker only reads
    acf_dispatch_if.ingress dispatch,
    acf_pass_if.ingress     pass,
    acf_word_if.source      hard_words,
    acf_word_if.source      enc_words,
    acf_sram_wr_if.writer   read_buffer_wr,
    acf_load_if.loader      load,
    acf_sram_rd_if.reader   load0_rd,
    acf_sram_rd_if.reader   load1_rd,
    acf_sram_rd_if.reader   load2_rd,
    acf_chan_if.source      load_chan,
    acf_word_if.source      load_words
);

  localparam int unsigned COUNT_WIDTH = JOB_INDEX_WIDTH + 1;
  localparam int unsigned RBUF_WORD_LSB = 0;
  localparam int unsigned RBUF_JOB_LSB = WORD_INDEX_WIDTH;
  localparam int unsigned RBUF_PASS_LSB = REGION_ADDR_WIDTH;

  // Shadow of the dispatched jobs, in dispatch order
  logic       [    FLIGHT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] order;
  logic       [     COUNT_WIDTH-1:0]                      held;
  logic       [      PASS_WIDTH-1:0]                      expect_pass;
  logic       [    FLIGHT_COUNT-1:0]                      holding;
  route_e     [    FLIGHT_COUNT-1:0]                      job_route;
  logic       [    FLIGHT_COUNT-1:0][     PASS_WIDTH-1:0] job_last_pass;
  logic       [    FLIGHT_COUNT-1:0][      TAG_WIDTH-1:0] job_tag;
  logic       [    FLIGHT_COUNT-1:0][ WORD_INDEX_WIDTH:0] job_words;

  logic                                                   dispatch_take;
  logic                                                   job_leaves;
  logic                                                   close_routed_hard;
  logic                                                   close_routed_enc;
  logic                                                   hard_take;
  logic                                                   enc_take;
  logic       [     COUNT_WIDTH-1:0]                      hard_owed;
  logic       [     COUNT_WIDTH-1:0]                      enc_owed;
  logic       [WORD_INDEX_WIDTH-1:0]                      hard_index;
  logic       [WORD_INDEX_WIDTH-1:0]                      enc_index;
  logic       [WORD_INDEX_WIDTH-1:0]                      hard_last_index;
  logic       [WORD_INDEX_WIDTH-1:0]                      enc_last_index;
  word_meta_t                                             hard_meta;
  word_meta_t                                             enc_meta;
  logic       [ JOB_INDEX_WIDTH-1:0]                      read_buffer_job;
  logic       [      PASS_WIDTH-1:0]                      read_buffer_pass;
  logic       [WORD_INDEX_WIDTH-1:0]                      read_buffer_word;

  assign dispatch_take = dispatch.valid && dispatch.ready;
  assign job_leaves = pass.close_valid && pass.close_last;
  assign close_routed_hard = pass.close_valid && job_route[pass.close_job] == ROUTE_HARD
      && pass.close_pass == '0;
  assign close_routed_enc = pass.close_valid && job_route[pass.close_job] == ROUTE_ENC;
  assign hard_take = hard_words.valid && hard_words.ready;
  assign enc_take = enc_words.valid && enc_words.ready;

  assign hard_last_index = WORD_INDEX_WIDTH'(bits_to_words(
      pass_bits(hard_words.meta.code, hard_words.meta.shortening, OP_DECODE)
  ) - 1'b1);
  assign enc_last_index = WORD_INDEX_WIDTH'(bits_to_words(
      pass_bits(enc_words.meta.code, enc_words.meta.shortening, OP_ENCODE)
  ) - 1'b1);

  assign read_buffer_job = read_buffer_wr.addr[RBUF_JOB_LSB+:JOB_INDEX_WIDTH];
  assign read_buffer_pass = read_buffer_wr.addr[RBUF_PASS_LSB+:PASS_WIDTH];
  assign read_buffer_word = read_buffer_wr.addr[RBUF_WORD_LSB+:WORD_INDEX_WIDTH];

  // Shadow job order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held        <= '0;
      expect_pass <= '0;
      holding     <= '0;
    end else begin
      if (job_leaves) begin
        order                   <= order >> JOB_INDEX_WIDTH;
        expect_pass             <= '0;
        holding[pass.close_job] <= 1'b0;
      end else if (pass.close_valid) begin
        expect_pass <= expect_pass + 1'b1;
      end
      if (dispatch_take) begin
        order[held-COUNT_WIDTH'(job_leaves)] <= dispatch.job;
        holding[dispatch.job] <= 1'b1;
        job_route[dispatch.job] <= dispatch.route;
        job_tag[dispatch.job] <= dispatch.tag;
        job_last_pass[dispatch.job] <= dispatch.pass_count - 1'b1;
        job_words[dispatch.job] <= bits_to_words(
            pass_bits(dispatch.code, dispatch.shortening, dispatch.op)
        );
      end
      held <= held + COUNT_WIDTH'(dispatch_take) - COUNT_WIDTH'(job_leaves);
    end
  end

  // Words per routed pass, and passes owed on each stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hard_index <= '0;
      enc_index  <= '0;
      hard_owed  <= '0;
      enc_owed   <= '0;
    end else begin
      if (hard_take) begin
        hard_index <= hard_words.last ? '0 : hard_index + 1'b1;
        hard_meta  <= hard_words.meta;
      end
      if (enc_take) begin
        enc_index <= enc_words.last ? '0 : enc_index + 1'b1;
        enc_meta  <= enc_words.meta;
      end
      hard_owed <= hard_owed + COUNT_WIDTH'(close_routed_hard)
          - COUNT_WIDTH'(hard_take && hard_words.last);
      enc_owed <= enc_owed + COUNT_WIDTH'(close_routed_enc)
          - COUNT_WIDTH'(enc_take && enc_words.last);
    end
  end

  // Jobs that a first beat can name, from the shadow and the waiting list. The shadow sees a
  // close a cycle after the ingress, so it may still hold a job or pass that has just closed.
  logic                     beat_first;
  logic [   PASS_WIDTH-1:0] beat_pass;
  logic [    TAG_WIDTH-1:0] beat_tag;
  logic [ FLIGHT_COUNT-1:0] queue_named;
  logic [PENDING_DEPTH-1:0] waiting_named;
  logic                     names_job;
  logic                     names_far;
  logic                     waiting_empty;
  logic                     beat_held;
  logic                     far_hold;
  logic                     tag_clash;

  assign beat_first = s_axis_tuser[IN_USER_FIRST_BIT];
  assign beat_pass  = s_axis_tuser[IN_USER_PASS_LSB+:PASS_WIDTH];
  assign beat_tag   = s_axis_tuser[IN_USER_TAG_LSB+:TAG_WIDTH];

  always_comb begin
    for (int unsigned entry = 0; entry < FLIGHT_COUNT; entry++) begin
      queue_named[entry] = COUNT_WIDTH'(entry) < held && beat_tag == job_tag[order[entry]]
          && beat_pass <= job_last_pass[order[entry]] && (entry != 0 || beat_pass >= expect_pass);
    end
    for (int unsigned index = 0; index < PENDING_DEPTH; index++) begin
      waiting_named[index] = dispatch.waiting_valid[index] && beat_tag == dispatch.waiting_tag[index]
          && beat_pass <= dispatch.waiting_last_pass[index];
    end
  end

  assign names_job = beat_first && (queue_named != '0 || waiting_named != '0);
  assign names_far = beat_first && (queue_named[FLIGHT_COUNT-1:2] != '0
      || (waiting_named != '0 && held >= COUNT_WIDTH'(2'd2)));
  assign waiting_empty = dispatch.waiting_valid == '0;
  assign beat_held = s_axis_tvalid && !s_axis_tready;

  // Tags of the queue shadow and of the waiting list, which the ingress tells apart by tag alone
  always_comb begin
    tag_clash = 1'b0;
    for (int unsigned entry = 0; entry < FLIGHT_COUNT; entry++) begin
      for (int unsigned other = entry + 1; other < FLIGHT_COUNT; other++) begin
        tag_clash = tag_clash || (COUNT_WIDTH'(other) < held
            && job_tag[order[entry]] == job_tag[order[other]]);
      end
      for (int unsigned index = 0; index < PENDING_DEPTH; index++) begin
        tag_clash = tag_clash || (COUNT_WIDTH'(entry) < held && dispatch.waiting_valid[index]
            && dispatch.waiting_tag[index] == job_tag[order[entry]]);
      end
    end
    for (int unsigned index = 0; index < PENDING_DEPTH; index++) begin
      for (int unsigned other = index + 1; other < PENDING_DEPTH; other++) begin
        tag_clash = tag_clash || (dispatch.waiting_valid[index] && dispatch.waiting_valid[other]
            && dispatch.waiting_tag[index] == dispatch.waiting_tag[other]);
      end
    end
  end

  // A held beat that named a job two or more places back when its hold began
  always_ff @(posedge clk) begin
    if (!rst_n || (s_axis_tvalid && s_axis_tready)) begin
      far_hold <= 1'b0;
    end else if (beat_held && ingress_idle && names_far) begin
      far_hold <= 1'b1;
    end
  end

  // Reset and input port
  a_tready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  // No job counts yet, so every beat is stray
  a_stray_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> s_axis_tready);

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid);

  // A beat that names no job still expecting passes is dropped in the cycle it is presented
  a_stray_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && ingress_idle && !names_job |-> s_axis_tready ##1 pass.drop);

  a_held_names_job :
  assert property (@(posedge clk) disable iff (!rst_n) beat_held && ingress_idle |-> names_job);

  a_held_needs_job :
  assert property (@(posedge clk) disable iff (!rst_n) !(beat_held && held == '0 && waiting_empty));

  a_tags_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !tag_clash);

  a_pop_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) ingress_pop |-> ingress_has_job);

  a_no_job_stray :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && s_axis_tready && held == '0 |=> pass.drop);

  c_held_queue_empty :
  cover property (@(posedge clk) disable iff (!rst_n) beat_held && held == '0);

  c_close_behind_far :
  cover property (@(posedge clk) disable iff (!rst_n) far_hold && pass.close_valid);

  c_stray_no_job :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && s_axis_tready && held == '0 && waiting_empty);

  // Dispatch queue
  a_dispatch_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_take |-> held != COUNT_WIDTH'(FLIGHT_COUNT) || job_leaves);

  a_dispatch_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_take |-> dispatch.pass_count != '0 && !holding[dispatch.job]);

  // A first beat of the offered job is held until the job enters the queue, so the offer must be
  // in the waiting list up to its handshake
  logic offer_waiting;

  always_comb begin
    offer_waiting = 1'b0;
    for (int unsigned index = 0; index < PENDING_DEPTH; index++) begin
      offer_waiting = offer_waiting || (dispatch.waiting_valid[index]
          && dispatch.waiting_tag[index] == dispatch.tag
          && dispatch.waiting_last_pass[index] == dispatch.pass_count - 1'b1);
    end
  end

  a_dispatch_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch.valid |-> offer_waiting);

  // Close events, one per pass in order
  a_close_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) pass.close_valid |-> held != '0);

  a_close_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass.close_valid |-> pass.close_job == order[0] && pass.close_pass == expect_pass);

  a_close_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass.close_valid |-> pass.close_last == (expect_pass == job_last_pass[pass.close_job]));

  a_close_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(pass.close_valid && pass.drop));

  // Stream handshakes
  a_hard_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      hard_words.valid && !hard_words.ready |=> hard_words.valid
      && $stable(
      {hard_words.data, hard_words.raw, hard_words.first, hard_words.last,
                  hard_words.meta, hard_words.count, hard_words.up}
  ));

  a_enc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_words.valid && !enc_words.ready |=> enc_words.valid
      && $stable(
      {enc_words.data, enc_words.raw, enc_words.first, enc_words.last,
                  enc_words.meta, enc_words.count, enc_words.up}
  ));

  // Exactly W words per routed pass
  a_hard_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      hard_take |-> hard_words.first == (hard_index == '0));

  a_hard_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      hard_take |-> hard_words.last == (hard_index == hard_last_index));

  a_enc_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_take |-> enc_words.first == (enc_index == '0));

  a_enc_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_take |-> enc_words.last == (enc_index == enc_last_index));

  a_hard_meta :
  assert property (@(posedge clk) disable iff (!rst_n)
      hard_take && !hard_words.first |-> hard_words.meta == hard_meta);

  a_enc_meta :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_take && !enc_words.first |-> enc_words.meta == enc_meta);

  // A pass leaves the stream no earlier than its close event, and the stream register holds two
  a_hard_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      hard_take && hard_words.last |-> hard_owed != '0 || close_routed_hard);

  a_enc_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_take && enc_words.last |-> enc_owed != '0 || close_routed_enc);

  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      hard_owed <= COUNT_WIDTH'(2'd2) && enc_owed <= COUNT_WIDTH'(2'd2));

  a_unused_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!hard_words.valid || hard_words.count == '0) && (!enc_words.valid || enc_words.count == '0));

  a_unused_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!hard_words.valid || hard_words.up == '0) && (!enc_words.valid || enc_words.up == '0));

  // The hard path and the encoder have one attempt only
  a_stream_attempt_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!hard_words.valid || hard_words.meta.attempt == '0)
      && (!enc_words.valid || enc_words.meta.attempt == '0));

  // Read buffer writes stay inside a held job's region
  a_read_buffer_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_buffer_wr.valid |-> holding[read_buffer_job] && read_buffer_job == order[0] && read_buffer_pass == expect_pass
      && (job_route[read_buffer_job] == ROUTE_HARD || job_route[read_buffer_job] == ROUTE_SOFT)
      && read_buffer_pass <= job_last_pass[read_buffer_job]
      && (WORD_INDEX_WIDTH + 1)'(read_buffer_word) < job_words[read_buffer_job]);

  // Loader: shadow of the request being loaded
  logic                                                loading;
  logic  [ JOB_INDEX_WIDTH-1:0]                        load_job;
  logic  [   ATTEMPT_WIDTH-1:0]                        load_attempt;
  code_e                                               load_code;
  logic  [       POS_WIDTH-1:0]                        load_shortening;
  logic                                                load_three;
  logic  [STEP_INDEX_WIDTH-1:0]                        load_step;
  logic  [  WORD_INDEX_WIDTH:0]                        load_reads_owed;
  logic  [      PASS_COUNT-1:0][   WORD_INDEX_WIDTH:0] load_reads;
  logic                                                load_take;
  logic  [      PASS_COUNT-1:0]                        load_granted;
  logic  [      PASS_COUNT-1:0]                        load_requested;
  logic  [      PASS_COUNT-1:0][REGION_ADDR_WIDTH-1:0] load_addr;
  logic  [      LANE_COUNT-1:0]                        load_hard;
  logic  [      LANE_COUNT-1:0]                        load_hard_wire;
  logic  [      LANE_COUNT-1:0]                        load_parity;

  assign load_take = load.valid && load.ready;
  assign load_granted = {
    load2_rd.req && load2_rd.gnt, load1_rd.req && load1_rd.gnt, load0_rd.req && load0_rd.gnt
  };
  assign load_requested = {load2_rd.req, load1_rd.req, load0_rd.req};
  assign load_addr = {load2_rd.addr, load1_rd.addr, load0_rd.addr};
  assign load_reads_owed = (WORD_INDEX_WIDTH + 1)'(code_steps(
      load_code
  ) >> 1) - (WORD_INDEX_WIDTH + 1)'((load_shortening + 1'b1) >> BIT_INDEX_WIDTH);

  always_comb begin
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      load_hard[lane] = load_chan.llr[lane][CHAN_LLR_WIDTH-1] && load_chan.group.lane_valid[lane];
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      load_parity[lane] = ^load_chan.llr[lane];
    end
  end

  assign load_hard_wire = {<<{load_hard}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading <= 1'b0;
    end else if (load_take) begin
      loading <= 1'b1;
    end else if (load_chan.valid && load_chan.group.last) begin
      loading <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_take) begin
      load_job        <= load.job;
      load_attempt    <= load.attempt;
      load_code       <= load.code;
      load_shortening <= load.shortening;
      load_three      <= load.three_reads;
      load_step       <= '0;
      load_reads      <= '0;
    end else begin
      if (load_chan.valid) load_step <= load_step + 1'b1;
      for (int unsigned bank = 0; bank < PASS_COUNT; bank++) begin
        if (load_granted[bank]) load_reads[bank] <= load_reads[bank] + 1'b1;
      end
    end
  end

  a_load_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      load.valid && !load.ready |=> load.valid && $stable(
      {load.job, load.attempt, load.code, load.shortening, load.three_reads, load.map1, load.map3}
  ));

  // The next request may be taken in the cycle the last group leaves
  a_load_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      load.ready |-> !loading || (load_chan.valid && load_chan.group.last));

  a_load_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !load.ready);

  // The load engine of the remainder unit never stalls, and the loader relies on it
  a_load_engine_ready :
  assert property (@(posedge clk) disable iff (!rst_n) load_words.valid |-> load_words.ready);

  a_load_streams_together :
  assert property (@(posedge clk) disable iff (!rst_n) load_words.valid == load_chan.valid);

  // Groups: all S steps of the request in order, nothing outside a load
  a_load_group_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) load_chan.valid |-> loading);

  a_load_group_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_chan.valid |-> load_chan.group.step == load_step
      && load_chan.group.job == load_job && load_chan.group.attempt == load_attempt
      && load_chan.group.first == (load_step == '0)
      && load_chan.group.last == (STEP_COUNT_WIDTH'(load_step) == code_steps(
      load_code
  ) - 1'b1) && load_chan.group.group_base == step_base(
      load_code, load_step
  ) && load_chan.group.lane_valid == step_lanes(
      load_step
  ) && load_chan.meta == word_meta_t
'{job: load_job, attempt: load_attempt, code: load_code, shortening: load_shortening}
  );

  // Loader groups name the job's code and shortening, and no context, channel read or scale factor
  a_load_group_phase_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_chan.valid |-> load_chan.group.code == load_code
      && load_chan.group.shortening == load_shortening && load_chan.group.context_id == '0
      && !load_chan.group.from_channel && load_chan.group.tau8 == '0
      && load_chan.group.lambda8 == '0);

  // Even parity of every channel LLR as it leaves, masked and shortened lanes included
  a_load_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_chan.valid |-> load_chan.parity == load_parity);

  a_load_masked_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_chan.valid && load_chan.group.first |-> load_chan.llr[LANE_COUNT-1] == CHAN_LLR_MAX
      && !load_chan.read0[LANE_COUNT-1]);

  a_load_words_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_words.valid |-> load_words.data == load_hard_wire && load_words.raw == load_words.data
      && load_words.first == load_chan.group.first && load_words.last == load_chan.group.last
      && load_words.meta == load_chan.meta && (load_words.last || load_words.count == '0)
      && (load_words.last || load_words.up == '0));

  a_load_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_words.valid |-> load_words.up <= load_words.count);

  // Reads: only for the job being loaded, inside its pass, every word once
  for (genvar bank = 0; bank < PASS_COUNT; bank++) begin : g_load_reads
    a_load_read_in_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        load_requested[bank] |-> loading && (bank == 0 || load_three)
        && load_addr[bank][REGION_ADDR_WIDTH-1:WORD_INDEX_WIDTH] == load_job
        && (WORD_INDEX_WIDTH + 1)'(load_addr[bank][WORD_INDEX_WIDTH-1:0]) == load_reads[bank]
        && load_reads[bank] < load_reads_owed);

    a_load_reads_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        load_chan.valid && load_chan.group.last |->
        load_reads[bank] == ((bank == 0 || load_three) ? load_reads_owed : '0));
  end

endmodule

bind acf_soft acf_soft_chk u_chk (
    .ingress_idle   (u_ingress.pass_idle),
    .ingress_has_job(u_ingress.head_valid),
    .ingress_pop    (u_ingress.queue_pop),
    .*
);

// Unit testbench of acf_soft: input framing, alignment, routing, read buffer writes and the loader

module soft_tb;
  import acf_pkg::*;
  import soft_tb_pkg::*;

  // Inputs change at the falling edge, and outputs are looked at SETTLE later
  localparam int CLOCK_HALF = 5;
  localparam int SETTLE = 2;
  localparam int PHASE_TIMEOUT = 50_000;
  localparam int DRAIN_CYCLES = 1_000;
  localparam int QUIET_CYCLES = 40;
  localparam int RANDOM_PHASES = 40;

  typedef struct {
    int gap_pct;
    int hard_ready_pct;
    int enc_ready_pct;
    int dispatch_delay_max;
    int release_delay_max;
    bit no_bubble;
  } phase_cfg_t;

  logic clk;
  logic rst_n;
  logic [WORD_WIDTH-1:0] s_axis_tdata;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic s_axis_tlast;
  logic [IN_USER_WIDTH-1:0] s_axis_tuser;

  acf_dispatch_if dispatch ();
  acf_pass_if pass ();
  acf_word_if hard_words ();
  acf_word_if enc_words ();
  acf_sram_wr_if #(.ADDR_WIDTH(PASS_WIDTH + REGION_ADDR_WIDTH)) read_buffer_wr ();
  acf_load_if load ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) load0_rd ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) load1_rd ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) load2_rd ();
  acf_chan_if load_chan ();
  acf_word_if #(.WIDTH(LANE_COUNT)) load_words ();

  acf_soft u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .dispatch      (dispatch.ingress),
      .pass          (pass.ingress),
      .hard_words    (hard_words.source),
      .enc_words     (enc_words.source),
      .read_buffer_wr(read_buffer_wr.writer),
      .load          (load.loader),
      .load0_rd      (load0_rd.reader),
      .load1_rd      (load1_rd.reader),
      .load2_rd      (load2_rd.reader),
      .load_chan     (load_chan.source),
      .load_words    (load_words.source)
  );

  soft_tb_load u_load_tb (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (load.scheduler),
      .load0_rd  (load0_rd.memory),
      .load1_rd  (load1_rd.memory),
      .load2_rd  (load2_rd.memory),
      .load_chan (load_chan.sink),
      .load_words(load_words.sink)
  );

  // Scoreboard state
  int errors;
  int checks;
  int total_closes;
  int total_framing;
  int total_drops;
  int total_words;
  int total_fill;
  int total_writes;
  longint cycle;
  bit monitoring;
  phase_cfg_t cfg;
  soft_model model;
  tb_job_t phase_jobs[$];
  tb_beat_t phase_beats[$];
  tb_event_t expect_events[$];
  tb_word_t expect_hard[$];
  tb_word_t expect_enc[$];
  tb_write_t expect_writes[$];
  longint accept_cycle[$];
  longint dispatch_cycle[$];
  longint hard_cycle[$];
  longint enc_cycle[$];
  bit released[$];
  int closed_jobs;
  int hold_job;
  bit hold_release;
  int hold_beat;
  bit hold_beat_release;
  longint held_beat_cycle;
  bit beats_done;
  bit dispatch_done;
  int dispatched_jobs;
  bit listing;
  string phase_name;

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #CLOCK_HALF clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Sinks with random ready
  always @(posedge clk) begin
    hard_words.ready <= $urandom_range(99) < cfg.hard_ready_pct;
    enc_words.ready  <= $urandom_range(99) < cfg.enc_ready_pct;
  end

  function automatic void fail(string what);
    errors++;
    $error("[%0d] %s: %s", cycle, phase_name, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  function automatic string event_text(tb_event_t item);
    if (item.kind == EVENT_DROP) return "drop";
    return $sformatf(
        "close job %0d pass %0d last %0b framing %0b", item.job, item.pass, item.last, item.framing
    );
  endfunction

  // Close events and drops, in order
  always @(negedge clk) begin
    #SETTLE;
    if (rst_n && monitoring) begin
      if (pass.close_valid) begin
        tb_event_t seen;
        seen.kind = EVENT_CLOSE;
        seen.job = int'(pass.close_job);
        seen.pass = int'(pass.close_pass);
        seen.last = pass.close_last;
        seen.framing = pass.close_framing_error;
        if (expect_events.size() == 0) begin
          fail($sformatf("unexpected %s", event_text(seen)));
        end else begin
          automatic tb_event_t want = expect_events.pop_front();
          check(same_event(want, seen), $sformatf(
                "got %s, expected %s", event_text(seen), event_text(want)));
        end
        if (seen.last) begin
          release_job(closed_jobs);
          closed_jobs++;
        end
      end
      if (pass.drop) begin
        if (expect_events.size() == 0) begin
          fail("unexpected drop");
        end else begin
          automatic tb_event_t want = expect_events.pop_front();
          check(want.kind == EVENT_DROP, $sformatf("got drop, expected %s", event_text(want)));
        end
      end
    end
  end

  function automatic string word_text(tb_word_t word);
    return $sformatf(
        "data %08h raw %08h first %0b last %0b job %0d code %0d s %0d",
        word.data,
        word.raw,
        word.first,
        word.last,
        word.job,
        word.code,
        word.shortening
    );
  endfunction

  // Stream words
  always @(negedge clk) begin
    #SETTLE;
    if (rst_n && monitoring) begin
      if (hard_words.valid && hard_words.ready) begin
        tb_word_t seen;
        seen.data = hard_words.data;
        seen.raw = hard_words.raw;
        seen.first = hard_words.first;
        seen.last = hard_words.last;
        seen.job = int'(hard_words.meta.job);
        seen.code = hard_words.meta.code;
        seen.shortening = int'(hard_words.meta.shortening);
        hard_cycle.push_back(cycle);
        check(hard_words.count == '0, "hard word count not zero");
        check(hard_words.up == '0, "hard word up count not zero");
        check(hard_words.meta.attempt == '0, "hard word attempt not zero");
        if (expect_hard.size() == 0) begin
          fail($sformatf("unexpected hard word %s", word_text(seen)));
        end else begin
          automatic tb_word_t want = expect_hard.pop_front();
          check(same_word(want, seen), $sformatf(
                "hard word %s, expected %s", word_text(seen), word_text(want)));
        end
      end
      if (enc_words.valid && enc_words.ready) begin
        tb_word_t seen;
        seen.data = enc_words.data;
        seen.raw = enc_words.raw;
        seen.first = enc_words.first;
        seen.last = enc_words.last;
        seen.job = int'(enc_words.meta.job);
        seen.code = enc_words.meta.code;
        seen.shortening = int'(enc_words.meta.shortening);
        enc_cycle.push_back(cycle);
        check(enc_words.count == '0, "encoder word count not zero");
        check(enc_words.up == '0, "encoder word up count not zero");
        check(enc_words.meta.attempt == '0, "encoder word attempt not zero");
        if (expect_enc.size() == 0) begin
          fail($sformatf("unexpected encoder word %s", word_text(seen)));
        end else begin
          automatic tb_word_t want = expect_enc.pop_front();
          check(same_word(want, seen), $sformatf(
                "encoder word %s, expected %s", word_text(seen), word_text(want)));
        end
      end
    end
  end

  // Read buffer writes
  always @(negedge clk) begin
    #SETTLE;
    if (rst_n && monitoring && read_buffer_wr.valid) begin
      if (expect_writes.size() == 0) begin
        fail($sformatf(
             "unexpected read buffer write %03h %08h", read_buffer_wr.addr, read_buffer_wr.data));
      end else begin
        automatic tb_write_t want = expect_writes.pop_front();
        check(int'(read_buffer_wr.addr) == want.addr && read_buffer_wr.data == want.data, $sformatf(
              "read buffer write %03h %08h, expected %03h %08h",
              read_buffer_wr.addr,
              read_buffer_wr.data,
              want.addr,
              want.data
              ));
      end
    end
  end

  // Reset behaviour of the input port
  always @(negedge clk) begin
    #SETTLE;
    if (!rst_n) check(!s_axis_tready, "tready high in reset");
  end

  // A job index is released a few cycles after its last pass closes
  task automatic release_job(int job);
    fork
      begin
        repeat ($urandom_range(cfg.release_delay_max)) @(posedge clk);
        if (job < released.size()) released[job] = 1'b1;
      end
    join_none
  endtask

  // Input stream driver
  task automatic drive_beats();
    foreach (phase_beats[i]) begin
      while ($urandom_range(
          99
      ) < cfg.gap_pct) begin
        s_axis_tvalid = 1'b0;
        s_axis_tdata  = $urandom;
        s_axis_tuser  = IN_USER_WIDTH'($urandom);
        s_axis_tlast  = 1'($urandom);
        @(negedge clk);
      end
      while (i == hold_beat && !hold_beat_release) begin
        s_axis_tvalid = 1'b0;
        @(negedge clk);
      end
      if (i == hold_beat) held_beat_cycle = cycle;
      s_axis_tvalid = 1'b1;
      s_axis_tdata  = phase_beats[i].data;
      s_axis_tlast  = phase_beats[i].last;
      s_axis_tuser  = beat_user(phase_beats[i]);
      #1;
      while (!s_axis_tready) begin
        @(negedge clk);
        #1;
      end
      accept_cycle.push_back(cycle);
      @(negedge clk);
    end
    s_axis_tvalid = 1'b0;
    beats_done = 1'b1;
  endtask

  // Job tracking stand-in: the jobs of the phase not yet dispatched are waiting, up to a full
  // pending queue. A job leaves the list at the falling edge after its dispatch handshake, so it
  // is never out of both the list and the ingress queue.
  function automatic void show_waiting();
    dispatch.waiting_valid = '0;
    for (int place = 0; place < PENDING_DEPTH; place++) begin
      int j = dispatched_jobs + place;
      int slot = j % PENDING_DEPTH;
      if (listing && j < phase_jobs.size()) begin
        dispatch.waiting_valid[slot] = 1'b1;
        dispatch.waiting_tag[slot] = TAG_WIDTH'(phase_jobs[j].tag);
        dispatch.waiting_last_pass[slot] = PASS_WIDTH'(phase_jobs[j].passes - 1);
      end
    end
  endfunction

  // Job tracking stand-in: dispatch order, four job indices
  task automatic drive_dispatch();
    foreach (phase_jobs[j]) begin
      while (j >= FLIGHT_COUNT && !released[j-FLIGHT_COUNT] || j == hold_job && !hold_release) begin
        @(negedge clk);
      end
      repeat ($urandom_range(cfg.dispatch_delay_max)) @(negedge clk);
      dispatch.valid      = 1'b1;
      dispatch.job        = JOB_INDEX_WIDTH'(phase_jobs[j].job);
      dispatch.tag        = TAG_WIDTH'(phase_jobs[j].tag);
      dispatch.pass_count = PASS_WIDTH'(phase_jobs[j].passes);
      dispatch.op         = phase_jobs[j].op;
      dispatch.route      = phase_jobs[j].route;
      dispatch.code       = phase_jobs[j].code;
      dispatch.shortening = POS_WIDTH'(phase_jobs[j].shortening);
      #1;
      while (!dispatch.ready) begin
        @(negedge clk);
        #1;
      end
      dispatch_cycle.push_back(cycle);
      @(negedge clk);
      dispatch.valid = 1'b0;
      dispatched_jobs++;
      show_waiting();
    end
    dispatch_done = 1'b1;
  endtask

  task automatic idle_inputs();
    s_axis_tvalid              = 1'b0;
    s_axis_tlast               = 1'b0;
    s_axis_tdata               = '0;
    s_axis_tuser               = '0;
    dispatch.valid             = 1'b0;
    dispatch.job               = '0;
    dispatch.tag               = '0;
    dispatch.pass_count        = '0;
    dispatch.op                = OP_DECODE;
    dispatch.route             = ROUTE_SINK;
    dispatch.code              = CODE_63_45;
    dispatch.shortening        = '0;
    listing                    = 1'b0;
    dispatch.waiting_valid     = '0;
    dispatch.waiting_tag       = '0;
    dispatch.waiting_last_pass = '0;
  endtask

  // Predict a phase, then check that the beats close every job and are all taken
  function automatic bit predict_phase();
    model.jobs = phase_jobs;
    model.predict(phase_beats);
    return model.reachable == phase_beats.size() && model.closed_jobs() == phase_jobs.size();
  endfunction

  task automatic start_phase(string name);
    @(negedge clk);
    phase_name = name;
    if (!predict_phase()) fail("scenario leaves beats or jobs that can never be taken");
    expect_events = model.events;
    foreach (model.events[i]) begin
      if (model.events[i].kind == EVENT_DROP) total_drops++;
      else total_closes++;
    end
    total_framing += model.framing_closes;
    total_fill += model.fill_words;
    total_words += model.hard_words.size() + model.enc_words.size();
    total_writes += model.writes.size();
    expect_hard = model.hard_words;
    expect_enc = model.enc_words;
    expect_writes = model.writes;
    accept_cycle.delete();
    dispatch_cycle.delete();
    hard_cycle.delete();
    enc_cycle.delete();
    released.delete();
    foreach (phase_jobs[j]) released.push_back(1'b0);
    closed_jobs = 0;
    beats_done = 1'b0;
    dispatch_done = 1'b0;
    dispatched_jobs = 0;
    listing = 1'b1;
    show_waiting();
    monitoring = 1'b1;
  endtask

  task automatic finish_test();
    $display("%0d passes closed, %0d with a framing error, %0d stray beats", total_closes,
             total_framing, total_drops);
    $display("%0d stream words, %0d of them filled, %0d buffer writes", total_words, total_fill,
             total_writes);
    $display("%0d loader checks, %0d groups", u_load_tb.checks, u_load_tb.groups_seen);
    if (errors == 0 && checks > 0 && u_load_tb.errors == 0 && u_load_tb.checks > 0) begin
      $display("TEST PASSED soft_tb");
    end else begin
      $display("TEST FAILED soft_tb: %0d errors in %0d checks, %0d loader errors in %0d checks",
               errors, checks, u_load_tb.errors, u_load_tb.checks);
    end
    $finish;
  endtask

  // A phase ends when every close event has arrived and the streams and writes have drained
  task automatic finish_phase();
    longint start = cycle;
    longint closed_at;
    while (!(beats_done && dispatch_done && expect_events.size() == 0)) begin
      @(negedge clk);
      if (cycle - start > longint'(PHASE_TIMEOUT)) begin
        fail($sformatf(
             "timeout: %0d beats of %0d taken, %0d events left",
             accept_cycle.size(),
             phase_beats.size(),
             expect_events.size()
             ));
        finish_test();
      end
    end
    closed_at = cycle;
    while ((expect_hard.size() != 0 || expect_enc.size() != 0 || expect_writes.size() != 0)
           && cycle - closed_at < longint'(DRAIN_CYCLES)) begin
      @(negedge clk);
    end
    check(expect_hard.size() == 0 && expect_enc.size() == 0 && expect_writes.size() == 0, $sformatf(
          "%0d hard words, %0d encoder words and %0d writes missing",
          expect_hard.size(),
          expect_enc.size(),
          expect_writes.size()
          ));
    repeat (QUIET_CYCLES) @(negedge clk);
    #SETTLE;
    check(closed_jobs == phase_jobs.size(), "not every job closed its last pass");
    check(!hard_words.valid && !enc_words.valid, "stream words left over");
    check(s_axis_tready, "tready low with no job left, where every beat is stray");
    $display("[%0d] phase %s: %0d jobs, %0d beats", cycle, phase_name, phase_jobs.size(),
             phase_beats.size());
  endtask

  task automatic run_phase(string name);
    start_phase(name);
    fork
      drive_beats();
      drive_dispatch();
    join_none
    finish_phase();
    wait fork;
  endtask

  // Scenario building
  function automatic tb_job_t make_job(int index, int tag, op_e op, route_e route, code_e code,
                                       int shortening, int passes);
    tb_job_t job;
    job.tag = tag;
    job.passes = passes;
    job.op = op;
    job.route = route;
    job.code = code;
    job.shortening = shortening;
    job.job = index % FLIGHT_COUNT;
    return job;
  endfunction

  function automatic tb_beat_t make_beat(logic first, int pass_index, int tag, logic last);
    tb_beat_t beat;
    beat.data  = $urandom;
    beat.first = first;
    beat.pass  = pass_index;
    beat.tag   = tag;
    beat.last  = last;
    return beat;
  endfunction

  // Beats of one pass: count beats from the start, TLAST on beat last_at (or none when negative)
  function automatic void add_pass(tb_job_t job, int pass_index, int count, int last_at);
    for (int b = 0; b < count; b++) begin
      phase_beats.push_back(make_beat(b == 0, pass_index, job.tag, b == last_at));
    end
  endfunction

  function automatic void add_good_pass(tb_job_t job, int pass_index);
    add_pass(job, pass_index, job_beats(job), job_beats(job) - 1);
  endfunction

  function automatic tb_event_t close_event(int job, int pass_index, bit last, bit framing);
    tb_event_t item;
    item.kind = EVENT_CLOSE;
    item.job = job;
    item.pass = pass_index;
    item.last = last;
    item.framing = framing;
    return item;
  endfunction

  function automatic tb_event_t drop_event();
    tb_event_t item;
    item.kind = EVENT_DROP;
    item.job = 0;
    item.pass = 0;
    item.last = 1'b0;
    item.framing = 1'b0;
    return item;
  endfunction

  // The events a directed scenario must produce, written out by hand from the framing table
  function automatic void expect_by_hand(string name, tb_event_t wanted[$]);
    phase_name = name;
    void'(predict_phase());
    check(model.events.size() == wanted.size(), $sformatf(
          "model gives %0d events, the table gives %0d", model.events.size(), wanted.size()));
    foreach (wanted[i]) begin
      if (i < model.events.size()) begin
        check(same_event(model.events[i], wanted[i]), $sformatf(
              "model event %0d is %s, the table gives %s",
              i,
              event_text(
                  model.events[i]
              ),
              event_text(
                  wanted[i]
              )
              ));
      end
    end
  endfunction

  function automatic int random_shortening(code_e code);
    int k = spec_k(code);
    case ($urandom_range(
        5
    ))
      0: return 0;
      1: return k - 1;
      2: return 1;
      3: return ($urandom_range(k - 2) | 1);
      default: return $urandom_range(k - 1);
    endcase
  endfunction

  function automatic tb_job_t random_job(int index, int tag, int code_choice);
    code_e code = code_e'(code_choice < 0 ? $urandom_range(2) : code_choice);
    int shortening = random_shortening(code);
    int pick = $urandom_range(99);
    if (pick < 20) return make_job(index, tag, OP_ENCODE, ROUTE_ENC, code, shortening, 1);
    if (pick < 25) return make_job(index, tag, OP_ENCODE, ROUTE_SINK, code, shortening, 1);
    if (pick < 60) return make_job(index, tag, OP_DECODE, ROUTE_HARD, code, shortening, 1);
    if (pick < 75) return make_job(index, tag, OP_DECODE, ROUTE_HARD, code, shortening, 3);
    if (pick < 88) return make_job(index, tag, OP_DECODE, ROUTE_SOFT, code, shortening, 3);
    if (pick < 92) return make_job(index, tag, OP_DECODE, ROUTE_SOFT, code, shortening, 1);
    return make_job(
        index, tag, OP_DECODE, ROUTE_SINK, code, shortening, $urandom_range(1) == 1 ? 3 : 1
    );
  endfunction

  // A stray beat: not first, an unknown tag, or a pass index no job uses
  function automatic void add_stray(int stray_tag);
    case ($urandom_range(
        2
    ))
      0:
      phase_beats.push_back(make_beat(1'b0, $urandom_range(3), $urandom_range(255), 1'($urandom)));
      1: phase_beats.push_back(make_beat(1'b1, $urandom_range(2), stray_tag, 1'($urandom)));
      default: phase_beats.push_back(make_beat(1'b1, 3, phase_jobs[0].tag, 1'b0));
    endcase
  endfunction

  // Random jobs and passes with framing faults at fault_pct percent of passes
  function automatic void build_random(int job_count, int code_choice, int fault_pct,
                                       int stray_pct);
    int tags[$];
    int stray_tag;
    phase_jobs.delete();
    phase_beats.delete();
    while (tags.size() < job_count + 1) begin
      int tag = $urandom_range(255);
      bit seen = 1'b0;
      foreach (tags[i]) if (tags[i] == tag) seen = 1'b1;
      if (!seen) tags.push_back(tag);
    end
    stray_tag = tags[job_count];
    for (int j = 0; j < job_count; j++) phase_jobs.push_back(random_job(j, tags[j], code_choice));
    foreach (phase_jobs[j]) begin
      tb_job_t job = phase_jobs[j];
      int beats = job_beats(job);
      for (int p = 0; p < job.passes; p++) begin
        bit final_pass = j == job_count - 1 && p == job.passes - 1;
        if ($urandom_range(99) < stray_pct) add_stray(stray_tag);
        if ($urandom_range(99) >= fault_pct) begin
          add_good_pass(job, p);
          continue;
        end
        case ($urandom_range(
            final_pass ? 1 : 3
        ))
          0: begin
            // Early TLAST
            int cut = beats > 1 ? $urandom_range(beats - 2) : 0;
            add_pass(job, p, cut + 1, cut);
          end
          1: begin
            // Late: no TLAST on the last beat, then stray beats
            add_pass(job, p, beats, -1);
            repeat ($urandom_range(
                3
            )) begin
              phase_beats.push_back(make_beat(1'b0, p, job.tag, 1'($urandom)));
            end
          end
          2: begin
            // Cut short without TLAST, closed by the next first beat
            int cut = beats > 1 ? $urandom_range(beats - 2) : 0;
            add_pass(job, p, cut + 1, -1);
          end
          default: begin
            // Missing
          end
        endcase
      end
    end
  endfunction

  // Draw again while a scenario leaves a job that never closes (the last job's pass cut short or
  // missing) or names a job too far back for the stand-in's waiting list
  function automatic void build_reachable(int job_count, int code_choice, int fault_pct,
                                          int stray_pct);
    int attempt = 0;
    do begin
      build_random(job_count, code_choice, fault_pct, stray_pct);
      attempt++;
    end while (!predict_phase() && attempt < 100);
  endfunction

  task automatic build_and_run_random(string name, int job_count, int code_choice, int fault_pct,
                                      int stray_pct);
    build_reachable(job_count, code_choice, fault_pct, stray_pct);
    run_phase(name);
  endtask

  // Reset
  task automatic apply_reset(int cycles);
    monitoring = 1'b0;
    rst_n = 1'b0;
    idle_inputs();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    #SETTLE;
    check(s_axis_tready, "tready low in the first cycle after reset, where every beat is stray");
    check(dispatch.ready, "dispatch not ready in the first cycle after reset");
  endtask

  // Directed scenarios
  task automatic test_normal_all_codes();
    code_e codes[3] = '{CODE_63_45, CODE_255_191, CODE_1023_813};
    phase_jobs.delete();
    phase_beats.delete();
    foreach (codes[c]) begin
      int k = spec_k(codes[c]);
      int shortenings[5] = '{0, 1, 7, 31, k - 1};
      foreach (shortenings[s]) begin
        int index = phase_jobs.size();
        phase_jobs.push_back(
            make_job(index, index + 16, OP_DECODE, ROUTE_HARD, codes[c], shortenings[s], 1));
        phase_jobs.push_back(
            make_job(index + 1, index + 17, OP_ENCODE, ROUTE_ENC, codes[c], shortenings[s], 1));
      end
    end
    foreach (phase_jobs[j]) add_good_pass(phase_jobs[j], 0);
    cfg = '{
        gap_pct: 20,
        hard_ready_pct: 60,
        enc_ready_pct: 60,
        dispatch_delay_max: 3,
        release_delay_max: 6,
        no_bubble: 0
    };
    run_phase("normal passes, all codes");
  endtask

  task automatic test_three_reads();
    tb_event_t wanted[$];
    phase_jobs.delete();
    phase_beats.delete();
    phase_jobs.push_back(make_job(0, 'h21, OP_DECODE, ROUTE_HARD, CODE_255_191, 5, 3));
    phase_jobs.push_back(make_job(1, 'h22, OP_DECODE, ROUTE_SOFT, CODE_1023_813, 100, 3));
    phase_jobs.push_back(make_job(2, 'h23, OP_DECODE, ROUTE_SINK, CODE_63_45, 3, 3));
    foreach (phase_jobs[j]) for (int p = 0; p < 3; p++) add_good_pass(phase_jobs[j], p);
    for (int j = 0; j < 3; j++) begin
      for (int p = 0; p < 3; p++) wanted.push_back(close_event(j, p, p == 2, 1'b0));
    end
    expect_by_hand("three reads", wanted);
    cfg = '{
        gap_pct: 10,
        hard_ready_pct: 70,
        enc_ready_pct: 70,
        dispatch_delay_max: 2,
        release_delay_max: 4,
        no_bubble: 0
    };
    run_phase("three reads");
  endtask

  task automatic test_early_tlast();
    tb_event_t wanted[$];
    tb_job_t hard_job = make_job(0, 'h31, OP_DECODE, ROUTE_HARD, CODE_1023_813, 0, 1);
    tb_job_t enc_job = make_job(1, 'h32, OP_ENCODE, ROUTE_ENC, CODE_255_191, 9, 1);
    tb_job_t soft_job = make_job(2, 'h33, OP_DECODE, ROUTE_SOFT, CODE_255_191, 0, 3);
    tb_job_t after = make_job(3, 'h34, OP_DECODE, ROUTE_HARD, CODE_63_45, 0, 1);
    phase_jobs = '{hard_job, enc_job, soft_job, after};
    phase_beats.delete();
    add_pass(hard_job, 0, 6, 5);
    phase_beats.push_back(make_beat(1'b0, 0, 'h31, 1'b0));
    add_pass(enc_job, 0, 1, 0);
    add_good_pass(soft_job, 0);
    add_pass(soft_job, 1, 3, 2);
    add_good_pass(soft_job, 2);
    add_good_pass(after, 0);
    wanted = '{
        close_event(0, 0, 1, 1),
        drop_event(),
        close_event(1, 0, 1, 1),
        close_event(2, 0, 0, 0),
        close_event(2, 1, 0, 1),
        close_event(2, 2, 1, 0),
        close_event(3, 0, 1, 0)
    };
    expect_by_hand("early TLAST", wanted);
    cfg = '{
        gap_pct: 10,
        hard_ready_pct: 50,
        enc_ready_pct: 50,
        dispatch_delay_max: 2,
        release_delay_max: 4,
        no_bubble: 0
    };
    run_phase("early TLAST");
  endtask

  task automatic test_late_pass();
    tb_event_t wanted[$];
    tb_job_t late_job = make_job(0, 'h41, OP_DECODE, ROUTE_HARD, CODE_255_191, 40, 1);
    tb_job_t single = make_job(1, 'h42, OP_ENCODE, ROUTE_ENC, CODE_63_45, 44, 1);
    tb_job_t after = make_job(2, 'h43, OP_DECODE, ROUTE_HARD, CODE_63_45, 2, 1);
    phase_jobs = '{late_job, single, after};
    phase_beats.delete();
    add_pass(late_job, 0, job_beats(late_job), -1);
    phase_beats.push_back(make_beat(1'b0, 0, 'h41, 1'b0));
    phase_beats.push_back(make_beat(1'b0, 0, 'h41, 1'b0));
    phase_beats.push_back(make_beat(1'b0, 0, 'h41, 1'b1));
    // One-bit ENCODE pass without TLAST is late on its only beat
    add_pass(single, 0, 1, -1);
    phase_beats.push_back(make_beat(1'b0, 0, 'h42, 1'b1));
    add_good_pass(after, 0);
    wanted = '{
        close_event(0, 0, 1, 1),
        drop_event(),
        drop_event(),
        drop_event(),
        close_event(1, 0, 1, 1),
        drop_event(),
        close_event(2, 0, 1, 0)
    };
    expect_by_hand("late pass", wanted);
    cfg = '{
        gap_pct: 0,
        hard_ready_pct: 80,
        enc_ready_pct: 80,
        dispatch_delay_max: 1,
        release_delay_max: 3,
        no_bubble: 0
    };
    run_phase("late pass");
  endtask

  task automatic test_first_while_open();
    tb_event_t wanted[$];
    tb_job_t job_a = make_job(0, 'h51, OP_DECODE, ROUTE_HARD, CODE_255_191, 0, 3);
    tb_job_t job_b = make_job(1, 'h52, OP_ENCODE, ROUTE_ENC, CODE_1023_813, 13, 1);
    tb_job_t job_c = make_job(2, 'h53, OP_DECODE, ROUTE_HARD, CODE_255_191, 0, 1);
    phase_jobs = '{job_a, job_b, job_c};
    phase_beats.delete();
    // Pass 0 cut after three beats, pass 1 starts while it is open
    add_pass(job_a, 0, 3, -1);
    add_good_pass(job_a, 1);
    // Pass 2 cut, then the next job's pass 0
    add_pass(job_a, 2, 2, -1);
    add_pass(job_b, 0, 4, -1);
    // A first beat naming the open pass itself restarts nothing: it closes the pass and is dropped
    add_pass(job_b, 0, 2, -1);
    add_good_pass(job_c, 0);
    wanted = '{
        close_event(0, 0, 0, 1),
        close_event(0, 1, 0, 0),
        close_event(0, 2, 1, 1),
        close_event(1, 0, 1, 1),
        drop_event(),
        drop_event(),
        close_event(2, 0, 1, 0)
    };
    expect_by_hand("first beat while a pass is open", wanted);
    cfg = '{
        gap_pct: 5,
        hard_ready_pct: 60,
        enc_ready_pct: 40,
        dispatch_delay_max: 2,
        release_delay_max: 4,
        no_bubble: 0
    };
    run_phase("first beat while a pass is open");
  endtask

  task automatic test_skipped_passes();
    tb_event_t wanted[$];
    tb_job_t job_a = make_job(0, 'h61, OP_DECODE, ROUTE_HARD, CODE_63_45, 0, 3);
    tb_job_t job_b = make_job(1, 'h62, OP_DECODE, ROUTE_SOFT, CODE_255_191, 0, 3);
    tb_job_t job_c = make_job(2, 'h63, OP_DECODE, ROUTE_HARD, CODE_255_191, 77, 3);
    tb_job_t job_d = make_job(3, 'h64, OP_ENCODE, ROUTE_ENC, CODE_63_45, 0, 1);
    tb_job_t job_f = make_job(4, 'h65, OP_DECODE, ROUTE_HARD, CODE_1023_813, 5, 1);
    tb_job_t job_e = make_job(5, 'h66, OP_DECODE, ROUTE_HARD, CODE_63_45, 0, 1);
    phase_jobs = '{job_a, job_b, job_c, job_d, job_f, job_e};
    phase_beats.delete();
    // Pass 2 named first: passes 0 and 1 are missing
    add_good_pass(job_a, 2);
    // Pass 1 only, then the next job: passes 0 and 2 are missing
    add_good_pass(job_b, 1);
    // One beat of pass 0, then the next job: the rest of pass 0 is supplied as zeros
    add_pass(job_c, 0, 1, -1);
    add_good_pass(job_d, 0);
    // Nothing of job F, strays, then job E: all of F's routed pass is supplied as zeros
    phase_beats.push_back(make_beat(1'b1, 0, 'hEE, 1'b1));
    phase_beats.push_back(make_beat(1'b1, 3, 'h66, 1'b0));
    phase_beats.push_back(make_beat(1'b0, 0, 'h66, 1'b0));
    add_good_pass(job_e, 0);
    wanted = '{
        close_event(0, 0, 0, 1),
        close_event(0, 1, 0, 1),
        close_event(0, 2, 1, 0),
        close_event(1, 0, 0, 1),
        close_event(1, 1, 0, 0),
        close_event(1, 2, 1, 1),
        close_event(2, 0, 0, 1),
        close_event(2, 1, 0, 1),
        close_event(2, 2, 1, 1),
        close_event(3, 0, 1, 0),
        drop_event(),
        drop_event(),
        drop_event(),
        close_event(0, 0, 1, 1),
        close_event(1, 0, 1, 0)
    };
    expect_by_hand("missing passes", wanted);
    cfg = '{
        gap_pct: 10,
        hard_ready_pct: 50,
        enc_ready_pct: 50,
        dispatch_delay_max: 3,
        release_delay_max: 3,
        no_bubble: 0
    };
    run_phase("missing passes");
  endtask

  task automatic test_strays();
    tb_event_t wanted[$];
    tb_job_t job_a = make_job(0, 'h71, OP_DECODE, ROUTE_HARD, CODE_63_45, 0, 3);
    tb_job_t job_b = make_job(1, 'h72, OP_DECODE, ROUTE_HARD, CODE_63_45, 0, 3);
    phase_jobs = '{job_a, job_b};
    phase_beats.delete();
    add_good_pass(job_a, 0);
    // With pass 1 of job A expected: its closed pass 0, a non-first beat, a pass that the next job
    // does not have, pass 0 of an unknown tag
    phase_beats.push_back(make_beat(1'b1, 0, 'h71, 1'b0));
    phase_beats.push_back(make_beat(1'b0, 1, 'h71, 1'b1));
    phase_beats.push_back(make_beat(1'b1, 3, 'h72, 1'b0));
    phase_beats.push_back(make_beat(1'b1, 0, 'h73, 1'b1));
    add_good_pass(job_a, 1);
    add_good_pass(job_a, 2);
    add_good_pass(job_b, 0);
    add_good_pass(job_b, 1);
    phase_beats.push_back(make_beat(1'b1, 0, 'h72, 1'b0));
    add_good_pass(job_b, 2);
    wanted = '{
        close_event(0, 0, 0, 0),
        drop_event(),
        drop_event(),
        drop_event(),
        drop_event(),
        close_event(0, 1, 0, 0),
        close_event(0, 2, 1, 0),
        close_event(1, 0, 0, 0),
        close_event(1, 1, 0, 0),
        drop_event(),
        close_event(1, 2, 1, 0)
    };
    expect_by_hand("stray beats", wanted);
    cfg = '{
        gap_pct: 10,
        hard_ready_pct: 70,
        enc_ready_pct: 70,
        dispatch_delay_max: 2,
        release_delay_max: 3,
        no_bubble: 0
    };
    run_phase("stray beats");
  endtask

  // With no job dispatched, stray beats are dropped at once, and a beat of the waiting job waits
  // for its dispatch
  task automatic test_strays_without_job();
    tb_event_t wanted[$];
    tb_job_t job_a = make_job(0, 'h81, OP_DECODE, ROUTE_HARD, CODE_255_191, 3, 1);
    int drops = 0;
    phase_jobs = '{job_a};
    phase_beats.delete();
    phase_beats.push_back(make_beat(1'b0, 0, 'h81, 1'b1));
    phase_beats.push_back(make_beat(1'b1, 0, 'h99, 1'b0));
    phase_beats.push_back(make_beat(1'b1, 1, 'h81, 1'b0));
    add_good_pass(job_a, 0);
    wanted = '{drop_event(), drop_event(), drop_event(), close_event(0, 0, 1, 0)};
    expect_by_hand("stray beats with no job dispatched", wanted);
    cfg = '{
        gap_pct: 0,
        hard_ready_pct: 100,
        enc_ready_pct: 100,
        dispatch_delay_max: 0,
        release_delay_max: 2,
        no_bubble: 0
    };
    hold_job = 0;
    hold_release = 1'b0;
    start_phase("stray beats with no job dispatched");
    fork
      drive_beats();
      drive_dispatch();
    join_none
    repeat (30) begin
      @(negedge clk);
      #SETTLE;
      if (pass.drop) drops++;
    end
    check(accept_cycle.size() == 3, "stray beats not taken, or the waiting job's first beat taken");
    check(drops == 3, "stray beats not dropped with no job dispatched");
    hold_release = 1'b1;
    finish_phase();
    wait fork;
    check(accept_cycle[3] > dispatch_cycle[0], "first beat taken before its job was dispatched");
    hold_job = -1;

    // No job at all: every beat is dropped
    phase_jobs.delete();
    phase_beats.delete();
    phase_beats.push_back(make_beat(1'b1, 0, 'h81, 1'b0));
    phase_beats.push_back(make_beat(1'b0, 0, 'h81, 1'b1));
    phase_beats.push_back(make_beat(1'b1, 2, 'h17, 1'b1));
    wanted = '{drop_event(), drop_event(), drop_event()};
    expect_by_hand("stray beats with no job", wanted);
    run_phase("stray beats with no job");
    for (int i = 1; i < accept_cycle.size(); i++) begin
      check(accept_cycle[i] == accept_cycle[i-1] + 1, "stray beat with no job not taken at once");
    end
  endtask

  // Runs of lost passes: the first beat that arrives names a job one or more places behind the
  // head, and every pass ahead of it closes as missing
  task automatic test_lost_runs();
    tb_event_t wanted[$];
    tb_job_t job_a = make_job(0, 'h01, OP_DECODE, ROUTE_HARD, CODE_63_45, 0, 1);
    tb_job_t job_b = make_job(1, 'h02, OP_DECODE, ROUTE_HARD, CODE_63_45, 0, 3);
    tb_job_t job_c = make_job(2, 'h03, OP_DECODE, ROUTE_HARD, CODE_63_45, 0, 1);
    cfg = '{
        gap_pct: 5,
        hard_ready_pct: 60,
        enc_ready_pct: 60,
        dispatch_delay_max: 2,
        release_delay_max: 4,
        no_bubble: 0
    };

    // Pass of A and pass 0 of B lost
    phase_jobs = '{job_a, job_b, job_c};
    phase_beats.delete();
    add_good_pass(job_b, 1);
    add_good_pass(job_b, 2);
    add_good_pass(job_c, 0);
    wanted = '{
        close_event(0, 0, 1, 1),
        close_event(1, 0, 0, 1),
        close_event(1, 1, 0, 0),
        close_event(1, 2, 1, 0),
        close_event(2, 0, 1, 0)
    };
    expect_by_hand("two jobs in a row lose passes", wanted);
    run_phase("two jobs in a row lose passes");

    // A and B send nothing
    phase_beats.delete();
    add_good_pass(job_c, 0);
    wanted = '{
        close_event(0, 0, 1, 1),
        close_event(1, 0, 0, 1),
        close_event(1, 1, 0, 1),
        close_event(1, 2, 1, 1),
        close_event(2, 0, 1, 0)
    };
    expect_by_hand("two jobs send nothing", wanted);
    run_phase("two jobs send nothing");

    // The four jobs in flight send nothing, so the named job waits in the pending queue until
    // their passes close and a job index frees, and then ten jobs in a row
    for (int run = 0; run < 2; run++) begin
      int lost = run == 0 ? FLIGHT_COUNT : 10;
      phase_jobs.delete();
      phase_beats.delete();
      wanted.delete();
      for (int j = 0; j <= lost + 1; j++) begin
        route_e route = j % 3 == 0 ? ROUTE_SOFT : ROUTE_HARD;
        int passes = j % 2 == 0 ? 3 : 1;
        phase_jobs.push_back(make_job(j, 'h20 + j, OP_DECODE, route, CODE_63_45, 0, passes));
      end
      for (int j = lost; j <= lost + 1; j++) begin
        for (int p = 0; p < phase_jobs[j].passes; p++) add_good_pass(phase_jobs[j], p);
      end
      for (int j = 0; j <= lost + 1; j++) begin
        for (int p = 0; p < phase_jobs[j].passes; p++) begin
          bit last = p == phase_jobs[j].passes - 1;
          wanted.push_back(close_event(j % FLIGHT_COUNT, p, last, j < lost));
        end
      end
      expect_by_hand($sformatf("%0d jobs in a row send nothing", lost), wanted);
      run_phase($sformatf("%0d jobs in a row send nothing", lost));
    end
  endtask

  // Queue entries past the count are not reset and keep old jobs, and a first beat that matches
  // one must still be judged against the jobs that count. Four jobs drain and leave zeros (tag 0)
  // in every entry, then a tag-0 job waits undispatched. Then a reset with ones forced into the
  // queue, as a random start would leave it, and a beat naming that stale entry in the first
  // cycle after reset.
  task automatic test_stale_queue();
    tb_event_t wanted[$];
    tb_job_t job_zero = make_job(0, 'h00, OP_DECODE, ROUTE_SINK, CODE_63_45, 0, 1);
    int taken_before;
    cfg = '{
        gap_pct: 0,
        hard_ready_pct: 100,
        enc_ready_pct: 100,
        dispatch_delay_max: 0,
        release_delay_max: 0,
        no_bubble: 0
    };
    phase_jobs.delete();
    phase_beats.delete();
    for (int j = 0; j < FLIGHT_COUNT; j++) begin
      phase_jobs.push_back(make_job(j, j + 1, OP_DECODE, ROUTE_HARD, CODE_63_45, 0, 1));
      add_good_pass(phase_jobs[j], 0);
    end
    hold_beat = 0;
    hold_beat_release = 1'b0;
    start_phase("four jobs drain from a full queue");
    fork
      drive_beats();
      drive_dispatch();
    join_none
    wait (dispatch_cycle.size() == FLIGHT_COUNT);
    @(negedge clk);
    hold_beat_release = 1'b1;
    finish_phase();
    wait fork;
    hold_beat  = -1;

    phase_jobs = '{job_zero};
    phase_beats.delete();
    add_good_pass(job_zero, 0);
    wanted = '{close_event(0, 0, 1, 0)};
    expect_by_hand("tag-0 job behind a drained queue", wanted);
    hold_job = 0;
    hold_release = 1'b0;
    start_phase("tag-0 job behind a drained queue");
    fork
      drive_beats();
      drive_dispatch();
    join_none
    repeat (20) @(negedge clk);
    taken_before = accept_cycle.size();
    check(taken_before == 0, "first beat of an undispatched tag-0 job taken against a stale entry");
    hold_release = 1'b1;
    finish_phase();
    wait fork;
    hold_job = -1;

    @(negedge clk);
    monitoring = 1'b0;
    rst_n = 1'b0;
    idle_inputs();
    force u_dut.u_ingress.queue = '1;
    repeat (2) @(negedge clk);
    release u_dut.u_ingress.queue;
    phase_jobs.delete();
    phase_beats.delete();
    phase_beats.push_back(make_beat(1'b1, 1, 'hFF, 1'b0));
    wanted = '{drop_event()};
    expect_by_hand("beat naming a stale entry after reset", wanted);
    start_phase("beat naming a stale entry after reset");
    rst_n = 1'b1;
    fork
      drive_beats();
      drive_dispatch();
    join_none
    #SETTLE;
    check(s_axis_tready,
          "beat naming a stale queue entry not taken in the first cycle after reset");
    finish_phase();
    wait fork;
  endtask

  // A first beat naming pass 0 of a job that is admitted but not dispatched waits for it
  task automatic test_stall_on_next_job();
    tb_event_t wanted[$];
    tb_job_t job_a = make_job(0, 'h91, OP_DECODE, ROUTE_HARD, CODE_1023_813, 0, 3);
    tb_job_t job_b = make_job(1, 'h92, OP_DECODE, ROUTE_HARD, CODE_1023_813, 0, 1);
    int closes_before = 0;
    bit taken = 1'b0;
    phase_jobs = '{job_a, job_b};
    phase_beats.delete();
    add_good_pass(job_a, 0);
    add_good_pass(job_b, 0);
    wanted = '{
        close_event(0, 0, 0, 0),
        close_event(0, 1, 0, 1),
        close_event(0, 2, 1, 1),
        close_event(1, 0, 1, 0)
    };
    expect_by_hand("next job not dispatched", wanted);
    cfg = '{
        gap_pct: 0,
        hard_ready_pct: 100,
        enc_ready_pct: 100,
        dispatch_delay_max: 0,
        release_delay_max: 0,
        no_bubble: 0
    };
    hold_job = 1;
    hold_release = 1'b0;
    start_phase("next job not dispatched");
    fork
      drive_beats();
      drive_dispatch();
    join_none
    wait (accept_cycle.size() == job_beats(job_a));
    repeat (40) begin
      @(negedge clk);
      #SETTLE;
      if (s_axis_tvalid && s_axis_tready) taken = 1'b1;
    end
    closes_before = closed_jobs;
    check(!taken, "next job's first beat taken before its dispatch");
    check(closes_before == 1, "passes of the current job not closed while waiting");
    check(expect_events.size() == 1, "close events missing while waiting for the next job");
    hold_release = 1'b1;
    finish_phase();
    wait fork;
    check(accept_cycle[job_beats(job_a)] > dispatch_cycle[1],
          "next job's first beat taken before the dispatch handshake");
    check(accept_cycle[job_beats(job_a)] <= dispatch_cycle[1] + 2,
          "next job's first beat not taken soon after its dispatch");
    hold_job = -1;
  endtask

  // The next job's first beat arrives in the cycle that job is dispatched, with passes of the
  // current job still open: it must wait for them to close and never be taken as stray
  task automatic test_first_beat_at_dispatch();
    tb_event_t wanted[$];
    tb_job_t job_a = make_job(0, 'hB1, OP_DECODE, ROUTE_HARD, CODE_255_191, 0, 3);
    tb_job_t job_b = make_job(1, 'hB2, OP_DECODE, ROUTE_HARD, CODE_63_45, 0, 1);
    phase_jobs = '{job_a, job_b};
    phase_beats.delete();
    add_good_pass(job_a, 0);
    add_good_pass(job_b, 0);
    wanted = '{
        close_event(0, 0, 0, 0),
        close_event(0, 1, 0, 1),
        close_event(0, 2, 1, 1),
        close_event(1, 0, 1, 0)
    };
    expect_by_hand("first beat in the dispatch cycle", wanted);
    cfg = '{
        gap_pct: 0,
        hard_ready_pct: 100,
        enc_ready_pct: 100,
        dispatch_delay_max: 0,
        release_delay_max: 0,
        no_bubble: 0
    };
    hold_job = 1;
    hold_release = 1'b0;
    hold_beat = job_beats(job_a);
    hold_beat_release = 1'b0;
    start_phase("first beat in the dispatch cycle");
    fork
      drive_beats();
      drive_dispatch();
    join_none
    wait (accept_cycle.size() == job_beats(job_a));
    repeat (8) @(negedge clk);
    // Both drivers see the release at the same falling edge
    @(posedge clk);
    hold_release = 1'b1;
    hold_beat_release = 1'b1;
    finish_phase();
    wait fork;
    check(held_beat_cycle == dispatch_cycle[1],
          "first beat and dispatch not presented in the same cycle");
    check(accept_cycle[job_beats(job_a)] > dispatch_cycle[1],
          "next job's first beat taken in its dispatch cycle");
    hold_job  = -1;
    hold_beat = -1;
  endtask

  // Back-to-back passes with ready sinks: one beat per cycle in and out
  task automatic test_back_to_back(string name, int code_choice, bit mixed);
    phase_jobs.delete();
    phase_beats.delete();
    for (int j = 0; j < 24; j++) begin
      if (mixed) begin
        tb_job_t job = random_job(j, j + 100, code_choice);
        // Long passes, so that the dispatch stand-in keeps ahead of the input
        job.shortening = $urandom_range(400);
        phase_jobs.push_back(job);
      end else begin
        phase_jobs.push_back(make_job(j, j + 100, OP_DECODE, ROUTE_HARD, CODE_1023_813, 0, 1));
      end
    end
    foreach (phase_jobs[j])
      for (int p = 0; p < phase_jobs[j].passes; p++) add_good_pass(phase_jobs[j], p);
    cfg = '{
        gap_pct: 0,
        hard_ready_pct: 100,
        enc_ready_pct: 100,
        dispatch_delay_max: 0,
        release_delay_max: 1,
        no_bubble: 1
    };
    run_phase(name);
    for (int i = 1; i < accept_cycle.size(); i++) begin
      if (accept_cycle[i] != accept_cycle[i-1] + 1) begin
        fail($sformatf("idle input cycle before beat %0d", i));
        break;
      end
    end
    checks++;
    for (int i = 1; i < hard_cycle.size(); i++) begin
      if (hard_cycle[i] != hard_cycle[i-1] + 1 && !mixed) begin
        fail($sformatf("idle hard stream cycle before word %0d", i));
        break;
      end
    end
    checks++;
    $display("  %0d beats in %0d cycles", accept_cycle.size(),
             accept_cycle[accept_cycle.size()-1] - accept_cycle[0] + 1);
  endtask

  // Reset in the middle of traffic, then traffic from the first cycle after it
  task automatic test_reset_mid_traffic();
    int quiet_errors = 0;
    build_reachable(12, -1, 20, 10);
    cfg = '{
        gap_pct: 10,
        hard_ready_pct: 50,
        enc_ready_pct: 50,
        dispatch_delay_max: 4,
        release_delay_max: 4,
        no_bubble: 0
    };
    start_phase("reset in mid-traffic");
    fork
      begin
        fork
          drive_beats();
          drive_dispatch();
        join
      end
      begin
        repeat (150 + $urandom_range(100)) @(negedge clk);
      end
    join_any
    disable fork;
    apply_reset(3);
    repeat (QUIET_CYCLES) begin
      @(negedge clk);
      #SETTLE;
      if (pass.close_valid || pass.drop || hard_words.valid || enc_words.valid || read_buffer_wr.valid
          || !s_axis_tready) begin
        quiet_errors++;
      end
    end
    check(quiet_errors == 0, "activity after reset with no traffic, or tready low with no job");
    $display("[%0d] phase reset in mid-traffic", cycle);
  endtask

  // In the first cycle after reset no job counts yet, so a beat there is stray, while a dispatch
  // is taken and its job's first beat in the next cycle
  task automatic test_dispatch_after_reset();
    tb_event_t wanted[$];
    @(negedge clk);
    monitoring = 1'b0;
    rst_n = 1'b0;
    idle_inputs();
    repeat (2) @(negedge clk);
    phase_jobs = '{make_job(0, 'hA1, OP_DECODE, ROUTE_HARD, CODE_63_45, 0, 1)};
    phase_beats.delete();
    phase_beats.push_back(make_beat(1'b0, 0, 'hA1, 1'b0));
    add_good_pass(phase_jobs[0], 0);
    wanted = '{drop_event(), close_event(0, 0, 1, 0)};
    expect_by_hand("dispatch in the first cycle after reset", wanted);
    cfg = '{
        gap_pct: 0,
        hard_ready_pct: 100,
        enc_ready_pct: 100,
        dispatch_delay_max: 0,
        release_delay_max: 0,
        no_bubble: 0
    };
    start_phase("dispatch in the first cycle after reset");
    rst_n = 1'b1;
    fork
      drive_beats();
      drive_dispatch();
    join_none
    #SETTLE;
    check(s_axis_tready, "stray beat not taken in the first cycle after reset");
    finish_phase();
    wait fork;
    check(accept_cycle[0] == dispatch_cycle[0], "stray beat or dispatch delayed after reset");
    check(accept_cycle[1] == dispatch_cycle[0] + 1, "first beat delayed after the dispatch");
  endtask

  // Loader: every vector case, then a reset in the middle of a load and a request in the first
  // cycle after it
  task automatic test_loader();
    string path;
    if (!$value$plusargs("load_vectors=%s", path)) $fatal(1, "+load_vectors=FILE is required");
    u_load_tb.read_cases(path);
    @(negedge clk);
    u_load_tb.run_cases("loader");
    u_load_tb.run_restarts("loader restarts");
  endtask

  task automatic test_load_reset();
    int last = 0;
    int groups_before;
    int group_count_before = u_load_tb.groups_seen;
    int stray = 0;
    // A (1023,813) load, cut somewhere between its first and last group
    foreach (u_load_tb.cases[index]) if (u_load_tb.cases[index].code == 2) last = index;
    u_load_tb.phase_name = "reset in mid-load";
    u_load_tb.preload(last);
    fork
      u_load_tb.request(last);
    join_none
    repeat (10 + $urandom_range(50)) @(negedge clk);
    disable fork;
    groups_before = u_load_tb.groups_seen;
    check(u_load_tb.expect_groups.size() != 0, "load finished before the reset");
    rst_n = 1'b0;
    u_load_tb.idle();
    u_load_tb.flush();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // A request in the first cycle after reset is taken at once
    u_load_tb.preload(0);
    fork
      u_load_tb.request(0);
    join_none
    #SETTLE;
    check(load.ready, "loader not ready in the first cycle after reset");
    wait fork;
    u_load_tb.wait_drained();
    check(u_load_tb.take_cycle.size() == 1 && u_load_tb.last_cycle.size() == 1,
          "load after reset did not finish");
    if (u_load_tb.take_cycle.size() == 1 && u_load_tb.last_cycle.size() == 1) begin
      check(
          u_load_tb.last_cycle[0] - u_load_tb.take_cycle[0] + 1
            <= u_load_tb.cases[0].steps + u_load_tb.LOAD_OVERHEAD + 2,
          "load after reset slow");
    end
    repeat (QUIET_CYCLES) begin
      @(negedge clk);
      #SETTLE;
      if (load_chan.valid || load0_rd.req || load1_rd.req || load2_rd.req) stray++;
    end
    check(stray == 0, "loader active after its load finished");
    $display("[%0d] phase reset in mid-load: %0d groups of the cut load before the reset", cycle,
             groups_before - group_count_before);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    total_closes = 0;
    total_framing = 0;
    total_drops = 0;
    total_words = 0;
    total_fill = 0;
    total_writes = 0;
    cycle = 0;
    monitoring = 1'b0;
    hold_job = -1;
    hold_release = 1'b0;
    hold_beat = -1;
    hold_beat_release = 1'b0;
    phase_name = "reset";
    model = new();
    cfg = '{
        gap_pct: 0,
        hard_ready_pct: 100,
        enc_ready_pct: 100,
        dispatch_delay_max: 0,
        release_delay_max: 0,
        no_bubble: 0
    };
    s_axis_tvalid = 1'b0;
    rst_n = 1'b0;
    idle_inputs();
    repeat (4) @(negedge clk);
    #SETTLE;
    check(!s_axis_tready, "tready high in reset");
    @(negedge clk);
    rst_n = 1'b1;
    #SETTLE;
    check(s_axis_tready, "tready low in the first cycle after reset, where every beat is stray");

    test_normal_all_codes();
    test_three_reads();
    test_early_tlast();
    test_late_pass();
    test_first_while_open();
    test_skipped_passes();
    test_strays();
    test_strays_without_job();
    test_lost_runs();
    test_stale_queue();
    test_stall_on_next_job();
    test_first_beat_at_dispatch();
    test_back_to_back("back-to-back (1023,813)", 2, 1'b0);
    test_back_to_back("back-to-back mixed", 2, 1'b1);
    test_reset_mid_traffic();
    test_dispatch_after_reset();

    for (int phase = 0; phase < RANDOM_PHASES; phase++) begin
      cfg.gap_pct = $urandom_range(3) == 0 ? 0 : $urandom_range(40);
      cfg.hard_ready_pct = 20 + $urandom_range(80);
      cfg.enc_ready_pct = 20 + $urandom_range(80);
      cfg.dispatch_delay_max = $urandom_range(4) == 0 ? 60 : $urandom_range(6);
      cfg.release_delay_max = $urandom_range(10);
      cfg.no_bubble = 1'b0;
      build_and_run_random($sformatf("random %0d", phase), 4 + $urandom_range(16), -1,
                           $urandom_range(3) * 15, $urandom_range(2) * 10);
    end

    test_loader();
    test_load_reset();

    finish_test();
  end

endmodule

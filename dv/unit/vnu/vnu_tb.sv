// Bundle accumulator and bit update behind the ring taps, against the reference model
module vnu_tb;
  import acf_pkg::*;
  import acf_code_tables_pkg::*;

  localparam int unsigned SLOT_WATCHDOG = 400;
  localparam int unsigned LOAD_GAP_MAX = 3;
  localparam int unsigned RESET_AFTER_GROUPS = 20;

  logic clk;
  logic rst_n;

  acf_phase_if phase ();
  acf_chan_if load_chan ();
  acf_tap_if line_taps ();
  acf_msg_if line_msg ();
  acf_msg_tap_if bit_taps ();
  acf_svar_if svar ();
  acf_chan_if vnu_chan ();
  acf_llr_if vnu_llr ();
  acf_word_if #(.WIDTH(LANE_COUNT)) soft_words ();
  acf_inject_if inject ();
  acf_parity_if acc_parity ();
  acf_parity_if bit_parity ();

  logic                         chan_rd_en;
  logic   [CHAN_ADDR_WIDTH-1:0] chan_rd_addr;
  group_t                       chan_rd_group;

  acf_mem_rings u_rings (
      .clk          (clk),
      .rst_n        (rst_n),
      .phase        (phase.ring),
      .load_chan    (load_chan.sink),
      .line_taps    (line_taps.ring),
      .line_msg     (line_msg.sink),
      .bit_taps     (bit_taps.ring),
      .vnu_llr      (vnu_llr.sink),
      .inject       (inject.sink),
      .chan_rd_en   (chan_rd_en),
      .chan_rd_addr (chan_rd_addr),
      .chan_rd_group(chan_rd_group)
  );

  acf_bund u_bund (
      .clk       (clk),
      .rst_n     (rst_n),
      .phase     (phase.lanes),
      .msg       (line_msg.sink),
      .taps      (bit_taps.lanes),
      .svar      (svar.source),
      .inject    (inject.sink),
      .acc_parity(acc_parity.source),
      .bit_parity(bit_parity.source)
  );

  acf_vnu u_vnu (
      .clk      (clk),
      .rst_n    (rst_n),
      .phase    (phase.lanes),
      .svar     (svar.sink),
      .chan     (vnu_chan.sink),
      .llr      (vnu_llr.source),
      .syn_words(soft_words.source)
  );

  assign soft_words.ready  = 1'b1;

  // No injection, so every stored parity bit is right
  assign inject.valid      = 1'b0;
  assign inject.at_once    = 1'b0;
  assign inject.context_id = '0;
  assign inject.store      = STORE_CHAN;
  assign inject.index      = '0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Vectors: job headers, then flat value lists indexed by each job's or phase's base
  typedef struct {
    string       name;
    int unsigned context_id;
    int unsigned job;
    code_e       code;
    int unsigned shortening;
    int unsigned tau8;
    int unsigned lambda8;
    bit          load;
    int unsigned phases;
    int unsigned chan_base;
    int unsigned phase_base;
    int unsigned attempt;
  } job_t;

  job_t        jobs         [$];
  int          chan_data    [$];
  bit          read0_data   [$];
  bit          phase_checked[$];
  int unsigned taps_base    [$];
  int unsigned msgs_base    [$];
  int unsigned llr_base     [$];
  int unsigned phase_count  [$];
  int          taps_data    [$];
  line_msg_t   msgs_data    [$];
  int          llr_data     [$];

  int unsigned checks;
  int unsigned errors;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  function automatic int unsigned base_point(code_e code, int unsigned k);
    case (code)
      CODE_63_45:   return BASE_LINE_63[k];
      CODE_255_191: return BASE_LINE_255[k];
      default:      return BASE_LINE_1023[k];
    endcase
  endfunction

  task automatic expect_word(input int file, input string word);
    string got;
    if ($fscanf(file, "%s", got) != 1 || got != word)
      $fatal(1, "vectors: expected '%s', got '%s'", word, got);
  endtask

  task automatic read_vectors(input string path);
    int file;
    int unsigned count;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open vectors %s", path);
    expect_word(file, "jobs");
    void'($fscanf(file, "%d", count));
    repeat (count) begin
      job_t job;
      int unsigned code;
      int unsigned n;
      int unsigned load;
      expect_word(file, "job");
      void'($fscanf(
          file,
          "%s %d %d %d %d %d %d %d %d",
          job.name,
          job.context_id,
          job.job,
          code,
          job.shortening,
          job.tau8,
          job.lambda8,
          load,
          job.phases
      ));
      job.code = code_e'(code);
      job.load = load != 0;
      job.attempt = $urandom_range((1 << ATTEMPT_WIDTH) - 1);
      n = code_n(job.code);
      job.chan_base = chan_data.size();
      job.phase_base = llr_base.size();
      expect_word(file, "chan");
      repeat (n) begin
        int value;
        void'($fscanf(file, "%d", value));
        chan_data.push_back(value);
      end
      expect_word(file, "read0");
      repeat (n) begin
        int value;
        void'($fscanf(file, "%d", value));
        read0_data.push_back(value != 0);
      end
      repeat (job.phases) begin
        int checked;
        int value;
        expect_word(file, "iter");
        void'($fscanf(file, "%d", checked));
        phase_checked.push_back(checked != 0);
        taps_base.push_back(taps_data.size());
        if (checked != 0) begin
          expect_word(file, "taps");
          repeat (n) begin
            void'($fscanf(file, "%d", value));
            taps_data.push_back(value);
          end
        end
        expect_word(file, "msgs");
        msgs_base.push_back(msgs_data.size());
        repeat (n) begin
          logic [LINE_MSG_WIDTH-1:0] packed_msg;
          void'($fscanf(file, "%h", packed_msg));
          msgs_data.push_back(line_msg_t'(packed_msg));
        end
        expect_word(file, "llr");
        llr_base.push_back(llr_data.size());
        repeat (n) begin
          void'($fscanf(file, "%d", value));
          llr_data.push_back(value);
        end
        expect_word(file, "count");
        void'($fscanf(file, "%d", value));
        phase_count.push_back(value);
      end
      jobs.push_back(job);
    end
    $fclose(file);
  endtask

  // What each unit works on in the current slot
  int                           line_job;
  int unsigned                  line_phase;
  int unsigned                  line_latency;
  int                           bit_job;
  int unsigned                  bit_phase;
  int unsigned                  line_groups_back;
  int unsigned                  bit_groups_back;
  int unsigned                  bit_words;

  // Line unit: answers every issued line group after line_latency cycles
  logic                         line_pipe_valid  [MAX_LINE_LATENCY];
  group_t                       line_pipe_group  [MAX_LINE_LATENCY];
  line_msg_t   [LANE_COUNT-1:0] line_pipe_msg    [MAX_LINE_LATENCY];

  always @(posedge clk) begin
    line_msg_t [LANE_COUNT-1:0] answer;
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      answer[lane] = line_msg_t'($urandom());
      if (line_taps.valid && line_taps.group.lane_valid[lane]) begin
        answer[lane] = msgs_data[msgs_base[line_phase]+line_taps.group.group_base+lane];
      end
    end
    // A group leaves the pipe at its latency, so a later slot with a longer one sees no copy
    for (int unsigned stage = MAX_LINE_LATENCY - 1; stage > 0; stage--) begin
      line_pipe_valid[stage] <= line_pipe_valid[stage-1] && stage < line_latency;
      line_pipe_group[stage] <= line_pipe_group[stage-1];
      line_pipe_msg[stage]   <= line_pipe_msg[stage-1];
    end
    line_pipe_valid[0] <= rst_n && line_taps.valid;
    line_pipe_group[0] <= line_taps.group;
    line_pipe_msg[0]   <= answer;
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < MAX_LINE_LATENCY; stage++)
      line_pipe_valid[stage] <= 1'b0;
    end
  end

  assign line_msg.valid = line_pipe_valid[line_latency-1];
  assign line_msg.group = line_pipe_group[line_latency-1];
  assign line_msg.msg   = line_pipe_msg[line_latency-1];

  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_msg_parity
    assign line_msg.parity[lane] = ^line_msg.msg[lane];
  end

  always @(posedge clk) begin
    if (rst_n && line_msg.valid) line_groups_back++;
  end

  // Line taps, known when the job's channel ring was loaded
  always @(posedge clk) begin
    if (rst_n && line_taps.valid && phase_checked[line_phase]) begin
      job_t job;
      int unsigned n;
      job = jobs[line_job];
      n   = code_n(job.code);
      for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
        if (line_taps.group.lane_valid[lane]) begin
          for (int unsigned k = 0; k < code_q(job.code); k++) begin
            int unsigned point;
            int expected;
            point = (line_taps.group.group_base + lane + base_point(job.code, k)) % n;
            expected = taps_data[taps_base[line_phase]+point];
            checks++;
            if (line_taps.parity[lane][k] != ^line_taps.taps[lane][k]) begin
              fail($sformatf(
                   "%s: line tap of point %0d has parity %0b with %0d",
                   job.name,
                   point,
                   line_taps.parity[lane][k],
                   signed'(line_taps.taps[lane][k])
                   ));
            end
            checks++;
            if (signed'(line_taps.taps[lane][k]) != expected) begin
              fail($sformatf(
                   "%s: line tap of point %0d is %0d, expected %0d",
                   job.name,
                   point,
                   signed'(line_taps.taps[lane][k]),
                   expected
                   ));
            end
          end
        end
      end
    end
  end

  // Channel LLR memory, read data SRAM_READ_LATENCY cycles after the read
  logic                                        chan_pipe_valid[SRAM_READ_LATENCY];
  group_t                                      chan_pipe_group[SRAM_READ_LATENCY];
  logic   [LANE_COUNT-1:0][CHAN_LLR_WIDTH-1:0] chan_pipe_llr  [SRAM_READ_LATENCY];
  logic   [LANE_COUNT-1:0]                     chan_pipe_read0[SRAM_READ_LATENCY];

  always @(posedge clk) begin
    logic [LANE_COUNT-1:0][CHAN_LLR_WIDTH-1:0] llr;
    logic [LANE_COUNT-1:0] read0;
    if (rst_n && chan_rd_en) begin
      job_t job;
      job = jobs[bit_job];
      checks++;
      if (chan_rd_addr != {JOB_INDEX_WIDTH'(job.job), chan_rd_group.step}) begin
        fail($sformatf(
             "%s: channel read address %0h for step %0d", job.name, chan_rd_addr, chan_rd_group.step
             ));
      end
      for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
        int unsigned position;
        position = chan_rd_group.group_base + lane;
        llr[lane] = CHAN_LLR_WIDTH'($urandom());
        read0[lane] = 1'($urandom());
        if (chan_rd_group.lane_valid[lane]) begin
          llr[lane]   = CHAN_LLR_WIDTH'(chan_data[job.chan_base+position]);
          read0[lane] = read0_data[job.chan_base+position];
        end
      end
    end
    for (int unsigned stage = SRAM_READ_LATENCY - 1; stage > 0; stage--) begin
      chan_pipe_valid[stage] <= chan_pipe_valid[stage-1];
      chan_pipe_group[stage] <= chan_pipe_group[stage-1];
      chan_pipe_llr[stage]   <= chan_pipe_llr[stage-1];
      chan_pipe_read0[stage] <= chan_pipe_read0[stage-1];
    end
    chan_pipe_valid[0] <= rst_n && chan_rd_en;
    chan_pipe_group[0] <= chan_rd_group;
    chan_pipe_llr[0]   <= llr;
    chan_pipe_read0[0] <= read0;
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < SRAM_READ_LATENCY; stage++)
      chan_pipe_valid[stage] <= 1'b0;
    end
  end

  assign vnu_chan.valid = chan_pipe_valid[SRAM_READ_LATENCY-1];
  assign vnu_chan.group = chan_pipe_group[SRAM_READ_LATENCY-1];
  assign vnu_chan.llr = chan_pipe_llr[SRAM_READ_LATENCY-1];
  assign vnu_chan.read0 = chan_pipe_read0[SRAM_READ_LATENCY-1];
  assign vnu_chan.meta = '0;
  assign vnu_chan.parity = '0;

  // Every parity bit is right, so the bundle unit must never report an error
  always @(posedge clk) begin
    if (rst_n) begin
      checks++;
      if (acc_parity.valid || bit_parity.valid) begin
        fail($sformatf(
             "parity error reported, accumulator %0b bit phase %0b store %0d",
             acc_parity.valid,
             bit_parity.valid,
             bit_parity.valid ? bit_parity.store : acc_parity.store
             ));
      end
    end
  end

  // New LLRs and hard decision words against the model
  always @(posedge clk) begin
    if (rst_n && vnu_llr.valid) begin
      job_t job;
      int unsigned base;
      job  = jobs[bit_job];
      base = llr_base[bit_phase];
      bit_groups_back++;
      checks++;
      if (vnu_llr.group.step != STEP_INDEX_WIDTH'(bit_words) ||
          vnu_llr.group.first != (bit_words == 0) ||
          vnu_llr.group.last != (bit_words + 1 == code_steps(
              job.code
          )) || vnu_llr.group.context_id != CONTEXT_WIDTH'(job.context_id)) begin
        fail($sformatf(
             "%s: group %0d returned as step %0d of context %0d",
             job.name,
             bit_words,
             vnu_llr.group.step,
             vnu_llr.group.context_id
             ));
      end
      checks++;
      if (vnu_llr.meta.job != JOB_INDEX_WIDTH'(job.job) ||
          vnu_llr.meta.attempt != ATTEMPT_WIDTH'(job.attempt) || vnu_llr.meta.code != job.code ||
          vnu_llr.meta.shortening != POS_WIDTH'(job.shortening) ||
          vnu_llr.group.job != JOB_INDEX_WIDTH'(job.job) ||
          vnu_llr.group.attempt != ATTEMPT_WIDTH'(job.attempt) ||
          soft_words.meta != vnu_llr.meta) begin
        fail($sformatf("%s: step %0d job fields", job.name, bit_words));
      end
      checks++;
      if (!soft_words.valid || soft_words.first != vnu_llr.group.first ||
          soft_words.last != vnu_llr.group.last || soft_words.raw != soft_words.data) begin
        fail($sformatf("%s: step %0d word framing", job.name, bit_words));
      end
      for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
        logic hard;
        hard = soft_words.data[LANE_COUNT-1-lane];
        checks++;
        if (vnu_llr.parity[lane] != ^vnu_llr.llr[lane]) begin
          fail($sformatf(
               "%s: lane %0d parity %0b with LLR %0d",
               job.name,
               lane,
               vnu_llr.parity[lane],
               signed'(vnu_llr.llr[lane])
               ));
        end
        if (vnu_llr.group.lane_valid[lane]) begin
          int unsigned position;
          int expected;
          position = vnu_llr.group.group_base + lane;
          expected = llr_data[base+position];
          checks++;
          if (signed'(vnu_llr.llr[lane]) != expected || vnu_llr.hard[lane] != (expected < 0) ||
              hard != (expected < 0)) begin
            fail($sformatf(
                 "%s: position %0d llr %0d hard %0b word bit %0b, expected %0d",
                 job.name,
                 position,
                 signed'(vnu_llr.llr[lane]),
                 vnu_llr.hard[lane],
                 hard,
                 expected
                 ));
          end
        end else begin
          checks++;
          if (hard) fail($sformatf("%s: masked lane %0d set in its word", job.name, lane));
        end
      end
      checks++;
      if (soft_words.count != (vnu_llr.group.last ? BIT_COUNT_WIDTH'(phase_count[bit_phase]) : '0)) begin
        fail($sformatf(
             "%s: step %0d count %0d, expected %0d",
             job.name,
             bit_words,
             soft_words.count,
             vnu_llr.group.last ? phase_count[bit_phase] : 0
             ));
      end
      bit_words++;
    end
  end

  // Scheduler
  task automatic idle_phase();
    phase.start          = 1'b0;
    phase.line_active    = 1'b0;
    phase.line_context   = '0;
    phase.line_job       = '0;
    phase.line_attempt   = '0;
    phase.line_first     = 1'b0;
    phase.line_code      = CODE_63_45;
    phase.line_tau8      = '0;
    phase.bit_active     = 1'b0;
    phase.bit_context    = '0;
    phase.bit_job        = '0;
    phase.bit_attempt    = '0;
    phase.bit_code       = CODE_63_45;
    phase.bit_shortening = '0;
    phase.bit_tau8       = '0;
    phase.bit_lambda8    = '0;
  endtask

  task automatic load_ring(input int unsigned index);
    job_t job;
    job = jobs[index];
    @(negedge clk);
    for (int unsigned step = 0; step < code_steps(job.code); step++) begin
      load_chan.valid            = 1'b1;
      load_chan.group.context_id = CONTEXT_WIDTH'(job.context_id);
      load_chan.group.job        = JOB_INDEX_WIDTH'(job.job);
      load_chan.group.attempt    = ATTEMPT_WIDTH'(job.attempt);
      load_chan.group.step       = STEP_INDEX_WIDTH'(step);
      load_chan.group.first      = step == 0;
      load_chan.group.last       = step + 1 == code_steps(job.code);
      load_chan.group.group_base = step_base(job.code, STEP_INDEX_WIDTH'(step));
      load_chan.group.lane_valid = step_lanes(STEP_INDEX_WIDTH'(step));
      load_chan.meta.job         = JOB_INDEX_WIDTH'(job.job);
      load_chan.meta.attempt     = ATTEMPT_WIDTH'(job.attempt);
      load_chan.meta.code        = job.code;
      load_chan.meta.shortening  = POS_WIDTH'(job.shortening);
      for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
        int unsigned position;
        position = load_chan.group.group_base + lane;
        load_chan.llr[lane] = CHAN_LLR_WIDTH'($urandom());
        load_chan.read0[lane] = 1'($urandom());
        if (load_chan.group.lane_valid[lane]) begin
          load_chan.llr[lane]   = CHAN_LLR_WIDTH'(chan_data[job.chan_base+position]);
          load_chan.read0[lane] = read0_data[job.chan_base+position];
        end
        load_chan.parity[lane] = ^load_chan.llr[lane];
      end
      @(negedge clk);
    end
    load_chan.valid = 1'b0;
    repeat ($urandom_range(LOAD_GAP_MAX)) @(negedge clk);
  endtask

  // One slot: a line phase, a bit phase or both, on different contexts. The slot ends with done.
  task automatic run_slot(input int line_index, input int unsigned line_at, input bit first,
                          input int bit_index, input int unsigned bit_at,
                          input int unsigned reset_after);
    int unsigned cycles;
    job_t line_job_fields;
    job_t bit_job_fields;
    @(negedge clk);
    line_job         = line_index;
    line_phase       = line_at;
    bit_job          = bit_index;
    bit_phase        = bit_at;
    line_latency     = $urandom_range(MAX_LINE_LATENCY, 1);
    line_groups_back = 0;
    bit_groups_back  = 0;
    bit_words        = 0;
    idle_phase();
    if (line_index >= 0) begin
      line_job_fields    = jobs[line_index];
      phase.line_active  = 1'b1;
      phase.line_context = CONTEXT_WIDTH'(line_job_fields.context_id);
      phase.line_job     = JOB_INDEX_WIDTH'(line_job_fields.job);
      phase.line_attempt = ATTEMPT_WIDTH'(line_job_fields.attempt);
      phase.line_first   = first;
      phase.line_code    = line_job_fields.code;
      phase.line_tau8    = SCALE_WIDTH'(line_job_fields.tau8);
    end
    if (bit_index >= 0) begin
      bit_job_fields       = jobs[bit_index];
      phase.bit_active     = 1'b1;
      phase.bit_context    = CONTEXT_WIDTH'(bit_job_fields.context_id);
      phase.bit_job        = JOB_INDEX_WIDTH'(bit_job_fields.job);
      phase.bit_attempt    = ATTEMPT_WIDTH'(bit_job_fields.attempt);
      phase.bit_code       = bit_job_fields.code;
      phase.bit_shortening = POS_WIDTH'(bit_job_fields.shortening);
      phase.bit_tau8       = SCALE_WIDTH'(bit_job_fields.tau8);
      phase.bit_lambda8    = SCALE_WIDTH'(bit_job_fields.lambda8);
    end
    phase.start = 1'b1;
    @(negedge clk);
    phase.start = 1'b0;
    cycles = 0;
    while (!phase.done) begin
      @(negedge clk);
      cycles++;
      if (reset_after != 0 && line_groups_back == reset_after) return;
      if (cycles > SLOT_WATCHDOG) $fatal(1, "slot did not finish in %0d cycles", SLOT_WATCHDOG);
    end
    if (line_index >= 0) begin
      checks++;
      if (line_groups_back != code_steps(line_job_fields.code)) begin
        fail($sformatf("%s: %0d line groups", line_job_fields.name, line_groups_back));
      end
    end
    if (bit_index >= 0) begin
      checks++;
      if (bit_groups_back != code_steps(bit_job_fields.code)) begin
        fail($sformatf("%s: %0d bit groups", bit_job_fields.name, bit_groups_back));
      end
    end
  endtask

  task automatic reset_design();
    @(negedge clk);
    rst_n = 1'b0;
    idle_phase();
    load_chan.valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Every job loads if it must, then alternates line and bit phases. A slot pairs the line phase
  // of one context with the bit phase of the other whenever both are ready.
  task automatic run_jobs(input int unsigned job_list[$]);
    int unsigned queue     [CONTEXT_COUNT] [$];
    int          current   [CONTEXT_COUNT];
    int unsigned next_phase[CONTEXT_COUNT];
    bit          bit_next  [CONTEXT_COUNT];
    foreach (job_list[i]) queue[jobs[job_list[i]].context_id].push_back(job_list[i]);
    for (int ctx = 0; ctx < CONTEXT_COUNT; ctx++) current[ctx] = -1;
    forever begin
      int line_ctx;
      int bit_ctx;
      for (int ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin
        if (current[ctx] < 0 && queue[ctx].size() > 0) begin
          current[ctx] = queue[ctx].pop_front();
          next_phase[ctx] = 0;
          bit_next[ctx] = 1'b0;
          if (jobs[current[ctx]].load) load_ring(current[ctx]);
        end
      end
      line_ctx = -1;
      bit_ctx  = -1;
      for (int ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin
        if (current[ctx] >= 0 && bit_next[ctx] && bit_ctx < 0) bit_ctx = ctx;
      end
      for (int ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin
        if (current[ctx] >= 0 && !bit_next[ctx] && line_ctx < 0) line_ctx = ctx;
      end
      if (line_ctx < 0 && bit_ctx < 0) break;
      run_slot(line_ctx < 0 ? -1 : current[line_ctx],
               line_ctx < 0 ? 0 : jobs[current[line_ctx]].phase_base + next_phase[line_ctx],
               line_ctx >= 0 && next_phase[line_ctx] == 0 && jobs[current[line_ctx]].load,
               bit_ctx < 0 ? -1 : current[bit_ctx],
               bit_ctx < 0 ? 0 : jobs[current[bit_ctx]].phase_base + next_phase[bit_ctx], 0);
      if (line_ctx >= 0) bit_next[line_ctx] = 1'b1;
      if (bit_ctx >= 0) begin
        bit_next[bit_ctx] = 1'b0;
        next_phase[bit_ctx]++;
        if (next_phase[bit_ctx] == jobs[current[bit_ctx]].phases) current[bit_ctx] = -1;
      end
      repeat ($urandom_range(LOAD_GAP_MAX)) @(negedge clk);
    end
  endtask

  initial begin
    string path;
    int unsigned all_jobs[$];
    int unsigned again[$];
    checks = 0;
    errors = 0;
    line_job = 0;
    line_phase = 0;
    line_latency = 1;
    bit_job = 0;
    bit_phase = 0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file");
    read_vectors(path);
    idle_phase();
    load_chan.valid = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    foreach (jobs[i]) all_jobs.push_back(i);
    run_jobs(all_jobs);

    // Reset while a line phase is half back and a bit phase is running, then run both jobs again
    foreach (jobs[i]) begin
      if (jobs[i].load && jobs[i].code == CODE_1023_813 && again.size() < CONTEXT_COUNT &&
          (again.size() == 0 || jobs[again[0]].context_id != jobs[i].context_id)) begin
        again.push_back(i);
      end
    end
    if (again.size() != CONTEXT_COUNT)
      $fatal(1, "vectors hold no loaded (1023,813) job per context");
    load_ring(again[0]);
    run_slot(again[0], jobs[again[0]].phase_base, 1'b1, -1, 0, 0);
    load_ring(again[1]);
    run_slot(again[1], jobs[again[1]].phase_base, 1'b1, again[0], jobs[again[0]].phase_base,
             RESET_AFTER_GROUPS);
    checks++;
    if (phase.done || bit_groups_back == 0 || bit_groups_back >= code_steps(CODE_1023_813)) begin
      fail($sformatf("reset came outside the slot, %0d bit groups back", bit_groups_back));
    end
    reset_design();
    // The second run stands in for a restart, under the next attempt number
    foreach (again[i]) jobs[again[i]].attempt = (jobs[again[i]].attempt + 1) % (1 << ATTEMPT_WIDTH);
    run_jobs(again);

    $display("vnu_tb: %0d jobs, %0d checks, %0d errors", jobs.size() + again.size(), checks,
             errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED vnu checks=%0d", checks);
    else $error("TEST FAILED vnu: %0d errors", errors);
    $finish;
  end

endmodule

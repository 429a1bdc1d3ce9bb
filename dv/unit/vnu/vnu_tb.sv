// Bundle accumulator and bit update behind the ring taps, against the reference model
module vnu_tb;
  import acf_pkg::*;
  import acf_code_tables_pkg::*;

  localparam int unsigned MAX_JOBS = 128;
  localparam int unsigned RUN_WATCHDOG = 100_000;
  localparam int unsigned LOAD_GAP_MAX = 3;
  localparam int unsigned LOAD_SETTLE = 2;
  localparam int unsigned RESET_AFTER_GROUPS = 20;

  typedef enum logic {
    UNIT_LINE = 1'b0,
    UNIT_BIT  = 1'b1
  } unit_e;

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  acf_phase_if line_phase ();
  acf_phase_if bit_phase ();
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
      .line_phase   (line_phase.ring),
      .bit_phase    (bit_phase.ring),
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

  always @(posedge clk) cycle <= cycle + 1;

  // Vectors: job headers, then flat value lists indexed by each job's or phase's base
  typedef struct {
    string       name;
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
  int unsigned phase_up     [$];
  int          taps_data    [$];
  line_msg_t   msgs_data    [$];
  int          llr_data     [$];

  `include "vnu_tb_checks.svh"

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic int unsigned base_point(code_e code, int unsigned k);
    case (code)
      CODE_63_45:   return BASE_LINE_63[k];
      CODE_255_191: return BASE_LINE_255[k];
      default:      return BASE_LINE_1023[k];
    endcase
  endfunction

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
          "%s %d %d %d %d %d %d",
          job.name,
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
        expect_word(file, "up");
        void'($fscanf(file, "%d", value));
        phase_up.push_back(value);
      end
      jobs.push_back(job);
    end
    $fclose(file);
    if (jobs.size() > MAX_JOBS) $fatal(1, "vectors hold more than %0d jobs", MAX_JOBS);
  endtask

  // Scheduler state. Jobs bind the lowest free context in their order, a loaded job at its first
  // line phase from the shared channel ring, and take a job index when they load or bind.
  int     run_jobs_list    [            $];
  int     run_position     [     MAX_JOBS];
  int     job_index        [     MAX_JOBS];
  bit     job_indexed      [     MAX_JOBS];
  bit     job_loaded       [     MAX_JOBS];
  int     job_next_line    [     MAX_JOBS];
  int     job_next_bit     [     MAX_JOBS];
  int     next_bind;
  int     jobs_finished;
  int     context_job      [CONTEXT_COUNT];
  bit     context_busy     [CONTEXT_COUNT];
  bit     context_line_next[CONTEXT_COUNT];
  bit     index_used       [ FLIGHT_COUNT];
  bit     chan_ring_busy;
  longint loaded_from      [     MAX_JOBS];

  // Phases of each stream, in start order
  typedef struct {
    int job;
    int phase;
    int context_id;
    unit_e unit;
  } entry_t;
  entry_t          line_running     [CONTEXT_COUNT];
  entry_t          bit_running      [CONTEXT_COUNT];
  entry_t          line_tap_queue   [            $];
  entry_t          answer_queue     [            $];
  entry_t          line_msg_queue   [            $];
  entry_t          chan_queue       [            $];
  entry_t          llr_queue        [            $];
  int              line_tap_step;
  int              answer_step;
  int              line_msg_step;
  int              chan_step;
  int              llr_step;
  int              line_groups_back;
  int              back_to_back     [            2];
  int              last_context     [            2];
  longint unsigned last_end         [            2];
  logic            line_valid_seen;
  logic            bit_valid_seen;

  function automatic int steps_of(code_e code);
    return int'(code_steps(code));
  endfunction

  function automatic group_t group_of(input entry_t entry, input int step, input bit load);
    job_t   job = jobs[entry.job];
    group_t group;
    group = '0;
    group.job = JOB_INDEX_WIDTH'(job_index[entry.job]);
    group.attempt = ATTEMPT_WIDTH'(job.attempt);
    group.code = job.code;
    group.shortening = POS_WIDTH'(job.shortening);
    if (!load) begin
      group.context_id = CONTEXT_WIDTH'(entry.context_id);
      group.from_channel = entry.unit == UNIT_LINE && entry.phase == 0 && job.load;
      group.algorithm = ALGORITHM_MINSUM;
      group.tau8 = SCALE_WIDTH'(job.tau8);
      group.lambda8 = SCALE_WIDTH'(job.lambda8);
    end
    return with_step(group, job.code, step);
  endfunction

  function automatic int free_index();
    for (int slot = 0; slot < int'(FLIGHT_COUNT); slot++) begin
      if (!index_used[slot]) return slot;
    end
    return -1;
  endfunction

  // Line unit: answers every issued line group after line_latency cycles with the model's
  // messages. The latency changes only while no group is in its pipe. The unit keeps its own
  // queue of phases, because the tap check pops its queue on the same clock edge, and which of
  // the two blocks runs first is up to the simulator.
  int unsigned                  line_latency;
  logic                         line_pipe_valid[MAX_LINE_LATENCY];
  group_t                       line_pipe_group[MAX_LINE_LATENCY];
  line_msg_t   [LANE_COUNT-1:0] line_pipe_msg  [MAX_LINE_LATENCY];

  always @(posedge clk) begin
    line_msg_t [LANE_COUNT-1:0] answer;
    bit empty;
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      int unsigned position;
      answer[lane] = line_msg_t'($urandom());
      // The position goes through a variable because Verilator 5.052 drops the mask of a struct
      // field or part-select that is summed inside a queue index, and reads past the queue's end.
      position = line_taps.group.group_base + lane;
      if (line_taps.valid && line_taps.group.lane_valid[lane] && answer_queue.size() != 0) begin
        answer[lane] = msgs_data[msgs_base[jobs[answer_queue[0].job].phase_base+
            answer_queue[0].phase]+position];
      end
    end
    if (rst_n && line_taps.valid && answer_queue.size() != 0) begin
      if (answer_step + 1 == steps_of(jobs[answer_queue[0].job].code)) begin
        void'(answer_queue.pop_front());
        answer_step = 0;
      end else begin
        answer_step++;
      end
    end
    empty = !line_taps.valid;
    for (int unsigned stage = 0; stage < MAX_LINE_LATENCY; stage++) begin
      if (line_pipe_valid[stage]) empty = 1'b0;
    end
    for (int unsigned stage = MAX_LINE_LATENCY - 1; stage > 0; stage--) begin
      line_pipe_valid[stage] <= line_pipe_valid[stage-1] && stage < line_latency;
      line_pipe_group[stage] <= line_pipe_group[stage-1];
      line_pipe_msg[stage]   <= line_pipe_msg[stage-1];
    end
    line_pipe_valid[0] <= rst_n && line_taps.valid;
    line_pipe_group[0] <= line_taps.group;
    line_pipe_msg[0]   <= answer;
    if (empty && $urandom_range(15) == 0) line_latency = $urandom_range(MAX_LINE_LATENCY, 1);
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

  // Line taps, known when the job's channel ring was loaded, and the line groups that return
  always @(posedge clk) begin
    if (rst_n && line_taps.valid) begin
      if (line_tap_queue.size() == 0) begin
        fail("line group outside a line phase");
      end else begin
        entry_t entry;
        job_t job;
        int unsigned n;
        int unsigned phase;
        entry = line_tap_queue[0];
        job = jobs[entry.job];
        n = code_n(job.code);
        phase = job.phase_base + entry.phase;
        note(line_taps.group == group_of(entry, line_tap_step, 1'b0), $sformatf(
             "%s: line group %0d is %p", job.name, line_tap_step, line_taps.group));
        for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
          if (phase_checked[phase] && line_taps.group.lane_valid[lane]) begin
            for (int unsigned k = 0; k < code_q(job.code); k++) begin
              int unsigned point;
              int expected;
              point = (line_taps.group.group_base + lane + base_point(job.code, k)) % n;
              expected = taps_data[taps_base[phase]+point];
              note(line_taps.parity[lane][k] == ^line_taps.taps[lane][k], $sformatf(
                   "%s: line tap of point %0d has parity %0b with %0d",
                   job.name,
                   point,
                   line_taps.parity[lane][k],
                   signed'(line_taps.taps[lane][k])
                   ));
              note(signed'(line_taps.taps[lane][k]) == expected, $sformatf(
                   "%s: line tap of point %0d is %0d, expected %0d",
                   job.name,
                   point,
                   signed'(line_taps.taps[lane][k]),
                   expected
                   ));
            end
          end
        end
        if (line_tap_step + 1 == steps_of(job.code)) begin
          void'(line_tap_queue.pop_front());
          line_tap_step = 0;
        end else begin
          line_tap_step++;
        end
      end
    end
    if (rst_n && line_msg.valid) begin
      if (line_msg_queue.size() == 0) begin
        fail("line message outside a line phase");
      end else begin
        entry_t entry;
        entry = line_msg_queue[0];
        line_groups_back++;
        if (line_msg_step + 1 == steps_of(jobs[entry.job].code)) begin
          void'(line_msg_queue.pop_front());
          line_msg_step = 0;
        end else begin
          line_msg_step++;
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
    llr   = {$urandom, $urandom, $urandom};
    read0 = LANE_COUNT'($urandom);
    if (rst_n && chan_rd_en) begin
      if (chan_queue.size() == 0) begin
        fail("channel LLR read outside a bit phase");
      end else begin
        entry_t entry;
        job_t   job;
        entry = chan_queue[0];
        job   = jobs[entry.job];
        note(
            chan_rd_addr == {JOB_INDEX_WIDTH'(job_index[entry.job]), STEP_INDEX_WIDTH'(chan_step)}
             && chan_rd_group == group_of(
            entry, chan_step, 1'b0), $sformatf(
            "%s: channel read address %0h group %p for step %0d",
            job.name,
            chan_rd_addr,
            chan_rd_group,
            chan_step
            ));
        for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
          int unsigned position;
          position = chan_rd_group.group_base + lane;
          if (chan_rd_group.lane_valid[lane]) begin
            llr[lane]   = CHAN_LLR_WIDTH'(chan_data[job.chan_base+position]);
            read0[lane] = read0_data[job.chan_base+position];
          end
        end
        if (chan_step + 1 == steps_of(job.code)) begin
          void'(chan_queue.pop_front());
          chan_step = 0;
        end else begin
          chan_step++;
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
      if (llr_queue.size() == 0) begin
        fail("LLR group outside a bit phase");
      end else begin
        entry_t entry;
        job_t job;
        int unsigned base;
        int unsigned phase;
        entry = llr_queue[0];
        job   = jobs[entry.job];
        phase = job.phase_base + entry.phase;
        base  = llr_base[phase];
        note(vnu_llr.group == group_of(entry, llr_step, 1'b0), $sformatf(
             "%s: group %0d returned as %p", job.name, llr_step, vnu_llr.group));
        note(
            vnu_llr.meta.job == JOB_INDEX_WIDTH'(job_index[entry.job]) &&
             vnu_llr.meta.attempt == ATTEMPT_WIDTH'(job.attempt) && vnu_llr.meta.code == job.code &&
             vnu_llr.meta.shortening == POS_WIDTH'(job.shortening) &&
             soft_words.meta == vnu_llr.meta,
            $sformatf("%s: step %0d job fields", job.name, llr_step));
        note(
            soft_words.valid && soft_words.first == vnu_llr.group.first &&
             soft_words.last == vnu_llr.group.last && soft_words.raw == soft_words.data,
            $sformatf("%s: step %0d word framing", job.name, llr_step));
        check_lanes(job.name, vnu_llr.group, vnu_llr.llr, vnu_llr.hard, vnu_llr.parity,
                    soft_words.data, llr_data, base, 1'b0);
        note(soft_words.count == (vnu_llr.group.last ? BIT_COUNT_WIDTH'(phase_count[phase]) : '0),
             $sformatf(
             "%s: step %0d count %0d, expected %0d",
             job.name,
             llr_step,
             soft_words.count,
             vnu_llr.group.last ? phase_count[phase] : 0
             ));
        note(soft_words.up == (vnu_llr.group.last ? BIT_COUNT_WIDTH'(phase_up[phase]) : '0),
             $sformatf(
             "%s: step %0d up %0d, expected %0d",
             job.name,
             llr_step,
             soft_words.up,
             vnu_llr.group.last ? phase_up[phase] : 0
             ));
        if (llr_step + 1 == steps_of(job.code)) begin
          void'(llr_queue.pop_front());
          llr_step = 0;
        end else begin
          llr_step++;
        end
      end
    end
  end

  // Phases with no idle cycle between their groups, counted per unit where the context changes
  always @(posedge clk) begin
    if (rst_n && line_taps.valid && line_taps.group.first && line_valid_seen) begin
      back_to_back[UNIT_LINE] += int'(line_taps.group.context_id) != last_context[UNIT_LINE];
    end
    if (rst_n && bit_taps.valid && bit_taps.group.first && bit_valid_seen) begin
      back_to_back[UNIT_BIT] += int'(bit_taps.group.context_id) != last_context[UNIT_BIT];
    end
    line_valid_seen <= rst_n && line_taps.valid;
    bit_valid_seen  <= rst_n && bit_taps.valid;
    if (line_taps.valid) last_context[UNIT_LINE] = line_taps.group.context_id;
    if (bit_taps.valid) last_context[UNIT_BIT] = bit_taps.group.context_id;
  end

  // Phase fields carry noise outside the start cycle
  function automatic void scramble();
    line_phase.start <= 1'b0;
    line_phase.context_id <= CONTEXT_WIDTH'($urandom);
    line_phase.job <= JOB_INDEX_WIDTH'($urandom);
    line_phase.attempt <= ATTEMPT_WIDTH'($urandom);
    line_phase.from_channel <= 1'($urandom);
    line_phase.code <= code_e'($urandom_range(2));
    line_phase.shortening <= POS_WIDTH'($urandom);
    line_phase.algorithm <= algorithm_e'($urandom_range(1));
    line_phase.tau8 <= SCALE_WIDTH'($urandom);
    line_phase.lambda8 <= SCALE_WIDTH'($urandom);
    bit_phase.start <= 1'b0;
    bit_phase.context_id <= CONTEXT_WIDTH'($urandom);
    bit_phase.job <= JOB_INDEX_WIDTH'($urandom);
    bit_phase.attempt <= ATTEMPT_WIDTH'($urandom);
    bit_phase.from_channel <= 1'($urandom);
    bit_phase.code <= code_e'($urandom_range(2));
    bit_phase.shortening <= POS_WIDTH'($urandom);
    bit_phase.algorithm <= algorithm_e'($urandom_range(1));
    bit_phase.tau8 <= SCALE_WIDTH'($urandom);
    bit_phase.lambda8 <= SCALE_WIDTH'($urandom);
  endfunction

  // Launchers, one decision a cycle each. A unit takes a start when nothing issues, in the cycle
  // of its last group, or, every other time, at the group before that, so that phases follow each
  // other both with no idle cycle and with one. The oldest job that is ready wins.
  function automatic int line_candidate(output int context_id);
    int job = -1;
    int free_context = -1;
    context_id = -1;
    for (int ctx = int'(CONTEXT_COUNT) - 1; ctx >= 0; ctx--) begin
      if (context_job[ctx] < 0) free_context = ctx;
    end
    for (int ctx = 0; ctx < int'(CONTEXT_COUNT); ctx++) begin
      int candidate = context_job[ctx];
      if (candidate >= 0 && !context_busy[ctx] && context_line_next[ctx] &&
          job_next_line[candidate] < int'(jobs[candidate].phases) &&
          (job < 0 || run_position[candidate] < run_position[job])) begin
        job = candidate;
        context_id = ctx;
      end
    end
    if (next_bind < run_jobs_list.size() && free_context >= 0 && job < 0) begin
      int candidate = run_jobs_list[next_bind];
      if (jobs[candidate].load ? job_loaded[candidate] && cycle >= loaded_from[candidate] :
          free_index() >= 0) begin
        job = candidate;
        context_id = free_context;
      end
    end
    return job;
  endfunction

  function automatic int bit_candidate(output int context_id);
    int job = -1;
    context_id = -1;
    for (int ctx = 0; ctx < int'(CONTEXT_COUNT); ctx++) begin
      int candidate = context_job[ctx];
      if (candidate >= 0 && !context_busy[ctx] && !context_line_next[ctx] &&
          job_next_bit[candidate] < int'(jobs[candidate].phases) &&
          (job < 0 || run_position[candidate] < run_position[job])) begin
        job = candidate;
        context_id = ctx;
      end
    end
    return job;
  endfunction

  function automatic void start_phase(input unit_e unit, input int job, input int context_id);
    job_t   fields = jobs[job];
    entry_t entry;
    entry.job = job;
    entry.context_id = context_id;
    entry.unit = unit;
    if (unit == UNIT_LINE) begin
      entry.phase = job_next_line[job];
      if (entry.phase == 0) begin
        context_job[context_id] = job;
        next_bind++;
        if (!job_indexed[job]) begin
          job_index[job] = free_index();
          job_indexed[job] = 1'b1;
          index_used[job_index[job]] = 1'b1;
        end
      end
      line_tap_queue.push_back(entry);
      answer_queue.push_back(entry);
      line_msg_queue.push_back(entry);
      line_running[context_id] = entry;
      line_phase.start <= 1'b1;
      line_phase.context_id <= CONTEXT_WIDTH'(context_id);
      line_phase.job <= JOB_INDEX_WIDTH'(job_index[job]);
      line_phase.attempt <= ATTEMPT_WIDTH'(fields.attempt);
      line_phase.from_channel <= entry.phase == 0 && fields.load;
      line_phase.code <= fields.code;
      line_phase.shortening <= POS_WIDTH'(fields.shortening);
      line_phase.algorithm <= ALGORITHM_MINSUM;
      line_phase.tau8 <= SCALE_WIDTH'(fields.tau8);
      line_phase.lambda8 <= SCALE_WIDTH'(fields.lambda8);
    end else begin
      entry.phase = job_next_bit[job];
      chan_queue.push_back(entry);
      llr_queue.push_back(entry);
      bit_running[context_id] = entry;
      bit_phase.start <= 1'b1;
      bit_phase.context_id <= CONTEXT_WIDTH'(context_id);
      bit_phase.job <= JOB_INDEX_WIDTH'(job_index[job]);
      bit_phase.attempt <= ATTEMPT_WIDTH'(fields.attempt);
      bit_phase.from_channel <= 1'b0;
      bit_phase.code <= fields.code;
      bit_phase.shortening <= POS_WIDTH'(fields.shortening);
      bit_phase.algorithm <= ALGORITHM_MINSUM;
      bit_phase.tau8 <= SCALE_WIDTH'(fields.tau8);
      bit_phase.lambda8 <= SCALE_WIDTH'(fields.lambda8);
    end
    context_busy[context_id] = 1'b1;
  endfunction

  function automatic void phase_done(input unit_e unit, input int context_id);
    int job = context_job[context_id];
    entry_t entry = unit == UNIT_LINE ? line_running[context_id] : bit_running[context_id];
    if (job < 0 || !context_busy[context_id] || entry.job != job || entry.unit != unit) begin
      fail($sformatf(
           "%s done on context %0d with no such phase",
           unit == UNIT_LINE ? "line" : "bit",
           context_id
           ));
      return;
    end
    context_busy[context_id] = 1'b0;
    if (unit == UNIT_LINE) begin
      foreach (line_msg_queue[index]) begin
        note(line_msg_queue[index].job != job || line_msg_queue[index].phase != entry.phase,
             $sformatf("line done on context %0d before its last group", context_id));
      end
      if (entry.phase == 0 && jobs[job].load) chan_ring_busy = 1'b0;
      job_next_line[job]++;
      context_line_next[context_id] = 1'b0;
    end else begin
      foreach (llr_queue[index]) begin
        note(llr_queue[index].job != job || llr_queue[index].phase != entry.phase, $sformatf(
             "bit done on context %0d before its last group", context_id));
      end
      job_next_bit[job]++;
      context_line_next[context_id] = 1'b1;
      if (job_next_bit[job] == int'(jobs[job].phases)) begin
        context_job[context_id] = -1;
        index_used[job_index[job]] = 1'b0;
        jobs_finished++;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      scramble();
    end else begin
      bit line_can;
      bit bit_can;
      int line_job;
      int bit_job;
      int line_context;
      int bit_context;
      if (line_phase.done) phase_done(UNIT_LINE, int'(line_phase.done_context));
      if (bit_phase.done) phase_done(UNIT_BIT, int'(bit_phase.done_context));
      line_can = !line_phase.start && (line_phase.issue_last || !line_phase.issuing ||
                                       line_phase.issue_next_last && $urandom_range(1) == 1);
      bit_can = !bit_phase.start && (bit_phase.issue_last || !bit_phase.issuing ||
                                     bit_phase.issue_next_last && $urandom_range(1) == 1);
      line_job = line_candidate(line_context);
      bit_job = bit_candidate(bit_context);
      scramble();
      if (line_can && line_job >= 0) start_phase(UNIT_LINE, line_job, line_context);
      if (bit_can && bit_job >= 0) start_phase(UNIT_BIT, bit_job, bit_context);
    end
  end

  // Loader: the jobs that load go into the shared channel ring in their order, each once the
  // ring is free again and a job index is
  task automatic load_ring(input int job_number);
    job_t   job;
    entry_t none;
    job = jobs[job_number];
    none.job = job_number;
    for (int unsigned step = 0; step < code_steps(job.code); step++) begin
      load_chan.valid = 1'b1;
      load_chan.group = group_of(none, step, 1'b1);
      load_chan.meta.job = JOB_INDEX_WIDTH'(job_index[job_number]);
      load_chan.meta.attempt = ATTEMPT_WIDTH'(job.attempt);
      load_chan.meta.code = job.code;
      load_chan.meta.shortening = POS_WIDTH'(job.shortening);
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
      if ($urandom_range(7) == 0) begin
        load_chan.valid = 1'b0;
        repeat ($urandom_range(LOAD_GAP_MAX, 1)) @(negedge clk);
      end
    end
    load_chan.valid = 1'b0;
  endtask

  task automatic run_loads();
    foreach (run_jobs_list[position]) begin
      int job = run_jobs_list[position];
      if (jobs[job].load) begin
        do @(negedge clk); while (chan_ring_busy || free_index() < 0);
        chan_ring_busy = 1'b1;
        job_index[job] = free_index();
        job_indexed[job] = 1'b1;
        index_used[job_index[job]] = 1'b1;
        repeat ($urandom_range(LOAD_GAP_MAX)) @(negedge clk);
        load_ring(job);
        loaded_from[job] = cycle + LOAD_SETTLE;
        job_loaded[job]  = 1'b1;
      end
    end
  endtask

  task automatic clear_state();
    entry_t none;
    none.job = -1;
    for (int ctx = 0; ctx < int'(CONTEXT_COUNT); ctx++) begin
      context_job[ctx] = -1;
      context_busy[ctx] = 1'b0;
      context_line_next[ctx] = 1'b1;
      line_running[ctx] = none;
      bit_running[ctx] = none;
    end
    for (int slot = 0; slot < int'(FLIGHT_COUNT); slot++) index_used[slot] = 1'b0;
    for (int job = 0; job < int'(MAX_JOBS); job++) begin
      job_indexed[job] = 1'b0;
      job_loaded[job] = 1'b0;
      job_next_line[job] = 0;
      job_next_bit[job] = 0;
      loaded_from[job] = 0;
    end
    line_tap_queue.delete();
    answer_queue.delete();
    line_msg_queue.delete();
    chan_queue.delete();
    llr_queue.delete();
    line_tap_step = 0;
    answer_step = 0;
    line_msg_step = 0;
    chan_step = 0;
    llr_step = 0;
    next_bind = 0;
    jobs_finished = 0;
    chan_ring_busy = 1'b0;
    load_chan.valid = 1'b0;
  endtask

  // Runs the listed jobs to the end, or until a bit phase runs while reset_after line groups of
  // a later phase have come back, when it leaves the design in reset
  task automatic run_jobs(input int unsigned job_list[$], input int unsigned reset_after,
                          output bit was_reset);
    longint unsigned started;
    clear_state();
    run_jobs_list.delete();
    foreach (job_list[position]) begin
      run_jobs_list.push_back(job_list[position]);
      run_position[job_list[position]] = position;
    end
    started   = cycle;
    was_reset = 1'b0;
    fork
      run_loads();
    join_none
    while (jobs_finished < job_list.size()) begin
      @(negedge clk);
      if (cycle > started + RUN_WATCHDOG) begin
        $fatal(1, "%0d of %0d jobs finished after %0d cycles", jobs_finished, job_list.size(),
               RUN_WATCHDOG);
      end
      if (reset_after != 0 && line_groups_back >= reset_after && llr_queue.size() != 0 &&
          line_msg_queue.size() != 0) begin
        rst_n = 1'b0;
        was_reset = 1'b1;
        break;
      end
    end
    disable fork;
  endtask

  initial begin
    string path;
    int unsigned all_jobs[$];
    int unsigned again[$];
    bit was_reset;
    checks = 0;
    errors = 0;
    line_latency = 1;
    line_groups_back = 0;
    back_to_back[UNIT_LINE] = 0;
    back_to_back[UNIT_BIT] = 0;
    last_context[UNIT_LINE] = 0;
    last_context[UNIT_BIT] = 0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file");
    read_vectors(path);
    clear_state();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    foreach (jobs[i]) all_jobs.push_back(i);
    run_jobs(all_jobs, 0, was_reset);
    note(back_to_back[UNIT_LINE] > 0 && back_to_back[UNIT_BIT] > 0, $sformatf(
         "%0d line and %0d bit phases followed a phase of another context with no idle cycle",
         back_to_back[UNIT_LINE],
         back_to_back[UNIT_BIT]
         ));
    $display("vnu_tb: %0d line and %0d bit phases right behind one of another context",
             back_to_back[UNIT_LINE], back_to_back[UNIT_BIT]);

    // Reset while a line phase is half back and a bit phase is running, then run both jobs again
    foreach (jobs[i]) begin
      if (jobs[i].load && jobs[i].code == CODE_1023_813 && jobs[i].phases > 1 && again.size() < 2) begin
        again.push_back(i);
      end
    end
    if (again.size() != 2) $fatal(1, "vectors hold no two loaded (1023,813) jobs");
    repeat (4) @(negedge clk);
    line_groups_back = -int'(code_steps(CODE_1023_813));
    run_jobs(again, RESET_AFTER_GROUPS, was_reset);
    note(was_reset, "no cycle with a line phase half back and a bit phase running");
    repeat (3) @(negedge clk);
    clear_state();
    rst_n = 1'b1;
    // The second run stands in for a restart, under the next attempt number
    foreach (again[i]) jobs[again[i]].attempt = (jobs[again[i]].attempt + 1) % (1 << ATTEMPT_WIDTH);
    run_jobs(again, 0, was_reset);
    repeat (2 * MAX_VNU_LATENCY) @(negedge clk);

    $display("vnu_tb: %0d jobs, %0d checks, %0d errors", jobs.size() + again.size(), checks,
             errors);
    report("vnu");
    $finish;
  end

endmodule

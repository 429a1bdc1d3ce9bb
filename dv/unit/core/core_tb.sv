// Iterative core testbench: rings, line unit, bundle unit and bit update, checked group by group

module core_tb;
  import acf_pkg::*;

  localparam int unsigned MAX_JOBS = 32;
  localparam int unsigned LINE_FIELDS = 6;
  localparam int unsigned FIELD_OWN = 0;
  localparam int unsigned FIELD_SIGN = 1;
  localparam int unsigned FIELD_MIN1 = 2;
  localparam int unsigned FIELD_MIN2 = 3;
  localparam int unsigned FIELD_INDEX = 4;
  localparam int unsigned FIELD_SUPER = 5;
  localparam int unsigned CHAN_MEMORY_WORDS = 1 << CHAN_ADDR_WIDTH;
  localparam int unsigned RUN_WATCHDOG = 200_000;
  localparam int unsigned END_CYCLES = 40;
  localparam int unsigned ERROR_PRINT_LIMIT = 40;
  localparam int unsigned INJECT_EVERY = 5;
  localparam int unsigned LOAD_SETTLE = 2;
  localparam int unsigned HOLD_CYCLES = 24;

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
  acf_word_if #(.WIDTH(LANE_COUNT)) syn_words ();
  acf_inject_if inject ();
  acf_parity_if line_parity ();
  acf_parity_if acc_parity ();
  acf_parity_if bit_parity ();

  logic chan_rd_en;
  logic [CHAN_ADDR_WIDTH-1:0] chan_rd_addr;
  group_t chan_rd_group;

  // Units, wired as in the top level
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

  acf_line u_line (
      .clk   (clk),
      .rst_n (rst_n),
      .taps  (line_taps.lanes),
      .msg   (line_msg.source),
      .parity(line_parity.source)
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
      .syn_words(syn_words.source)
  );

  // Vectors
  int code_n[CODE_COUNT];
  int code_q[CODE_COUNT];
  int code_base[CODE_COUNT][MAX_Q];

  int job_count;
  int job_code[MAX_JOBS];
  int job_shortening[MAX_JOBS];
  int job_tau[MAX_JOBS];
  int job_lambda[MAX_JOBS];
  int job_line_phases[MAX_JOBS];
  int job_bit_phases[MAX_JOBS];
  int job_chan_base[MAX_JOBS];
  int job_llr_in_base[MAX_JOBS];
  int job_lines_base[MAX_JOBS];
  int job_llr_out_base[MAX_JOBS];
  int job_count_base[MAX_JOBS];

  int chan_values[$];
  int read0_values[$];
  int llr_in_values[$];
  int line_values[$];
  int llr_out_values[$];
  int count_values[$];
  int up_values[$];

  // Scheduler state. A job gets a job index when it is loaded into the channel ring and a context
  // at its first line phase, the lowest free one, and gives both back after its last phase.
  int job_index[MAX_JOBS];
  int job_context[MAX_JOBS];
  int job_next_line[MAX_JOBS];
  int job_next_bit[MAX_JOBS];
  bit job_finished[MAX_JOBS];
  int context_job[CONTEXT_COUNT];
  bit context_busy[CONTEXT_COUNT];
  bit context_line_next[CONTEXT_COUNT];
  int context_phase[CONTEXT_COUNT];
  bit index_used[FLIGHT_COUNT];
  int waiting_job;
  longint unsigned waiting_from;
  bit chan_ring_busy;
  int jobs_finished;

  // Phases of each stream, in start order
  typedef struct {
    int job;
    int phase;
    int context_id;
    unit_e unit;
    longint unsigned start;
  } entry_t;
  entry_t line_tap_queue[$];
  entry_t line_msg_queue[$];
  entry_t bit_tap_queue[$];
  entry_t svar_queue[$];
  entry_t chan_queue[$];
  entry_t llr_queue[$];
  entry_t syn_queue[$];
  int line_tap_step;
  int line_msg_step;
  int bit_tap_step;
  int svar_step;
  int chan_step;
  int llr_step;
  int syn_step;
  entry_t line_running[CONTEXT_COUNT];
  entry_t bit_running[CONTEXT_COUNT];

  // Parity reports that the bench's own injections call for, in order, per stream. An accumulator
  // report is due by PARITY_DRAIN cycles after its phase's done, a bit report before it.
  typedef struct {
    int job;
    int context_id;
    longint unsigned deadline;
  } report_t;
  report_t acc_due[$];
  report_t bit_due[$];
  int line_starts;
  int bit_starts;
  int acc_injections;
  int bit_injections;
  int acc_context_injections[CONTEXT_COUNT];
  int bit_context_injections[CONTEXT_COUNT];

  // Phase lengths per unit and code. The launcher decides at the group before the last, so a
  // phase ready then starts with the last group and gives a start-to-start gap of S. A phase that
  // gets ready only with the last group starts a cycle later and gives S + 1. Start to done is
  // kept as well.
  longint unsigned last_start[2];
  int last_code[2];
  int last_context[2];
  bit last_ready[2];
  int gap_max[2][CODE_COUNT];
  int gap_count[2][CODE_COUNT];
  int late_count[2][CODE_COUNT];
  int busy_phases[2];
  int all_phases[2];
  int latency_max[2][CODE_COUNT];
  int back_to_back_context[2];

  // Results
  longint unsigned checks;
  int unsigned errors;

  // Channel LLR memory, filled as the loader streams
  logic [LANE_COUNT-1:0][CHAN_LLR_WIDTH-1:0] chan_memory_llr[CHAN_MEMORY_WORDS];
  logic [LANE_COUNT-1:0] chan_memory_read0[CHAN_MEMORY_WORDS];

  function automatic void fail(input string message);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(input bit ok, input string message);
    checks++;
    if (!ok) fail(message);
  endfunction

  // Geometry of the groups
  function automatic int steps_of(input int code);
    return (code_n[code] + 1) / LANE_COUNT;
  endfunction

  function automatic int group_base_of(input int code, input int step);
    return code_n[code] - int'(PARTIAL_LANES) - int'(LANE_COUNT) * step;
  endfunction

  function automatic logic [ATTEMPT_WIDTH-1:0] attempt_of(input int job);
    return ATTEMPT_WIDTH'(job + 1);
  endfunction

  // A group of a unit's phase carries the phase's fields. Loader groups carry the code and the
  // shortening, and zero in the other phase fields.
  function automatic group_t group_of(input int job, input int step, input entry_t entry,
                                      input bit load);
    int code = job_code[job];
    group_t group;
    group = '0;
    group.job = JOB_INDEX_WIDTH'(job_index[job]);
    group.attempt = attempt_of(job);
    group.code = code_e'(code);
    group.shortening = POS_WIDTH'(job_shortening[job]);
    if (!load) begin
      group.context_id = CONTEXT_WIDTH'(entry.context_id);
      group.from_channel = entry.unit == UNIT_LINE && entry.phase == 0;
      group.algorithm = ALGORITHM_MINSUM;
      group.tau8 = SCALE_WIDTH'(job_tau[job]);
      group.lambda8 = SCALE_WIDTH'(job_lambda[job]);
    end
    group.step = STEP_INDEX_WIDTH'(step);
    group.first = step == 0;
    group.last = step == steps_of(code) - 1;
    group.group_base = POS_WIDTH'(group_base_of(code, step));
    group.lane_valid = step == 0 ? {1'b0, {PARTIAL_LANES{1'b1}}} : '1;
    return group;
  endfunction

  function automatic int wrap(input int code, input int position);
    int n = code_n[code];
    return ((position % n) + n) % n;
  endfunction

  // Model values of one job and phase
  function automatic int llr_in_of(input int job, input int phase_index, input int position);
    return llr_in_values[job_llr_in_base[job]+phase_index*code_n[job_code[job]]+position];
  endfunction

  function automatic int llr_out_of(input int job, input int phase_index, input int position);
    return llr_out_values[job_llr_out_base[job]+phase_index*code_n[job_code[job]]+position];
  endfunction

  function automatic int line_of(input int job, input int phase_index, input int line,
                                 input int field);
    return line_values[job_lines_base[job]+(phase_index*code_n[job_code[job]]+line)*LINE_FIELDS+field];
  endfunction

  function automatic line_msg_t message_of(input int job, input int phase_index, input int line);
    line_msg_t message;
    message.own_sign = line_of(job, phase_index, line, FIELD_OWN) != 0;
    message.own_phi = '0;
    message.sign = line_of(job, phase_index, line, FIELD_SIGN) != 0;
    message.min1 = MSG_MAG_WIDTH'(line_of(job, phase_index, line, FIELD_MIN1));
    message.min2 = MSG_MAG_WIDTH'(line_of(job, phase_index, line, FIELD_MIN2));
    message.min_index = BIT_INDEX_WIDTH'(line_of(job, phase_index, line, FIELD_INDEX));
    return message;
  endfunction

  function automatic string where(input string stream, input entry_t entry, input int step,
                                  input int lane);
    return $sformatf(
        "%s job %0d phase %0d context %0d step %0d lane %0d",
        stream,
        entry.job,
        entry.phase,
        entry.context_id,
        step,
        lane
    );
  endfunction

  // Vector file
  task automatic read_values(input int fd, input int count, ref int values[$]);
    int value;
    for (int index = 0; index < count; index++) begin
      if ($fscanf(fd, "%d", value) != 1) $fatal(1, "short value list in the vector file");
      values.push_back(value);
    end
  endtask

  task automatic load_vectors();
    string path;
    string key;
    int fd;
    int job;
    int fields[7];
    int last_job;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors=<file> given");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    job_count = 0;
    last_job  = -1;
    while ($fscanf(
        fd, "%s", key
    ) == 1) begin
      case (key)
        "code": begin
          int code;
          void'($fscanf(fd, "%d", code));
          void'($fscanf(fd, "%d %d", code_n[code], code_q[code]));
          for (int k = 0; k < code_q[code]; k++) void'($fscanf(fd, "%d", code_base[code][k]));
        end
        "job": begin
          for (int index = 0; index < 7; index++) begin
            if ($fscanf(fd, "%d", fields[index]) != 1) $fatal(1, "short job record");
          end
          job = fields[0];
          if (job != job_count || job >= MAX_JOBS) $fatal(1, "job records out of order");
          job_code[job] = fields[1];
          job_shortening[job] = fields[2];
          job_tau[job] = fields[3];
          job_lambda[job] = fields[4];
          job_line_phases[job] = fields[5];
          job_bit_phases[job] = fields[6];
          job_chan_base[job] = chan_values.size();
          job_llr_in_base[job] = llr_in_values.size();
          job_lines_base[job] = line_values.size();
          job_llr_out_base[job] = llr_out_values.size();
          job_count_base[job] = count_values.size();
          last_job = job;
          job_count++;
        end
        "chan": read_values(fd, code_n[job_code[last_job]], chan_values);
        "read0": read_values(fd, code_n[job_code[last_job]], read0_values);
        "llrin": read_values(fd, code_n[job_code[last_job]], llr_in_values);
        "lines": read_values(fd, code_n[job_code[last_job]] * LINE_FIELDS, line_values);
        "llrout": read_values(fd, code_n[job_code[last_job]], llr_out_values);
        "count": read_values(fd, 1, count_values);
        "up": read_values(fd, 1, up_values);
        "end": break;
        default: $fatal(1, "unknown record '%s' in %s", key, path);
      endcase
    end
    $fclose(fd);
    if (job_count == 0) $fatal(1, "no jobs in %s", path);
    $display("core_tb: %0d jobs", job_count);
  endtask

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Phase fields are only defined in the start cycle, so outside it they carry noise
  function automatic void scramble(input unit_e unit);
    if (unit == UNIT_LINE) begin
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
    end else begin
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
    end
  endfunction

  task automatic idle_load();
    load_chan.valid  = 1'b0;
    load_chan.group  = group_t'({$urandom, $urandom});
    load_chan.meta   = word_meta_t'($urandom);
    load_chan.llr    = {$urandom, $urandom, $urandom};
    load_chan.read0  = LANE_COUNT'($urandom);
    load_chan.parity = LANE_COUNT'($urandom);
  endtask

  function automatic void idle_inject();
    inject.valid <= 1'b0;
    inject.at_once <= 1'($urandom);
    inject.context_id <= CONTEXT_WIDTH'($urandom);
    inject.store <= store_e'($urandom);
    inject.index <= POS_WIDTH'($urandom);
  endfunction

  // STATE_INJECT pulse on the totals of a context, in the cycle of a phase start
  function automatic void inject_bundle(input bit at_once, input int context_id, input int index);
    inject.valid <= 1'b1;
    inject.at_once <= at_once;
    inject.context_id <= CONTEXT_WIDTH'(context_id);
    inject.store <= STORE_BUNDLE;
    inject.index <= POS_WIDTH'(index);
  endfunction

  // Soft loader: a job goes into the shared channel ring once the ring is free and a job index
  // is, one group of 16 channel LLRs a cycle in step order with the odd idle cycle
  task automatic run_loads();
    for (int job = 0; job < job_count; job++) begin
      int code = job_code[job];
      int n = code_n[code];
      int index;
      entry_t none;
      do begin
        @(negedge clk);
        index = -1;
        for (int slot = FLIGHT_COUNT - 1; slot >= 0; slot--) begin
          if (!index_used[slot]) index = slot;
        end
      end while (chan_ring_busy || index < 0);
      chan_ring_busy = 1'b1;
      index_used[index] = 1'b1;
      job_index[job] = index;
      repeat ($urandom_range(0, 3)) @(negedge clk);
      for (int step = 0; step < steps_of(code); step++) begin
        logic [CHAN_ADDR_WIDTH-1:0] address;
        if ($urandom_range(7) == 0) begin
          idle_load();
          repeat ($urandom_range(1, 3)) @(negedge clk);
        end
        load_chan.valid = 1'b1;
        load_chan.group = group_of(job, step, none, 1'b1);
        load_chan.meta.job = JOB_INDEX_WIDTH'(index);
        load_chan.meta.attempt = attempt_of(job);
        load_chan.meta.code = code_e'(code);
        load_chan.meta.shortening = POS_WIDTH'(job_shortening[job]);
        load_chan.llr = {$urandom, $urandom, $urandom};
        load_chan.read0 = LANE_COUNT'($urandom);
        for (int lane = 0; lane < LANE_COUNT; lane++) begin
          int position = group_base_of(code, step) + lane;
          if (position < n) begin
            load_chan.llr[lane]   = CHAN_LLR_WIDTH'(chan_values[job_chan_base[job]+position]);
            load_chan.read0[lane] = read0_values[job_chan_base[job]+position] != 0;
          end
          load_chan.parity[lane] = ^load_chan.llr[lane];
        end
        address = {JOB_INDEX_WIDTH'(index), STEP_INDEX_WIDTH'(step)};
        chan_memory_llr[address] = load_chan.llr;
        chan_memory_read0[address] = load_chan.read0;
        @(negedge clk);
      end
      idle_load();
      waiting_job  = job;
      waiting_from = cycle + LOAD_SETTLE;
    end
  endtask

  // Launchers. Each decides in a cycle in which its unit can take a start (nothing issuing and no
  // start just sent, or the last group of a phase going out), from the state as it stood at the
  // start of the cycle, and its start is a register, as in job tracking. A line phase goes to the
  // oldest job whose context waits for one, or binds the job in the channel ring to the lowest free
  // context, and a bit phase goes to the oldest job whose line phase is done.
  function automatic int line_candidate(output int context_id, output int count);
    int job = -1;
    int free_context = -1;
    context_id = -1;
    count = 0;
    for (int ctx = 0; ctx < int'(CONTEXT_COUNT); ctx++) begin
      int candidate = context_job[ctx];
      if (candidate >= 0 && !context_busy[ctx] && context_line_next[ctx] &&
          job_next_line[candidate] < job_line_phases[candidate]) begin
        count++;
        if (job < 0 || candidate < job) begin
          job = candidate;
          context_id = ctx;
        end
      end
    end
    for (int ctx = int'(CONTEXT_COUNT) - 1; ctx >= 0; ctx--) begin
      if (context_job[ctx] < 0) free_context = ctx;
    end
    if (waiting_job >= 0 && cycle >= waiting_from && free_context >= 0) begin
      count++;
      if (job < 0 || waiting_job < job) begin
        job = waiting_job;
        context_id = free_context;
      end
    end
    return job;
  endfunction

  function automatic int bit_candidate(output int context_id, output int count);
    int job = -1;
    context_id = -1;
    count = 0;
    for (int ctx = 0; ctx < int'(CONTEXT_COUNT); ctx++) begin
      int candidate = context_job[ctx];
      if (candidate >= 0 && !context_busy[ctx] && !context_line_next[ctx] &&
          job_next_bit[candidate] < job_bit_phases[candidate]) begin
        count++;
        if (job < 0 || candidate < job) begin
          job = candidate;
          context_id = ctx;
        end
      end
    end
    return job;
  endfunction

  // Now and then an idle launcher holds a lone ready phase for a while, so that a second one
  // gets ready behind it. With the pipeline latencies, the short codes would otherwise never
  // have a phase waiting at the end of the issue of another.
  bit hold_on[2];
  longint unsigned hold_since[2];

  function automatic bit holding(input unit_e unit, input bit idle, input int count);
    if (!idle || count != 1 || !hold_on[unit]) return 1'b0;
    if (hold_since[unit] == 0) hold_since[unit] = cycle;
    return cycle < hold_since[unit] + HOLD_CYCLES;
  endfunction

  function automatic void measure_start(input unit_e unit, input int code, input int context_id,
                                        input bit early);
    int previous = last_code[unit];
    int gap = int'(cycle + 1 - last_start[unit]);
    all_phases[unit]++;
    if (last_start[unit] != 0 && early) begin
      busy_phases[unit]++;
      gap_count[unit][previous]++;
      if (gap > gap_max[unit][previous]) gap_max[unit][previous] = gap;
    end else if (last_start[unit] != 0 && last_ready[unit]) begin
      late_count[unit][previous]++;
      check(gap == steps_of(previous) + 1, $sformatf(
            "%s phase ready at the last group of a (%0d) phase started %0d cycles after it",
            unit == UNIT_LINE ? "line" : "bit",
            code_n[previous],
            gap
            ));
    end
    if (last_start[unit] != 0 && (early || last_ready[unit]) && last_context[unit] != context_id)
    begin
      back_to_back_context[unit]++;
    end
    last_start[unit] = cycle + 1;
    last_code[unit] = code;
    last_context[unit] = context_id;
    last_ready[unit] = 1'b0;
    hold_on[unit] = $urandom_range(1) == 1;
    hold_since[unit] = 0;
  endfunction

  function automatic void start_line(input int job, input int context_id, input bit early);
    entry_t entry;
    int phase_index = job_next_line[job];
    if (phase_index == 0) begin
      context_job[context_id] = job;
      job_context[job] = context_id;
      waiting_job = -1;
    end
    context_busy[context_id] = 1'b1;
    entry.job = job;
    entry.phase = phase_index;
    entry.context_id = context_id;
    entry.unit = UNIT_LINE;
    entry.start = cycle + 1;
    line_tap_queue.push_back(entry);
    line_msg_queue.push_back(entry);
    line_running[context_id] = entry;
    line_phase.start <= 1'b1;
    line_phase.context_id <= CONTEXT_WIDTH'(context_id);
    line_phase.job <= JOB_INDEX_WIDTH'(job_index[job]);
    line_phase.attempt <= attempt_of(job);
    line_phase.from_channel <= phase_index == 0;
    line_phase.code <= code_e'(job_code[job]);
    line_phase.shortening <= POS_WIDTH'(job_shortening[job]);
    line_phase.algorithm <= ALGORITHM_MINSUM;
    line_phase.tau8 <= SCALE_WIDTH'(job_tau[job]);
    line_phase.lambda8 <= SCALE_WIDTH'(job_lambda[job]);
    measure_start(UNIT_LINE, job_code[job], context_id, early);
  endfunction

  function automatic void start_bit(input int job, input int context_id, input bit early);
    entry_t entry;
    context_busy[context_id] = 1'b1;
    entry.job = job;
    entry.phase = job_next_bit[job];
    entry.context_id = context_id;
    entry.unit = UNIT_BIT;
    entry.start = cycle + 1;
    bit_tap_queue.push_back(entry);
    svar_queue.push_back(entry);
    chan_queue.push_back(entry);
    llr_queue.push_back(entry);
    syn_queue.push_back(entry);
    bit_running[context_id] = entry;
    bit_phase.start <= 1'b1;
    bit_phase.context_id <= CONTEXT_WIDTH'(context_id);
    bit_phase.job <= JOB_INDEX_WIDTH'(job_index[job]);
    bit_phase.attempt <= attempt_of(job);
    bit_phase.from_channel <= 1'b0;
    bit_phase.code <= code_e'(job_code[job]);
    bit_phase.shortening <= POS_WIDTH'(job_shortening[job]);
    bit_phase.algorithm <= ALGORITHM_MINSUM;
    bit_phase.tau8 <= SCALE_WIDTH'(job_tau[job]);
    bit_phase.lambda8 <= SCALE_WIDTH'(job_lambda[job]);
    measure_start(UNIT_BIT, job_code[job], context_id, early);
  endfunction

  function automatic void finish_job(input int job, input int context_id);
    job_finished[job] = 1'b1;
    jobs_finished++;
    context_job[context_id] = -1;
    index_used[job_index[job]] = 1'b0;
  endfunction

  function automatic void line_done(input int context_id);
    int job = context_job[context_id];
    entry_t entry = line_running[context_id];
    if (job < 0 || !context_busy[context_id] || entry.job != job) begin
      fail($sformatf("line done on context %0d with no line phase", context_id));
      return;
    end
    foreach (line_msg_queue[index]) begin
      check(line_msg_queue[index].job != job || line_msg_queue[index].phase != entry.phase,
            $sformatf("line done on context %0d before its last message group", context_id));
    end
    if (cycle + 1 - entry.start > latency_max[UNIT_LINE][job_code[job]]) begin
      latency_max[UNIT_LINE][job_code[job]] = int'(cycle + 1 - entry.start);
    end
    foreach (acc_due[index]) begin
      if (acc_due[index].context_id == context_id && acc_due[index].deadline == 0) begin
        acc_due[index].deadline = cycle + PARITY_DRAIN;
      end
    end
    context_busy[context_id] = 1'b0;
    line_running[context_id].job = -1;
    if (entry.phase == 0) chan_ring_busy = 1'b0;
    job_next_line[job]++;
    if (entry.phase < job_bit_phases[job]) begin
      context_line_next[context_id] = 1'b0;
    end else begin
      finish_job(job, context_id);
    end
  endfunction

  function automatic void bit_done(input int context_id);
    int job = context_job[context_id];
    entry_t entry = bit_running[context_id];
    if (job < 0 || !context_busy[context_id] || entry.job != job) begin
      fail($sformatf("bit done on context %0d with no bit phase", context_id));
      return;
    end
    foreach (llr_queue[index]) begin
      check(llr_queue[index].job != job || llr_queue[index].phase != entry.phase, $sformatf(
            "bit done on context %0d before its last LLR group", context_id));
    end
    foreach (bit_due[index]) begin
      check(bit_due[index].context_id != context_id, $sformatf(
            "bit done on context %0d with a parity report still due", context_id));
    end
    if (cycle + 1 - entry.start > latency_max[UNIT_BIT][job_code[job]]) begin
      latency_max[UNIT_BIT][job_code[job]] = int'(cycle + 1 - entry.start);
    end
    context_busy[context_id] = 1'b0;
    bit_running[context_id].job = -1;
    job_next_bit[job]++;
    if (job_next_bit[job] < job_line_phases[job]) begin
      context_line_next[context_id] = 1'b1;
    end else begin
      finish_job(job, context_id);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      scramble(UNIT_LINE);
      scramble(UNIT_BIT);
      idle_inject();
    end else begin
      bit line_can;
      bit bit_can;
      bit line_early;
      bit bit_early;
      bit injected;
      int line_job;
      int bit_job;
      int line_context;
      int bit_context;
      int line_count;
      int bit_count;

      // A done frees its context for the decision of the same cycle, as in job tracking
      if (line_phase.done) line_done(int'(line_phase.done_context));
      if (bit_phase.done) bit_done(int'(bit_phase.done_context));

      line_early = !line_phase.start && line_phase.issue_next_last;
      bit_early = !bit_phase.start && bit_phase.issue_next_last;
      line_can = !line_phase.start && (line_phase.issue_last || !line_phase.issuing || line_early);
      bit_can = !bit_phase.start && (bit_phase.issue_last || !bit_phase.issuing || bit_early);
      line_job = line_candidate(line_context, line_count);
      bit_job = bit_candidate(bit_context, bit_count);
      if (holding(UNIT_LINE, !line_phase.issuing && !line_phase.start, line_count)) line_job = -1;
      if (holding(UNIT_BIT, !bit_phase.issuing && !bit_phase.start, bit_count)) bit_job = -1;
      if (line_phase.issue_last && line_job >= 0) last_ready[UNIT_LINE] = 1'b1;
      if (bit_phase.issue_last && bit_job >= 0) last_ready[UNIT_BIT] = 1'b1;
      scramble(UNIT_LINE);
      scramble(UNIT_BIT);
      idle_inject();
      injected = 1'b0;

      // Directed parity errors in the totals, healed again before any other read. A bundle
      // injected on the next write is written bad by the phase's first line group and read by
      // the second, and a slot flipped at once as a bit phase starts is read by every bit group.
      if (line_can && line_job >= 0) begin
        start_line(line_job, line_context, line_early);
        line_starts++;
        if (line_starts % INJECT_EVERY == 2) begin
          inject_bundle(1'b0, line_context, $urandom_range(0, code_q[job_code[line_job]]));
          acc_due.push_back('{job: line_job, context_id: line_context, deadline: 0});
          acc_injections++;
          acc_context_injections[line_context]++;
          injected = 1'b1;
        end
      end
      if (bit_can && bit_job >= 0) begin
        start_bit(bit_job, bit_context, bit_early);
        bit_starts++;
        if (bit_starts % INJECT_EVERY == 4 && !injected) begin
          inject_bundle(1'b1, bit_context, $urandom_range(0, code_q[job_code[bit_job]]));
          for (int step = 0; step < steps_of(job_code[bit_job]); step++) begin
            bit_due.push_back('{job: bit_job, context_id: bit_context, deadline: 0});
          end
          bit_injections++;
          bit_context_injections[bit_context]++;
        end
      end
    end
  end

  // Line taps: the q points of each line, widened channel LLRs in the first line phase
  always @(posedge clk) begin
    if (rst_n && line_taps.valid) begin
      if (line_tap_queue.size() == 0) begin
        fail("line tap group outside a line phase");
      end else begin
        automatic entry_t entry = line_tap_queue[0];
        automatic int job = entry.job;
        automatic int code = job_code[job];
        automatic int step = line_tap_step;
        check(line_taps.group == group_of(job, step, entry, 1'b0), $sformatf(
              "line taps job %0d: group %p, expected step %0d", job, line_taps.group, step));
        for (int lane = 0; lane < LANE_COUNT; lane++) begin
          automatic int line = group_base_of(code, step) + lane;
          if (line < code_n[code]) begin
            for (int k = 0; k < MAX_Q; k++) begin
              automatic logic signed [LLR_WIDTH-1:0] expected;
              expected = '0;
              if (k < code_q[code]) begin
                expected =
                    LLR_WIDTH'(llr_in_of(job, entry.phase, wrap(code, line + code_base[code][k])));
              end
              check(line_taps.taps[lane][k] == expected, $sformatf(
                    "%s tap %0d: %0d, expected %0d",
                    where(
                        "line taps", entry, step, lane
                    ),
                    k,
                    $signed(
                        line_taps.taps[lane][k]
                    ),
                    expected
                    ));
            end
          end
        end
        if (step == steps_of(code) - 1) begin
          void'(line_tap_queue.pop_front());
          line_tap_step = 0;
        end else begin
          line_tap_step++;
        end
      end
    end
  end

  // Line messages
  always @(posedge clk) begin
    if (rst_n && line_msg.valid) begin
      if (line_msg_queue.size() == 0) begin
        fail("line message group outside a line phase");
      end else begin
        automatic entry_t entry = line_msg_queue[0];
        automatic int job = entry.job;
        automatic int code = job_code[job];
        automatic int step = line_msg_step;
        check(line_msg.group == group_of(job, step, entry, 1'b0), $sformatf(
              "line messages job %0d: group %p, expected step %0d", job, line_msg.group, step));
        for (int lane = 0; lane < LANE_COUNT; lane++) begin
          automatic int line = group_base_of(code, step) + lane;
          automatic line_msg_t expected;
          if (line < code_n[code]) begin
            expected = message_of(job, entry.phase, line);
            check(line_msg.msg[lane] == expected, $sformatf(
                  "%s: %p, expected %p",
                  where(
                      "line message", entry, step, lane
                  ),
                  line_msg.msg[lane],
                  expected
                  ));
            check(line_msg.parity[lane] == ^line_msg.msg[lane], $sformatf(
                  "%s: parity %b", where("line message", entry, step, lane), line_msg.parity[lane]
                  ));
          end
        end
        if (step == steps_of(code) - 1) begin
          void'(line_msg_queue.pop_front());
          line_msg_step = 0;
        end else begin
          line_msg_step++;
        end
      end
    end
  end

  // Message taps of the bit phase: the q lines of each bit
  always @(posedge clk) begin
    if (rst_n && bit_taps.valid) begin
      if (bit_tap_queue.size() == 0) begin
        fail("message tap group outside a bit phase");
      end else begin
        automatic entry_t entry = bit_tap_queue[0];
        automatic int job = entry.job;
        automatic int code = job_code[job];
        automatic int step = bit_tap_step;
        check(bit_taps.group == group_of(job, step, entry, 1'b0), $sformatf(
              "message taps job %0d: group %p, expected step %0d", job, bit_taps.group, step));
        for (int lane = 0; lane < LANE_COUNT; lane++) begin
          automatic int position = group_base_of(code, step) + lane;
          if (position < code_n[code]) begin
            for (int k = 0; k < MAX_Q; k++) begin
              automatic line_msg_t expected;
              expected = k < code_q[code] ?
                  message_of(job, entry.phase, wrap(code, position - code_base[code][k])) : '0;
              check(bit_taps.taps[lane][k] == expected, $sformatf(
                    "%s tap %0d: %p, expected %p",
                    where(
                        "message taps", entry, step, lane
                    ),
                    k,
                    bit_taps.taps[lane][k],
                    expected
                    ));
            end
          end
        end
        if (step == steps_of(code) - 1) begin
          void'(bit_tap_queue.pop_front());
          bit_tap_step = 0;
        end else begin
          bit_tap_step++;
        end
      end
    end
  end

  // Super values and line messages per (bit, line)
  always @(posedge clk) begin
    if (rst_n && svar.valid) begin
      if (svar_queue.size() == 0) begin
        fail("super-value group outside a bit phase");
      end else begin
        automatic entry_t entry = svar_queue[0];
        automatic int job = entry.job;
        automatic int code = job_code[job];
        automatic int step = svar_step;
        check(svar.group == group_of(job, step, entry, 1'b0), $sformatf(
              "super values job %0d: group %p, expected step %0d", job, svar.group, step));
        for (int lane = 0; lane < LANE_COUNT; lane++) begin
          automatic int position = group_base_of(code, step) + lane;
          if (position < code_n[code]) begin
            check(svar.own_sign[lane] == (line_of(job, entry.phase, position, FIELD_OWN) != 0),
                  $sformatf("%s own sign", where("super values", entry, step, lane)));
            for (int k = 0; k < code_q[code]; k++) begin
              automatic int line = wrap(code, position - code_base[code][k]);
              automatic svar_t expected;
              expected.sign = line_of(job, entry.phase, line, FIELD_SIGN) != 0;
              expected.min1 = MSG_MAG_WIDTH'(line_of(job, entry.phase, line, FIELD_MIN1));
              expected.min2 = MSG_MAG_WIDTH'(line_of(job, entry.phase, line, FIELD_MIN2));
              expected.at_minimum = line_of(job, entry.phase, line, FIELD_INDEX) == k;
              expected.super_value = SVN_WIDTH'(line_of(job, entry.phase, line, FIELD_SUPER));
              check(svar.svar[lane][k] == expected, $sformatf(
                    "%s line %0d (tap %0d): %p, expected %p",
                    where(
                        "super values", entry, step, lane
                    ),
                    line,
                    k,
                    svar.svar[lane][k],
                    expected
                    ));
            end
          end
        end
        if (step == steps_of(code) - 1) begin
          void'(svar_queue.pop_front());
          svar_step = 0;
        end else begin
          svar_step++;
        end
      end
    end
  end

  // Channel LLR memory: the word of the requested group, two cycles after the request
  logic req1_valid;
  logic req2_valid;
  group_t req1_group;
  group_t req2_group;
  logic [CHAN_ADDR_WIDTH-1:0] req1_addr;
  logic [CHAN_ADDR_WIDTH-1:0] req2_addr;
  logic [LANE_COUNT-1:0][CHAN_LLR_WIDTH-1:0] req2_llr;
  logic [LANE_COUNT-1:0] req2_read0;

  always @(posedge clk) begin
    if (!rst_n) begin
      req1_valid <= 1'b0;
      req2_valid <= 1'b0;
    end else begin
      req1_valid <= chan_rd_en;
      req2_valid <= req1_valid;
    end
    if (chan_rd_en) begin
      req1_group <= chan_rd_group;
      req1_addr  <= chan_rd_addr;
    end
    if (req1_valid) begin
      req2_group <= req1_group;
      req2_addr  <= req1_addr;
      req2_llr   <= chan_memory_llr[req1_addr];
      req2_read0 <= chan_memory_read0[req1_addr];
    end
  end

  always_comb begin
    vnu_chan.valid = req2_valid;
    vnu_chan.group = req2_group;
    vnu_chan.meta.job = req2_addr[CHAN_ADDR_WIDTH-1-:JOB_INDEX_WIDTH];
    vnu_chan.meta.attempt = req2_group.attempt;
    vnu_chan.meta.code = req2_group.code;
    vnu_chan.meta.shortening = req2_group.shortening;
    vnu_chan.llr = req2_llr;
    vnu_chan.read0 = req2_read0;
    vnu_chan.parity = '0;
  end

  always @(posedge clk) begin
    if (rst_n && chan_rd_en) begin
      if (chan_queue.size() == 0) begin
        fail("channel LLR read outside a bit phase");
      end else begin
        automatic entry_t entry = chan_queue[0];
        automatic int job = entry.job;
        automatic int code = job_code[job];
        automatic int step = chan_step;
        check(chan_rd_group == group_of(job, step, entry, 1'b0), $sformatf(
              "channel read job %0d: group %p, expected step %0d", job, chan_rd_group, step));
        check(chan_rd_addr == {JOB_INDEX_WIDTH'(job_index[job]), STEP_INDEX_WIDTH'(step)},
              $sformatf("channel read job %0d step %0d: address %0h", job, step, chan_rd_addr));
        if (step == steps_of(code) - 1) begin
          void'(chan_queue.pop_front());
          chan_step = 0;
        end else begin
          chan_step++;
        end
      end
    end
  end

  // New working LLRs and hard decisions
  always @(posedge clk) begin
    if (rst_n && vnu_llr.valid) begin
      if (llr_queue.size() == 0) begin
        fail("LLR group outside a bit phase");
      end else begin
        automatic entry_t entry = llr_queue[0];
        automatic int job = entry.job;
        automatic int code = job_code[job];
        automatic int step = llr_step;
        check(vnu_llr.group == group_of(job, step, entry, 1'b0), $sformatf(
              "LLR groups job %0d: group %p, expected step %0d", job, vnu_llr.group, step));
        check(
            vnu_llr.meta.job == JOB_INDEX_WIDTH'(job_index[job]) &&
              vnu_llr.meta.attempt == attempt_of(
            job
            ) && vnu_llr.meta.code == code_e'(code) &&
                vnu_llr.meta.shortening == POS_WIDTH'(job_shortening[job]),
            $sformatf("LLR groups job %0d step %0d: meta %p", job, step, vnu_llr.meta));
        for (int lane = 0; lane < LANE_COUNT; lane++) begin
          automatic int position = group_base_of(code, step) + lane;
          automatic logic signed [LLR_WIDTH-1:0] expected;
          if (position < code_n[code]) begin
            expected = LLR_WIDTH'(llr_out_of(job, entry.phase, position));
            check(vnu_llr.llr[lane] == expected, $sformatf(
                  "%s position %0d: LLR %0d, expected %0d",
                  where(
                      "LLR", entry, step, lane
                  ),
                  position,
                  $signed(
                      vnu_llr.llr[lane]
                  ),
                  expected
                  ));
            check(vnu_llr.hard[lane] == (expected < 0), $sformatf(
                  "%s position %0d: hard decision %0b",
                  where(
                      "LLR", entry, step, lane
                  ),
                  position,
                  vnu_llr.hard[lane]
                  ));
          end
        end
        if (step == steps_of(code) - 1) begin
          void'(llr_queue.pop_front());
          llr_step = 0;
        end else begin
          llr_step++;
        end
      end
    end
  end

  // Hard decisions to the remainder engine, lane 15 in bit 0
  assign syn_words.ready = 1'b1;

  always @(posedge clk) begin
    if (rst_n && syn_words.valid) begin
      if (syn_queue.size() == 0) begin
        fail("hard-decision word with no bit phase expecting one");
      end else begin
        automatic entry_t entry = syn_queue[0];
        automatic int job = entry.job;
        automatic int code = job_code[job];
        automatic int step = syn_step;
        automatic logic [LANE_COUNT-1:0] expected;
        for (int bit_index = 0; bit_index < LANE_COUNT; bit_index++) begin
          automatic int position = group_base_of(code, step) + int'(LANE_COUNT) - 1 - bit_index;
          expected[bit_index] = position < code_n[code] &&
              llr_out_of(job, entry.phase, position) < 0;
        end
        check(syn_words.data == expected, $sformatf(
              "hard decisions job %0d phase %0d step %0d: %04h, expected %04h",
              job,
              entry.phase,
              step,
              syn_words.data,
              expected
              ));
        check(syn_words.first == (step == 0) && syn_words.last == (step == steps_of(code) - 1),
              $sformatf(
              "hard decisions job %0d phase %0d step %0d: first %0b last %0b",
              job,
              entry.phase,
              step,
              syn_words.first,
              syn_words.last
              ));
        check(
            syn_words.meta.job == JOB_INDEX_WIDTH'(job_index[job]) &&
              syn_words.meta.attempt == attempt_of(
            job
            ) && syn_words.meta.code == code_e'(code) &&
                syn_words.meta.shortening == POS_WIDTH'(job_shortening[job]),
            $sformatf(
            "hard decisions job %0d phase %0d step %0d: meta %p",
            job,
            entry.phase,
            step,
            syn_words.meta
            ));
        if (step == steps_of(code) - 1) begin
          automatic int expected_count = count_values[job_count_base[job]+entry.phase];
          automatic int expected_up = up_values[job_count_base[job]+entry.phase];
          check(syn_words.count == BIT_COUNT_WIDTH'(expected_count), $sformatf(
                "hard decisions job %0d phase %0d: count %0d, expected %0d",
                job,
                entry.phase,
                syn_words.count,
                expected_count
                ));
          check(syn_words.up == BIT_COUNT_WIDTH'(expected_up), $sformatf(
                "hard decisions job %0d phase %0d: up %0d, expected %0d",
                job,
                entry.phase,
                syn_words.up,
                expected_up
                ));
          void'(syn_queue.pop_front());
          syn_step = 0;
        end else begin
          syn_step++;
        end
      end
    end
  end

  // Parity reports: the line unit sees no corrupted tap here, and each bundle report must be the
  // next one due, with its job's fields, in time
  function automatic void check_report(
      input string stream, ref report_t due[$], input logic [CONTEXT_WIDTH-1:0] context_id,
      input logic [JOB_INDEX_WIDTH-1:0] job, input logic [ATTEMPT_WIDTH-1:0] attempt,
      input store_e store, input logic bit_phase_report, input logic want_bit_phase);
    report_t wanted;
    if (due.size() == 0) begin
      fail($sformatf(
           "%s parity report with none due: context %0d job %0d attempt %0d store %0d",
           stream,
           context_id,
           job,
           attempt,
           store
           ));
      return;
    end
    wanted = due.pop_front();
    check(
        context_id == CONTEXT_WIDTH'(wanted.context_id) &&
          job == JOB_INDEX_WIDTH'(job_index[wanted.job]) && attempt == attempt_of(
        wanted.job) && store == STORE_BUNDLE && bit_phase_report == want_bit_phase, $sformatf(
        "%s parity report context %0d job %0d attempt %0d store %0d bit %b, expected job %0d",
        stream,
        context_id,
        job,
        attempt,
        store,
        bit_phase_report,
        wanted.job
        ));
    check(wanted.deadline == 0 || cycle <= wanted.deadline, $sformatf(
          "%s parity report for job %0d late", stream, wanted.job));
  endfunction

  always @(posedge clk) begin
    if (rst_n && line_parity.valid) begin
      fail($sformatf(
           "line parity report with clean taps: context %0d job %0d store %0d",
           line_parity.context_id,
           line_parity.job,
           line_parity.store
           ));
    end
    if (rst_n && acc_parity.valid) begin
      check_report("accumulator", acc_due, acc_parity.context_id, acc_parity.job,
                   acc_parity.attempt, acc_parity.store, acc_parity.bit_phase, 1'b0);
    end
    if (rst_n && bit_parity.valid) begin
      check_report("bit", bit_due, bit_parity.context_id, bit_parity.job, bit_parity.attempt,
                   bit_parity.store, bit_parity.bit_phase, 1'b1);
    end
    if (rst_n && acc_due.size() != 0 && acc_due[0].deadline != 0 && cycle > acc_due[0].deadline)
    begin
      fail($sformatf("accumulator parity report for job %0d never came", acc_due[0].job));
      void'(acc_due.pop_front());
    end
  end

  initial begin
    entry_t none;
    cycle = 0;
    checks = 0;
    errors = 0;
    none.job = -1;
    for (int ctx = 0; ctx < int'(CONTEXT_COUNT); ctx++) begin
      context_job[ctx] = -1;
      context_busy[ctx] = 1'b0;
      context_line_next[ctx] = 1'b1;
      line_running[ctx] = none;
      bit_running[ctx] = none;
    end
    for (int index = 0; index < int'(FLIGHT_COUNT); index++) index_used[index] = 1'b0;
    for (int unit = 0; unit < 2; unit++) begin
      last_start[unit] = 0;
      last_ready[unit] = 1'b0;
      hold_on[unit] = 1'b0;
      hold_since[unit] = 0;
      last_code[unit] = 0;
      last_context[unit] = 0;
      busy_phases[unit] = 0;
      all_phases[unit] = 0;
      back_to_back_context[unit] = 0;
      for (int code = 0; code < int'(CODE_COUNT); code++) begin
        gap_max[unit][code] = 0;
        gap_count[unit][code] = 0;
        late_count[unit][code] = 0;
        latency_max[unit][code] = 0;
      end
    end
    waiting_job = -1;
    waiting_from = 0;
    chan_ring_busy = 1'b0;
    jobs_finished = 0;
    line_starts = 0;
    bit_starts = 0;
    acc_injections = 0;
    bit_injections = 0;
    for (int ctx = 0; ctx < int'(CONTEXT_COUNT); ctx++) begin
      acc_context_injections[ctx] = 0;
      bit_context_injections[ctx] = 0;
    end
    line_tap_step = 0;
    line_msg_step = 0;
    bit_tap_step = 0;
    svar_step = 0;
    chan_step = 0;
    llr_step = 0;
    syn_step = 0;
    load_vectors();
    for (int job = 0; job < job_count; job++) begin
      job_index[job] = 0;
      job_context[job] = -1;
      job_next_line[job] = 0;
      job_next_bit[job] = 0;
      job_finished[job] = 1'b0;
    end

    rst_n = 1'b0;
    idle_load();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    fork
      run_loads();
      begin
        wait (jobs_finished == job_count);
      end
      begin
        repeat (RUN_WATCHDOG) @(posedge clk);
        $fatal(1, "core_tb: %0d of %0d jobs finished after %0d cycles", jobs_finished, job_count,
               RUN_WATCHDOG);
      end
    join_any
    wait (jobs_finished == job_count);
    disable fork;
    repeat (END_CYCLES) @(negedge clk);

    check(
        line_tap_queue.size() == 0 && line_msg_queue.size() == 0 && bit_tap_queue.size() == 0 &&
          svar_queue.size() == 0 && chan_queue.size() == 0 && llr_queue.size() == 0 &&
          syn_queue.size() == 0,
        "phases with groups that never came");
    for (int ctx = 0; ctx < int'(CONTEXT_COUNT); ctx++) begin
      check(acc_context_injections[ctx] > 0 && bit_context_injections[ctx] > 0, $sformatf(
            "%0d accumulator and %0d bit-phase injections made into context %0d",
            acc_context_injections[ctx],
            bit_context_injections[ctx],
            ctx
            ));
    end
    check(acc_due.size() == 0 && bit_due.size() == 0, $sformatf(
          "%0d accumulator and %0d bit parity reports never came", acc_due.size(), bit_due.size()));
    check(back_to_back_context[UNIT_LINE] > 0 && back_to_back_context[UNIT_BIT] > 0, $sformatf(
          "%0d line and %0d bit phases followed a phase of another context",
          back_to_back_context[UNIT_LINE],
          back_to_back_context[UNIT_BIT]
          ));
    $display("core_tb: %0d accumulator and %0d bit-phase injections", acc_injections,
             bit_injections);

    // Each unit spends S cycles on a phase whenever a ready phase waits at the group before its last
    for (int unit = 0; unit < 2; unit++) begin
      $display("core_tb: %s unit started %0d phases, %0d of them at the end of the one before",
               unit == UNIT_LINE ? "line" : "bit", all_phases[unit], busy_phases[unit]);
      for (int code = 0; code < int'(CODE_COUNT); code++) begin
        if (gap_count[unit][code] != 0) begin
          $display("PHASE_CYCLES unit=%s code=%0d cycles=%0d", unit == UNIT_LINE ? "line" : "bit",
                   code_n[code], gap_max[unit][code]);
          $display("core_tb: %0d such phases, %0d late ones, %0d cycles from start to done",
                   gap_count[unit][code], late_count[unit][code], latency_max[unit][code]);
          check(gap_max[unit][code] <= steps_of(code), $sformatf(
                "%s phases of (%0d) took %0d cycles with work waiting, budget %0d",
                unit == UNIT_LINE ? "line" : "bit",
                code_n[code],
                gap_max[unit][code],
                steps_of(
                    code
                )
                ));
        end else begin
          fail($sformatf(
               "no %s phase of (%0d) was followed at once by another",
               unit == UNIT_LINE ? "line" : "bit",
               code_n[code]
               ));
        end
      end
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED core checks=%0d", checks);
    end else begin
      $error("core_tb: %0d errors in %0d checks", errors, checks);
      $display("TEST FAILED core errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

endmodule

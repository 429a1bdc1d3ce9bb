// Iterative core testbench: rings, line unit, bundle unit and bit update, checked phase by phase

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
  localparam int unsigned SLOT_WATCHDOG = 1000;
  localparam int unsigned END_CYCLES = 40;
  localparam int unsigned DRAIN_BUDGET = 8;
  localparam int unsigned ERROR_PRINT_LIMIT = 40;
  localparam int unsigned INJECT_EVERY = 5;

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  acf_phase_if phase ();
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

  acf_line u_line (
      .clk   (clk),
      .rst_n (rst_n),
      .phase (phase.lanes),
      .taps  (line_taps.lanes),
      .msg   (line_msg.source),
      .parity(line_parity.source)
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
      .syn_words(syn_words.source)
  );

  // Vectors
  int code_n[CODE_COUNT];
  int code_q[CODE_COUNT];
  int code_base[CODE_COUNT][MAX_Q];

  int job_count;
  int job_slot[MAX_JOBS];
  int job_context[MAX_JOBS];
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
  bit job_loaded[MAX_JOBS];

  int chan_values[$];
  int read0_values[$];
  int llr_in_values[$];
  int line_values[$];
  int llr_out_values[$];
  int count_values[$];

  int load_job[$];
  int load_after[$];
  int load_delay[$];

  typedef struct {
    bit line_on;
    int line_job;
    int line_phase;
    bit line_first;
    bit bit_on;
    int bit_job;
    int bit_phase;
    int gap;
  } slot_t;
  slot_t slots[$];

  // State of the open slot, written by the scheduler at its start and close only
  bit slot_open;
  slot_t current;
  int slots_started;
  int line_tap_step;
  int line_msg_step;
  int bit_tap_step;
  int svar_step;
  int chan_step;
  int llr_step;
  int syn_job[$];
  int syn_phase[$];
  int syn_step;

  // Parity reports the bench's own injections call for, in order, per stream
  typedef struct {
    int     job;
    store_e store;
  } report_t;
  report_t acc_due[$];
  report_t bit_due[$];
  int line_slots;
  int bit_slots;
  int acc_injections;
  int bit_injections;
  longint unsigned done_seen;

  // Results
  longint unsigned checks;
  int unsigned errors;
  int phase_max[CODE_COUNT];
  int phase_min[CODE_COUNT];
  int phase_slots[CODE_COUNT];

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

  function automatic group_t group_of(input int code, input int job, input int step);
    group_t group;
    group.context_id = CONTEXT_WIDTH'(job_context[job]);
    group.job = JOB_INDEX_WIDTH'(job_slot[job]);
    group.attempt = attempt_of(job);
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

  function automatic int line_of(input int job, input int phase_index, input int line, input int field);
    return line_values[job_lines_base[job]+(phase_index*code_n[job_code[job]]+line)*LINE_FIELDS+field];
  endfunction

  function automatic line_msg_t message_of(input int job, input int phase_index, input int line);
    line_msg_t message;
    message.own_sign = line_of(job, phase_index, line, FIELD_OWN) != 0;
    message.sign = line_of(job, phase_index, line, FIELD_SIGN) != 0;
    message.min1 = MSG_MAG_WIDTH'(line_of(job, phase_index, line, FIELD_MIN1));
    message.min2 = MSG_MAG_WIDTH'(line_of(job, phase_index, line, FIELD_MIN2));
    message.min_index = BIT_INDEX_WIDTH'(line_of(job, phase_index, line, FIELD_INDEX));
    return message;
  endfunction

  function automatic string where(input string stream, input int job, input int phase_index, input int step,
                                  input int lane);
    return $sformatf("%s job %0d phase %0d step %0d lane %0d", stream, job, phase_index, step, lane);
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
    int fields[9];
    int last_job;
    slot_t slot;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors=<file> given");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    job_count = 0;
    last_job = -1;
    while ($fscanf(fd, "%s", key) == 1) begin
      case (key)
        "code": begin
          int code;
          void'($fscanf(fd, "%d", code));
          void'($fscanf(fd, "%d %d", code_n[code], code_q[code]));
          for (int k = 0; k < code_q[code]; k++) void'($fscanf(fd, "%d", code_base[code][k]));
        end
        "job": begin
          for (int index = 0; index < 9; index++) begin
            if ($fscanf(fd, "%d", fields[index]) != 1) $fatal(1, "short job record");
          end
          job = fields[0];
          if (job != job_count || job >= MAX_JOBS) $fatal(1, "job records out of order");
          job_slot[job] = fields[1];
          job_context[job] = fields[2];
          job_code[job] = fields[3];
          job_shortening[job] = fields[4];
          job_tau[job] = fields[5];
          job_lambda[job] = fields[6];
          job_line_phases[job] = fields[7];
          job_bit_phases[job] = fields[8];
          job_chan_base[job] = chan_values.size();
          job_llr_in_base[job] = llr_in_values.size();
          job_lines_base[job] = line_values.size();
          job_llr_out_base[job] = llr_out_values.size();
          job_count_base[job] = count_values.size();
          job_loaded[job] = 1'b0;
          last_job = job;
          job_count++;
        end
        "chan": read_values(fd, code_n[job_code[last_job]], chan_values);
        "read0": read_values(fd, code_n[job_code[last_job]], read0_values);
        "llrin": read_values(fd, code_n[job_code[last_job]], llr_in_values);
        "lines": read_values(fd, code_n[job_code[last_job]] * LINE_FIELDS, line_values);
        "llrout": read_values(fd, code_n[job_code[last_job]], llr_out_values);
        "count": read_values(fd, 1, count_values);
        "load": begin
          void'($fscanf(fd, "%d %d %d", fields[0], fields[1], fields[2]));
          load_job.push_back(fields[0]);
          load_after.push_back(fields[1]);
          load_delay.push_back(fields[2]);
        end
        "slot": begin
          for (int index = 0; index < 8; index++) begin
            if ($fscanf(fd, "%d", fields[index]) != 1) $fatal(1, "short slot record");
          end
          slot.line_on = fields[0] != 0;
          slot.line_job = fields[1];
          slot.line_phase = fields[2];
          slot.line_first = fields[3] != 0;
          slot.bit_on = fields[4] != 0;
          slot.bit_job = fields[5];
          slot.bit_phase = fields[6];
          slot.gap = fields[7];
          slots.push_back(slot);
        end
        "end": break;
        default: $fatal(1, "unknown record '%s' in %s", key, path);
      endcase
    end
    $fclose(fd);
    if (job_count == 0 || slots.size() == 0) $fatal(1, "no jobs or slots in %s", path);
    $display("core_tb: %0d jobs, %0d loads, %0d slots", job_count, load_job.size(), slots.size());
  endtask

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Phase fields are only defined from start to done, so between slots they carry noise
  task automatic scramble_phase_fields();
    phase.line_active = 1'b0;
    phase.line_context = CONTEXT_WIDTH'($urandom);
    phase.line_job = JOB_INDEX_WIDTH'($urandom);
    phase.line_attempt = ATTEMPT_WIDTH'($urandom);
    phase.line_first = 1'($urandom);
    phase.line_code = code_e'($urandom_range(2));
    phase.line_tau8 = SCALE_WIDTH'($urandom);
    phase.bit_active = 1'b0;
    phase.bit_context = CONTEXT_WIDTH'($urandom);
    phase.bit_job = JOB_INDEX_WIDTH'($urandom);
    phase.bit_attempt = ATTEMPT_WIDTH'($urandom);
    phase.bit_code = code_e'($urandom_range(2));
    phase.bit_shortening = POS_WIDTH'($urandom);
    phase.bit_tau8 = SCALE_WIDTH'($urandom);
    phase.bit_lambda8 = SCALE_WIDTH'($urandom);
  endtask

  task automatic idle_load();
    load_chan.valid = 1'b0;
    load_chan.group = group_t'({$urandom, $urandom});
    load_chan.meta = word_meta_t'($urandom);
    load_chan.llr = {$urandom, $urandom, $urandom};
    load_chan.read0 = LANE_COUNT'($urandom);
    load_chan.parity = LANE_COUNT'($urandom);
  endtask

  task automatic idle_inject();
    inject.valid = 1'b0;
    inject.at_once = 1'($urandom);
    inject.context_id = CONTEXT_WIDTH'($urandom);
    inject.store = store_e'($urandom);
    inject.index = POS_WIDTH'($urandom);
  endtask

  // One STATE_INJECT pulse on the totals, in the cycle before a slot starts
  task automatic inject_bundle(input bit at_once, input int context_id, input int index);
    inject.valid = 1'b1;
    inject.at_once = at_once;
    inject.context_id = CONTEXT_WIDTH'(context_id);
    inject.store = STORE_BUNDLE;
    inject.index = POS_WIDTH'(index);
    @(negedge clk);
    idle_inject();
  endtask

  // Soft loader: one group of 16 channel LLRs a cycle in step order, with the odd idle cycle
  task automatic run_loads();
    for (int index = 0; index < load_job.size(); index++) begin
      int job = load_job[index];
      int code = job_code[job];
      int n = code_n[code];
      while (slots_started <= load_after[index]) @(negedge clk);
      repeat (load_delay[index]) @(negedge clk);
      for (int step = 0; step < steps_of(code); step++) begin
        logic [CHAN_ADDR_WIDTH-1:0] address;
        if ($urandom_range(7) == 0) begin
          idle_load();
          repeat ($urandom_range(1, 3)) @(negedge clk);
        end
        load_chan.valid = 1'b1;
        load_chan.group = group_of(code, job, step);
        load_chan.meta.job = JOB_INDEX_WIDTH'(job_slot[job]);
        load_chan.meta.attempt = attempt_of(job);
        load_chan.meta.code = code_e'(code);
        load_chan.meta.shortening = POS_WIDTH'(job_shortening[job]);
        load_chan.llr = {$urandom, $urandom, $urandom};
        load_chan.read0 = LANE_COUNT'($urandom);
        for (int lane = 0; lane < LANE_COUNT; lane++) begin
          int position = group_base_of(code, step) + lane;
          if (position < n) begin
            load_chan.llr[lane] = CHAN_LLR_WIDTH'(chan_values[job_chan_base[job]+position]);
            load_chan.read0[lane] = read0_values[job_chan_base[job]+position] != 0;
          end
          load_chan.parity[lane] = ^load_chan.llr[lane];
        end
        address = {JOB_INDEX_WIDTH'(job_slot[job]), STEP_INDEX_WIDTH'(step)};
        chan_memory_llr[address] = load_chan.llr;
        chan_memory_read0[address] = load_chan.read0;
        @(negedge clk);
      end
      idle_load();
      @(posedge clk);
      job_loaded[job] = 1'b1;
      @(negedge clk);
    end
  endtask

  // Soft scheduler: one slot after another, each started the cycle after the last one's done at the earliest
  task automatic run_slots();
    for (int index = 0; index < slots.size(); index++) begin
      slot_t slot = slots[index];
      longint unsigned start_cycle;
      longint unsigned done_cycle;
      int length;
      int line_code;
      int bit_code;
      int longest;
      int waited;

      if (slot.line_on && slot.line_first) begin
        while (!job_loaded[slot.line_job]) @(negedge clk);
      end
      repeat (slot.gap) @(negedge clk);

      // Directed parity errors in the totals, healed again before any other read. A bundle
      // injected on the next write is written bad by the first line group and read by the second,
      // and a slot flipped at once ahead of a bit phase is read by every bit group.
      if (slot.line_on) line_slots++;
      if (slot.bit_on) bit_slots++;
      if (slot.line_on && line_slots % INJECT_EVERY == 2) begin
        inject_bundle(1'b0, job_context[slot.line_job], $urandom_range(0, code_q[job_code[slot.line_job]]));
        acc_due.push_back('{job: slot.line_job, store: STORE_BUNDLE});
        acc_injections++;
      end else if (slot.bit_on && bit_slots % INJECT_EVERY == 4) begin
        inject_bundle(1'b1, job_context[slot.bit_job], $urandom_range(0, code_q[job_code[slot.bit_job]]));
        for (int step = 0; step < steps_of(job_code[slot.bit_job]); step++) begin
          bit_due.push_back('{job: slot.bit_job, store: STORE_BUNDLE});
        end
        bit_injections++;
      end

      line_code = slot.line_on ? job_code[slot.line_job] : 0;
      bit_code = slot.bit_on ? job_code[slot.bit_job] : 0;
      phase.start = 1'b1;
      phase.line_active = slot.line_on;
      phase.bit_active = slot.bit_on;
      if (slot.line_on) begin
        phase.line_context = CONTEXT_WIDTH'(job_context[slot.line_job]);
        phase.line_job = JOB_INDEX_WIDTH'(job_slot[slot.line_job]);
        phase.line_attempt = attempt_of(slot.line_job);
        phase.line_first = slot.line_first;
        phase.line_code = code_e'(line_code);
        phase.line_tau8 = SCALE_WIDTH'(job_tau[slot.line_job]);
      end
      if (slot.bit_on) begin
        phase.bit_context = CONTEXT_WIDTH'(job_context[slot.bit_job]);
        phase.bit_job = JOB_INDEX_WIDTH'(job_slot[slot.bit_job]);
        phase.bit_attempt = attempt_of(slot.bit_job);
        phase.bit_code = code_e'(bit_code);
        phase.bit_shortening = POS_WIDTH'(job_shortening[slot.bit_job]);
        phase.bit_tau8 = SCALE_WIDTH'(job_tau[slot.bit_job]);
        phase.bit_lambda8 = SCALE_WIDTH'(job_lambda[slot.bit_job]);
        syn_job.push_back(slot.bit_job);
        syn_phase.push_back(slot.bit_phase);
      end
      current = slot;
      line_tap_step = 0;
      line_msg_step = 0;
      bit_tap_step = 0;
      svar_step = 0;
      chan_step = 0;
      llr_step = 0;
      slot_open = 1'b1;
      slots_started++;
      start_cycle = cycle;
      @(negedge clk);
      phase.start = 1'b0;

      waited = 0;
      do begin
        @(posedge clk);
        waited++;
        if (waited > SLOT_WATCHDOG) $fatal(1, "slot %0d: no done after %0d cycles", index, SLOT_WATCHDOG);
      end while (!phase.done);
      done_cycle = cycle;
      done_seen = cycle;
      @(negedge clk);

      // Every issued group has come back by done
      if (slot.line_on) begin
        check(line_tap_step == steps_of(line_code), $sformatf(
              "slot %0d: %0d line tap groups by done", index, line_tap_step));
        check(line_msg_step == steps_of(line_code), $sformatf(
              "slot %0d: %0d line message groups by done", index, line_msg_step));
      end
      if (slot.bit_on) begin
        check(bit_tap_step == steps_of(bit_code), $sformatf(
              "slot %0d: %0d message tap groups by done", index, bit_tap_step));
        check(chan_step == steps_of(bit_code), $sformatf(
              "slot %0d: %0d channel reads by done", index, chan_step));
        check(svar_step == steps_of(bit_code), $sformatf(
              "slot %0d: %0d super-value groups by done", index, svar_step));
        check(llr_step == steps_of(bit_code), $sformatf(
              "slot %0d: %0d LLR groups by done", index, llr_step));
      end
      slot_open = 1'b0;
      scramble_phase_fields();

      // Slot length as the next start sees it
      length = int'(done_cycle - start_cycle) + 1;
      longest = 0;
      if (slot.line_on) longest = steps_of(line_code);
      if (slot.bit_on && steps_of(bit_code) > longest) longest = steps_of(bit_code);
      if (longest == int'(MAX_STEPS)) begin
        // The first group follows the start pulse by one cycle, then come the steps and the drain
        check(length <= 1 + longest + int'(DRAIN_BUDGET), $sformatf(
              "slot %0d: %0d cycles from start to done, budget %0d", index, length,
              1 + longest + DRAIN_BUDGET));
      end
      if (!slot.line_on || !slot.bit_on || line_code == bit_code) begin
        int code = slot.line_on ? line_code : bit_code;
        if (phase_slots[code] == 0 || length > phase_max[code]) phase_max[code] = length;
        if (phase_slots[code] == 0 || length < phase_min[code]) phase_min[code] = length;
        phase_slots[code]++;
      end
    end
  endtask

  // Line taps: the q points of each line, widened channel LLRs in the first line phase
  always @(posedge clk) begin
    if (rst_n && line_taps.valid) begin
      if (!slot_open || !current.line_on) begin
        fail("line tap group outside a line phase");
      end else begin
        automatic int job = current.line_job;
        automatic int code = job_code[job];
        automatic int step = line_tap_step;
        check(line_taps.group == group_of(code, job, step), $sformatf(
              "line taps job %0d: group %p, expected step %0d", job, line_taps.group, step));
        for (int lane = 0; lane < LANE_COUNT; lane++) begin
          automatic int line = group_base_of(code, step) + lane;
          if (line >= code_n[code]) continue;
          for (int k = 0; k < MAX_Q; k++) begin
            automatic logic signed [LLR_WIDTH-1:0] expected;
            expected = k < code_q[code] ? LLR_WIDTH'(llr_in_of(job, current.line_phase,
                                                                wrap(code, line + code_base[code][k]))) : '0;
            check(line_taps.taps[lane][k] == expected, $sformatf(
                  "%s tap %0d: %0d, expected %0d", where("line taps", job, current.line_phase, step, lane), k,
                  $signed(line_taps.taps[lane][k]), expected));
          end
        end
        line_tap_step++;
      end
    end
  end

  // Line messages
  always @(posedge clk) begin
    if (rst_n && line_msg.valid) begin
      if (!slot_open || !current.line_on) begin
        fail("line message group outside a line phase");
      end else begin
        automatic int job = current.line_job;
        automatic int code = job_code[job];
        automatic int step = line_msg_step;
        check(line_msg.group == group_of(code, job, step), $sformatf(
              "line messages job %0d: group %p, expected step %0d", job, line_msg.group, step));
        for (int lane = 0; lane < LANE_COUNT; lane++) begin
          automatic int line = group_base_of(code, step) + lane;
          automatic line_msg_t expected;
          if (line >= code_n[code]) continue;
          expected = message_of(job, current.line_phase, line);
          check(line_msg.msg[lane] == expected, $sformatf(
                "%s: %p, expected %p", where("line message", job, current.line_phase, step, lane),
                line_msg.msg[lane], expected));
          check(line_msg.parity[lane] == ^line_msg.msg[lane], $sformatf(
                "%s: parity %b", where("line message", job, current.line_phase, step, lane),
                line_msg.parity[lane]));
        end
        line_msg_step++;
      end
    end
  end

  // Message taps of the bit phase: the q lines of each bit
  always @(posedge clk) begin
    if (rst_n && bit_taps.valid) begin
      if (!slot_open || !current.bit_on) begin
        fail("message tap group outside a bit phase");
      end else begin
        automatic int job = current.bit_job;
        automatic int code = job_code[job];
        automatic int step = bit_tap_step;
        check(bit_taps.group == group_of(code, job, step), $sformatf(
              "message taps job %0d: group %p, expected step %0d", job, bit_taps.group, step));
        for (int lane = 0; lane < LANE_COUNT; lane++) begin
          automatic int position = group_base_of(code, step) + lane;
          if (position >= code_n[code]) continue;
          for (int k = 0; k < MAX_Q; k++) begin
            automatic line_msg_t expected;
            expected = k < code_q[code] ? message_of(job, current.bit_phase,
                                                     wrap(code, position - code_base[code][k])) : '0;
            check(bit_taps.taps[lane][k] == expected, $sformatf(
                  "%s tap %0d: %p, expected %p", where("message taps", job, current.bit_phase, step, lane), k,
                  bit_taps.taps[lane][k], expected));
          end
        end
        bit_tap_step++;
      end
    end
  end

  // Super values and line messages per (bit, line)
  always @(posedge clk) begin
    if (rst_n && svar.valid) begin
      if (!slot_open || !current.bit_on) begin
        fail("super-value group outside a bit phase");
      end else begin
        automatic int job = current.bit_job;
        automatic int code = job_code[job];
        automatic int step = svar_step;
        check(svar.group == group_of(code, job, step), $sformatf(
              "super values job %0d: group %p, expected step %0d", job, svar.group, step));
        for (int lane = 0; lane < LANE_COUNT; lane++) begin
          automatic int position = group_base_of(code, step) + lane;
          if (position >= code_n[code]) continue;
          check(svar.own_sign[lane] == (line_of(job, current.bit_phase, position, FIELD_OWN) != 0), $sformatf(
                "%s own sign", where("super values", job, current.bit_phase, step, lane)));
          for (int k = 0; k < code_q[code]; k++) begin
            automatic int line = wrap(code, position - code_base[code][k]);
            automatic svar_t expected;
            expected.sign = line_of(job, current.bit_phase, line, FIELD_SIGN) != 0;
            expected.min1 = MSG_MAG_WIDTH'(line_of(job, current.bit_phase, line, FIELD_MIN1));
            expected.min2 = MSG_MAG_WIDTH'(line_of(job, current.bit_phase, line, FIELD_MIN2));
            expected.at_minimum = line_of(job, current.bit_phase, line, FIELD_INDEX) == k;
            expected.super_value = SVN_WIDTH'(line_of(job, current.bit_phase, line, FIELD_SUPER));
            check(svar.svar[lane][k] == expected, $sformatf(
                  "%s line %0d (tap %0d): %p, expected %p", where("super values", job, current.bit_phase, step,
                  lane), line, k, svar.svar[lane][k], expected));
          end
        end
        svar_step++;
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
    vnu_chan.meta.code = phase.bit_code;
    vnu_chan.meta.shortening = phase.bit_shortening;
    vnu_chan.llr = req2_llr;
    vnu_chan.read0 = req2_read0;
    vnu_chan.parity = '0;
  end

  always @(posedge clk) begin
    if (rst_n && chan_rd_en) begin
      if (!slot_open || !current.bit_on) begin
        fail("channel LLR read outside a bit phase");
      end else begin
        automatic int job = current.bit_job;
        automatic int code = job_code[job];
        automatic int step = chan_step;
        check(chan_rd_group == group_of(code, job, step), $sformatf(
              "channel read job %0d: group %p, expected step %0d", job, chan_rd_group, step));
        check(chan_rd_addr == {JOB_INDEX_WIDTH'(job_slot[job]), STEP_INDEX_WIDTH'(step)}, $sformatf(
              "channel read job %0d step %0d: address %0h", job, step, chan_rd_addr));
        chan_step++;
      end
    end
  end

  // New working LLRs and hard decisions
  always @(posedge clk) begin
    if (rst_n && vnu_llr.valid) begin
      if (!slot_open || !current.bit_on) begin
        fail("LLR group outside a bit phase");
      end else begin
        automatic int job = current.bit_job;
        automatic int code = job_code[job];
        automatic int step = llr_step;
        check(vnu_llr.group == group_of(code, job, step), $sformatf(
              "LLR groups job %0d: group %p, expected step %0d", job, vnu_llr.group, step));
        for (int lane = 0; lane < LANE_COUNT; lane++) begin
          automatic int position = group_base_of(code, step) + lane;
          automatic logic signed [LLR_WIDTH-1:0] expected;
          if (position >= code_n[code]) continue;
          expected = LLR_WIDTH'(llr_out_of(job, current.bit_phase, position));
          check(vnu_llr.llr[lane] == expected, $sformatf(
                "%s position %0d: LLR %0d, expected %0d", where("LLR", job, current.bit_phase, step, lane),
                position, $signed(vnu_llr.llr[lane]), expected));
          check(vnu_llr.hard[lane] == (expected < 0), $sformatf(
                "%s position %0d: hard decision %0b", where("LLR", job, current.bit_phase, step, lane),
                position, vnu_llr.hard[lane]));
        end
        llr_step++;
      end
    end
  end

  // Hard decisions to the remainder engine, lane 15 in bit 0
  assign syn_words.ready = 1'b1;

  always @(posedge clk) begin
    if (rst_n && syn_words.valid) begin
      if (syn_job.size() == 0) begin
        fail("hard-decision word with no bit phase expecting one");
      end else begin
        automatic int job = syn_job[0];
        automatic int phase_index = syn_phase[0];
        automatic int code = job_code[job];
        automatic int step = syn_step;
        automatic logic [LANE_COUNT-1:0] expected;
        for (int bit_index = 0; bit_index < LANE_COUNT; bit_index++) begin
          automatic int position = group_base_of(code, step) + int'(LANE_COUNT) - 1 - bit_index;
          expected[bit_index] = position < code_n[code] && llr_out_of(job, phase_index, position) < 0;
        end
        check(syn_words.data == expected, $sformatf(
              "hard decisions job %0d phase %0d step %0d: %04h, expected %04h", job, phase_index, step,
              syn_words.data, expected));
        check(syn_words.first == (step == 0) && syn_words.last == (step == steps_of(code) - 1), $sformatf(
              "hard decisions job %0d phase %0d step %0d: first %0b last %0b", job, phase_index, step,
              syn_words.first, syn_words.last));
        check(syn_words.meta.job == JOB_INDEX_WIDTH'(job_slot[job]) && syn_words.meta.code == code_e'(code) &&
              syn_words.meta.shortening == POS_WIDTH'(job_shortening[job]), $sformatf(
              "hard decisions job %0d phase %0d step %0d: meta %p", job, phase_index, step, syn_words.meta));
        if (step == steps_of(code) - 1) begin
          automatic int expected_count = count_values[job_count_base[job]+phase_index];
          check(syn_words.count == BIT_COUNT_WIDTH'(expected_count), $sformatf(
                "hard decisions job %0d phase %0d: count %0d, expected %0d", job, phase_index,
                syn_words.count, expected_count));
          void'(syn_job.pop_front());
          void'(syn_phase.pop_front());
          syn_step = 0;
        end else begin
          syn_step++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && phase.done && !slot_open) fail("done outside a slot");
  end

  // Parity reports: the line unit sees no corrupted tap here, and each bundle report must be the
  // next one due, with its job's fields, in time
  function automatic void check_report(input string stream, ref report_t due[$],
                                       input logic [CONTEXT_WIDTH-1:0] context_id,
                                       input logic [JOB_INDEX_WIDTH-1:0] job,
                                       input logic [ATTEMPT_WIDTH-1:0] attempt, input store_e store,
                                       input logic bit_phase, input logic want_bit_phase,
                                       input bit in_time);
    report_t wanted;
    if (due.size() == 0) begin
      fail($sformatf("%s parity report with none due: context %0d job %0d attempt %0d store %0d",
                     stream, context_id, job, attempt, store));
      return;
    end
    wanted = due.pop_front();
    check(context_id == CONTEXT_WIDTH'(job_context[wanted.job]) &&
          job == JOB_INDEX_WIDTH'(job_slot[wanted.job]) && attempt == attempt_of(wanted.job) &&
          store == wanted.store && bit_phase == want_bit_phase, $sformatf(
          "%s parity report context %0d job %0d attempt %0d store %0d bit %b, expected job %0d",
          stream, context_id, job, attempt, store, bit_phase, wanted.job));
    check(in_time, $sformatf("%s parity report for job %0d out of time", stream, wanted.job));
  endfunction

  always @(posedge clk) begin
    if (rst_n && line_parity.valid) begin
      fail($sformatf("line parity report with clean taps: context %0d job %0d store %0d",
                     line_parity.context_id, line_parity.job, line_parity.store));
    end
    if (rst_n && acc_parity.valid) begin
      check_report("accumulator", acc_due, acc_parity.context_id, acc_parity.job,
                   acc_parity.attempt, acc_parity.store, acc_parity.bit_phase, 1'b0,
                   slot_open || cycle <= done_seen + PARITY_DRAIN);
    end
    if (rst_n && bit_parity.valid) begin
      check_report("bit", bit_due, bit_parity.context_id, bit_parity.job, bit_parity.attempt,
                   bit_parity.store, bit_parity.bit_phase, 1'b1, slot_open);
    end
  end

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    slot_open = 1'b0;
    slots_started = 0;
    syn_step = 0;
    for (int code = 0; code < int'(CODE_COUNT); code++) phase_slots[code] = 0;
    load_vectors();

    rst_n = 1'b0;
    phase.start = 1'b0;
    scramble_phase_fields();
    idle_load();
    idle_inject();
    line_slots = 0;
    bit_slots = 0;
    acc_injections = 0;
    bit_injections = 0;
    done_seen = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    fork
      run_loads();
      run_slots();
    join
    repeat (END_CYCLES) @(negedge clk);
    check(syn_job.size() == 0, $sformatf("%0d bit phases sent no or too few hard-decision words", syn_job.size()));
    check(acc_injections > 0 && bit_injections > 0, $sformatf(
          "%0d accumulator and %0d bit-phase injections made", acc_injections, bit_injections));
    check(acc_due.size() == 0 && bit_due.size() == 0, $sformatf(
          "%0d accumulator and %0d bit parity reports never came", acc_due.size(), bit_due.size()));
    $display("core_tb: %0d accumulator and %0d bit-phase injections", acc_injections, bit_injections);

    for (int code = 0; code < int'(CODE_COUNT); code++) begin
      if (phase_slots[code] != 0) begin
        $display("PHASE_CYCLES code=%0d cycles=%0d", code_n[code], phase_max[code]);
        $display("core_tb: (%0d) slots: %0d, %0d to %0d cycles from start to done", code_n[code],
                 phase_slots[code], phase_min[code], phase_max[code]);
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

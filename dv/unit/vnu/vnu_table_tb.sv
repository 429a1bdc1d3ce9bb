// Bit update alone, min-sum and table-mode phases back to back, against the reference model
module vnu_table_tb;
  import acf_pkg::*;
  import acf_phi_tables_pkg::*;

  localparam int unsigned MAX_PHASES = 256;
  localparam int unsigned GAP_MAX = 3;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned DRAIN_CYCLES = 4 * MAX_VNU_LATENCY;

  logic clk;
  logic rst_n;

  acf_svar_if svar ();
  acf_chan_if chan ();
  acf_llr_if llr ();
  acf_word_if #(.WIDTH(LANE_COUNT)) syn_words ();

  acf_vnu u_vnu (
      .clk      (clk),
      .rst_n    (rst_n),
      .svar     (svar.sink),
      .chan     (chan.sink),
      .llr      (llr.source),
      .syn_words(syn_words.source)
  );

  assign syn_words.ready = 1'b1;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Vectors: a header per phase, then per position its own sign and phi, the channel LLR, the
  // read 0 bit, the expected LLR and the q lines as acf_bund hands them over
  typedef struct {
    string       name;
    algorithm_e  algorithm;
    code_e       code;
    int unsigned shortening;
    int unsigned tau8;
    int unsigned lambda8;
    int unsigned count;
    int unsigned up;
    int unsigned base;
    int unsigned context_id;
    int unsigned job;
    int unsigned attempt;
  } phase_t;

  phase_t      phases        [$];
  bit          own_sign_data [$];
  int unsigned own_phi_data  [$];
  int          chan_data     [$];
  bit          read0_data    [$];
  int          llr_data      [$];
  svar_t       svar_data     [$];
  int unsigned svar_base     [$];

  `include "vnu_tb_checks.svh"

  task automatic read_vectors(input string path);
    int file;
    int unsigned count;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open vectors %s", path);
    expect_word(file, "phases");
    void'($fscanf(file, "%d", count));
    if (count > MAX_PHASES) $fatal(1, "vectors hold more than %0d phases", MAX_PHASES);
    repeat (count) begin
      phase_t phase;
      int unsigned algorithm;
      int unsigned code;
      expect_word(file, "phase");
      if ($fscanf(
              file,
              "%s %d %d %d %d %d %d %d",
              phase.name,
              algorithm,
              code,
              phase.shortening,
              phase.tau8,
              phase.lambda8,
              phase.count,
              phase.up
          ) != 8)
        $fatal(1, "vectors: bad phase header");
      phase.algorithm = algorithm_e'(algorithm);
      phase.code = code_e'(code);
      phase.base = llr_data.size();
      phase.context_id = $urandom_range(CONTEXT_COUNT - 1);
      phase.job = $urandom_range(FLIGHT_COUNT - 1);
      phase.attempt = $urandom_range((1 << ATTEMPT_WIDTH) - 1);
      repeat (code_n(phase.code)) begin
        int own_sign;
        int own_phi;
        int chan_llr;
        int read0;
        int expected;
        if ($fscanf(file, "%d %d %d %d %d", own_sign, own_phi, chan_llr, read0, expected) != 5)
          $fatal(1, "vectors: bad position line in %s", phase.name);
        own_sign_data.push_back(own_sign != 0);
        own_phi_data.push_back(own_phi);
        chan_data.push_back(chan_llr);
        read0_data.push_back(read0 != 0);
        llr_data.push_back(expected);
        svar_base.push_back(svar_data.size());
        repeat (code_q(phase.code)) begin
          logic [$bits(svar_t)-1:0] packed_line;
          void'($fscanf(file, "%h", packed_line));
          svar_data.push_back(svar_t'(packed_line));
        end
      end
      phases.push_back(phase);
    end
    $fclose(file);
  endtask

  function automatic group_t group_of(input phase_t phase, input int unsigned step);
    group_t group;
    group              = '0;
    group.context_id   = CONTEXT_WIDTH'(phase.context_id);
    group.job          = JOB_INDEX_WIDTH'(phase.job);
    group.attempt      = ATTEMPT_WIDTH'(phase.attempt);
    group.code         = phase.code;
    group.shortening   = POS_WIDTH'(phase.shortening);
    group.algorithm    = phase.algorithm;
    group.tau8         = SCALE_WIDTH'(phase.tau8);
    group.lambda8      = SCALE_WIDTH'(phase.lambda8);
    return with_step(group, phase.code, step);
  endfunction

  // A table-mode term below its clamp, t = S - own_phi + F(min(|sigma|, 63)) < 0
  function automatic bit below_clamp(input svar_t line, input int unsigned own_phi);
    int magnitude;
    magnitude = line.super_value < 0 ? -int'(line.super_value) : int'(line.super_value);
    if (magnitude > int'(MSG_MAG_MAX)) magnitude = int'(MSG_MAG_MAX);
    return int'(svar_phi_sum(line)) + int'(phi_forward(MSG_MAG_WIDTH'(magnitude))) < int'(own_phi);
  endfunction

  // Driver. Inputs carry noise outside valid groups, and masked lanes carry noise in their q lines,
  // own sign, own phi and channel LLR. Lines from q up stay zero, as acf_bund leaves them.
  typedef struct {
    int unsigned phase;
    int unsigned step;
  } entry_t;

  entry_t      expected_queue[$];
  int unsigned clamp_groups;
  int unsigned table_after_minsum;
  int unsigned minsum_after_table;

  function automatic void drive_idle();
    svar.valid = 1'b0;
    chan.valid = 1'b0;
    svar.group = group_t'({$urandom, $urandom});
    chan.group = svar.group;
    svar.own_sign = LANE_COUNT'($urandom);
    chan.llr = {$urandom, $urandom, $urandom};
    chan.read0 = LANE_COUNT'($urandom);
    chan.meta = word_meta_t'($urandom);
    chan.parity = LANE_COUNT'($urandom);
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      svar.own_phi[lane] = PHI_WIDTH'($urandom);
      for (int unsigned k = 0; k < MAX_Q; k++) svar.svar[lane][k] = svar_t'($urandom);
    end
  endfunction

  function automatic void drive_group(input int unsigned index, input int unsigned step);
    phase_t phase;
    bit     clamped;
    phase = phases[index];
    drive_idle();
    svar.valid = 1'b1;
    chan.valid = 1'b1;
    svar.group = group_of(phase, step);
    chan.group = svar.group;
    clamped = 1'b0;
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      int unsigned position;
      position = svar.group.group_base + lane;
      for (int unsigned k = code_q(phase.code); k < MAX_Q; k++) svar.svar[lane][k] = '0;
      if (svar.group.lane_valid[lane]) begin
        svar.own_sign[lane] = own_sign_data[phase.base+position];
        svar.own_phi[lane] = PHI_WIDTH'(own_phi_data[phase.base+position]);
        chan.llr[lane] = CHAN_LLR_WIDTH'(chan_data[phase.base+position]);
        chan.read0[lane] = read0_data[phase.base+position];
        for (int unsigned k = 0; k < code_q(phase.code); k++) begin
          svar.svar[lane][k] = svar_data[svar_base[phase.base+position]+k];
          if (phase.algorithm == ALGORITHM_TABLE &&
              below_clamp(svar.svar[lane][k], svar.own_phi[lane])) begin
            clamped = 1'b1;
          end
        end
      end
    end
    clamp_groups += clamped;
    expected_queue.push_back('{phase: index, step: step});
  endfunction

  // Monitor: every group that leaves against the model, with its word, parity and counts
  int unsigned phases_checked;
  int unsigned table_phases_checked;
  int unsigned phases_cut;

  always @(posedge clk) begin
    if (rst_n && llr.valid) begin
      if (expected_queue.size() == 0) begin
        note(1'b0, "LLR group with none expected");
      end else begin
        entry_t entry;
        phase_t phase;
        entry = expected_queue.pop_front();
        phase = phases[entry.phase];
        note(llr.group == group_of(phase, entry.step), $sformatf(
             "%s: group %0d returned as %p", phase.name, entry.step, llr.group));
        note(
            llr.meta.job == JOB_INDEX_WIDTH'(phase.job) &&
             llr.meta.attempt == ATTEMPT_WIDTH'(phase.attempt) && llr.meta.code == phase.code &&
             llr.meta.shortening == POS_WIDTH'(phase.shortening) && syn_words.meta == llr.meta &&
             syn_words.valid && syn_words.first == llr.group.first &&
             syn_words.last == llr.group.last && syn_words.raw == syn_words.data,
            $sformatf("%s: step %0d job fields and word framing", phase.name, entry.step));
        check_lanes(phase.name, llr.group, llr.llr, llr.hard, llr.parity, syn_words.data, llr_data,
                    phase.base, 1'b1);
        note(syn_words.count == (llr.group.last ? BIT_COUNT_WIDTH'(phase.count) : '0) &&
             syn_words.up == (llr.group.last ? BIT_COUNT_WIDTH'(phase.up) : '0), $sformatf(
             "%s: step %0d count %0d up %0d, expected %0d and %0d",
             phase.name,
             entry.step,
             syn_words.count,
             syn_words.up,
             llr.group.last ? phase.count : 0,
             llr.group.last ? phase.up : 0
             ));
        if (llr.group.last) begin
          phases_checked++;
          table_phases_checked += phase.algorithm == ALGORITHM_TABLE;
        end
      end
    end
  end

  // Phases in vector order, most of them right behind the one before. Halfway through, a reset
  // cuts one phase after its second group, and the phase then runs again from its start. The
  // phase before it is lost when its last group is still inside.
  initial begin
    string path;
    int unsigned reset_phase;
    bit was_reset;
    algorithm_e previous_algorithm;
    bit previous_back;
    checks = 0;
    errors = 0;
    clamp_groups = 0;
    table_after_minsum = 0;
    minsum_after_table = 0;
    phases_checked = 0;
    table_phases_checked = 0;
    phases_cut = 0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file");
    read_vectors(path);
    reset_phase = phases.size() / 2;
    was_reset = 1'b0;
    previous_back = 1'b0;
    previous_algorithm = ALGORITHM_MINSUM;

    drive_idle();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned index = 0; index < phases.size(); index++) begin
      bit gap;
      gap = $urandom_range(3) == 0;
      if (gap) begin
        drive_idle();
        repeat ($urandom_range(GAP_MAX, 1)) @(negedge clk);
      end
      if (!gap && previous_back) begin
        table_after_minsum += previous_algorithm == ALGORITHM_MINSUM &&
            phases[index].algorithm == ALGORITHM_TABLE;
        minsum_after_table += previous_algorithm == ALGORITHM_TABLE &&
            phases[index].algorithm == ALGORITHM_MINSUM;
      end
      for (int unsigned step = 0; step < code_steps(phases[index].code); step++) begin
        if (index == reset_phase && step == 2 && !was_reset) begin
          drive_idle();
          rst_n = 1'b0;
          repeat (RESET_CYCLES) @(negedge clk);
          foreach (expected_queue[entry]) begin
            phases_cut += expected_queue[entry].step + 1 == code_steps(
                phases[expected_queue[entry].phase].code
            );
          end
          expected_queue.delete();
          rst_n = 1'b1;
          was_reset = 1'b1;
          step = 0;
        end
        drive_group(index, step);
        @(negedge clk);
      end
      previous_back = 1'b1;
      previous_algorithm = phases[index].algorithm;
    end
    drive_idle();
    repeat (DRAIN_CYCLES) @(negedge clk);

    note(expected_queue.size() == 0, $sformatf("%0d groups never left", expected_queue.size()));
    note(phases_checked + phases_cut == phases.size(), $sformatf(
         "%0d of %0d phases left whole, %0d cut by the reset", phases_checked, phases.size(),
         phases_cut));
    note(table_after_minsum > 0 && minsum_after_table > 0, $sformatf(
         "%0d table phases right behind a min-sum one and %0d the reverse",
         table_after_minsum,
         minsum_after_table
         ));
    note(clamp_groups > 0, "no table-mode term reached its clamp");
    $display("vnu_table_tb: %0d phases (%0d in table mode), %0d table after min-sum and %0d the reverse with no gap, %0d groups at the clamp",
             phases_checked, table_phases_checked, table_after_minsum, minsum_after_table,
             clamp_groups);
    $display("vnu_table_tb: %0d checks, %0d errors", checks, errors);
    report("vnu_table");
    $finish;
  end

endmodule

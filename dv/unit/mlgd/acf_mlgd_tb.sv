// Unit testbench of the majority-logic decoder against vectors from the reference model

module acf_mlgd_tb;
  import acf_pkg::*;

  localparam int unsigned VECTOR_INDEX_WIDTH = 10;
  localparam int unsigned MAX_VECTORS = 2 ** VECTOR_INDEX_WIDTH;
  localparam longint unsigned CYCLE_LIMIT = 2000000;
  localparam int unsigned DRAIN_CYCLES = 40;
  localparam real MIN_BITS_PER_CYCLE = 28.0;

  // Every weight-3 pattern of the (63,45) code
  localparam int unsigned SWEEP_N = 63;
  localparam int unsigned SWEEP_WEIGHT = 3;
  localparam int unsigned SWEEP_PATTERNS = SWEEP_N * (SWEEP_N - 1) * (SWEEP_N - 2) / 6;

  typedef logic [VECTOR_INDEX_WIDTH-1:0] vector_index_t;
  typedef logic [JOB_INDEX_WIDTH-1:0] job_t;

  typedef struct packed {
    logic [WORD_WIDTH-1:0]      data;
    logic                       first;
    logic                       last;
    word_meta_t                 meta;
    logic [BIT_COUNT_WIDTH-1:0] count;
    logic [BIT_COUNT_WIDTH-1:0] up;
  } out_word_t;

  typedef struct packed {
    logic [REGION_ADDR_WIDTH-1:0] addr;
    logic [WORD_WIDTH-1:0]        data;
  } stage_write_t;

  logic clk;
  logic rst_n;

  acf_word_if words ();
  acf_word_if syn_words ();
  acf_sram_wr_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) hard_wr ();

  acf_mlgd dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .words     (words.sink),
      .syn_words (syn_words.source),
      .staging_wr(hard_wr.writer)
  );

  // Vectors
  int unsigned                      vector_count;
  code_e                            vec_code      [ MAX_VECTORS];
  logic            [ POS_WIDTH-1:0] vec_shortening[ MAX_VECTORS];
  int unsigned                      vec_words     [ MAX_VECTORS];
  int unsigned                      vec_info_words[ MAX_VECTORS];
  int unsigned                      vec_flips     [ MAX_VECTORS];
  int unsigned                      vec_up        [ MAX_VECTORS];
  logic            [WORD_WIDTH-1:0] vec_in        [ MAX_VECTORS] [MAX_WORDS];
  logic            [WORD_WIDTH-1:0] vec_raw       [ MAX_VECTORS] [MAX_WORDS];
  logic            [WORD_WIDTH-1:0] vec_out       [ MAX_VECTORS] [MAX_WORDS];
  logic            [WORD_WIDTH-1:0] vec_info      [ MAX_VECTORS] [MAX_WORDS];

  // Scoreboard, written by the monitor only
  out_word_t                        expect_out    [           $];
  stage_write_t                     expect_stage  [           $];
  int unsigned                      errors;
  int unsigned                      checks;
  longint unsigned                  cycle;
  longint unsigned                  last_out_cycle[           $];
  longint unsigned                  last_in_cycle;
  int unsigned                      words_due     [FLIGHT_COUNT];
  int unsigned                      writes_due    [FLIGHT_COUNT];
  job_t                             next_job;
  bit                               random_ready;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // One section of a vector file: a count, then the vectors
  function automatic int unsigned load_section(int fd, string path, int unsigned base);
    int unsigned                    count;
    logic          [CODE_WIDTH-1:0] code;
    vector_index_t                  index;
    if ($fscanf(fd, "%d", count) != 1 || base + count > MAX_VECTORS) begin
      $fatal(1, "bad vector count in %s", path);
    end
    for (int unsigned v = 0; v < count; v++) begin
      index = vector_index_t'(base + v);
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d",
              code,
              vec_shortening[index],
              vec_words[index],
              vec_info_words[index],
              vec_flips[index],
              vec_up[index]
          ) != 6) begin
        $fatal(1, "bad header of vector %0d in %s", v, path);
      end
      vec_code[index] = code_e'(code);
      for (int unsigned w = 0; w < vec_words[index]; w++) begin
        void'($fscanf(fd, "%h", vec_in[index][w]));
      end
      for (int unsigned w = 0; w < vec_words[index]; w++) begin
        void'($fscanf(fd, "%h", vec_raw[index][w]));
      end
      for (int unsigned w = 0; w < vec_words[index]; w++) begin
        void'($fscanf(fd, "%h", vec_out[index][w]));
      end
      for (int unsigned w = 0; w < vec_info_words[index]; w++) begin
        if ($fscanf(fd, "%h", vec_info[index][w]) != 1) begin
          $fatal(1, "vector %0d of %s is cut short", v, path);
        end
      end
    end
    return count;
  endfunction

  function automatic int open_vectors(string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    return fd;
  endfunction

  function automatic word_meta_t meta_of(vector_index_t v, job_t job);
    word_meta_t meta;
    meta.job = job;
    // The hard path always sends attempt 0, but any value must pass through unchanged
    meta.attempt = ATTEMPT_WIDTH'(v);
    meta.code = vec_code[v];
    meta.shortening = vec_shortening[v];
    return meta;
  endfunction

  // Expected words and staging writes of one vector
  function automatic void expect_vector(vector_index_t v, job_t job, int unsigned flips,
                                        int unsigned up);
    out_word_t    word;
    stage_write_t write;
    for (int unsigned w = 0; w < vec_words[v]; w++) begin
      word.data  = vec_out[v][w];
      word.first = w == 0;
      word.last  = w == vec_words[v] - 1;
      word.meta  = meta_of(v, job);
      word.count = BIT_COUNT_WIDTH'(flips);
      word.up    = BIT_COUNT_WIDTH'(up);
      expect_out.push_back(word);
      words_due[job]++;
    end
    for (int unsigned w = 0; w < vec_info_words[v]; w++) begin
      write.addr = {job, WORD_INDEX_WIDTH'(w)};
      write.data = vec_info[v][w];
      expect_stage.push_back(write);
      writes_due[job]++;
    end
  endfunction

  task automatic idle_inputs();
    words.valid = 1'b0;
    words.data  = 'x;
    words.raw   = 'x;
    words.first = 1'bx;
    words.last  = 1'bx;
    words.meta  = 'x;
    words.count = 'x;
    words.up    = 'x;
  endtask

  // Job indices are reused only once the previous job's words and writes are all out
  task automatic drive_vector(vector_index_t v, bit gaps);
    drive_errors(v, gaps, '{default: '0}, '{default: '0}, vec_flips[v], vec_up[v]);
  endtask

  // A vector with extra bit errors (masks over its aligned and raw words) and the flips and up
  // errors they cost
  task automatic drive_errors(
      vector_index_t v, bit gaps, input logic [WORD_WIDTH-1:0] error_in[MAX_WORDS],
      input logic [WORD_WIDTH-1:0] error_raw[MAX_WORDS], int unsigned flips, int unsigned up);
    job_t job;
    job = next_job;
    next_job++;
    while (words_due[job] != 0 || writes_due[job] != 0) begin
      @(posedge clk);
      #1;
    end
    expect_vector(v, job, flips, up);
    for (int unsigned w = 0; w < vec_words[v]; w++) begin
      if (gaps && $urandom_range(0, 3) == 0) begin
        idle_inputs();
        repeat ($urandom_range(1, 4)) @(posedge clk);
        #1;
      end
      words.valid = 1'b1;
      words.data  = vec_in[v][w] ^ error_in[w];
      words.raw   = vec_raw[v][w] ^ error_raw[w];
      words.first = w == 0;
      words.last  = w == vec_words[v] - 1;
      words.meta  = meta_of(v, job);
      words.count = '0;
      words.up    = '0;
      do @(posedge clk); while (!words.ready);
      last_in_cycle = cycle;
      #1;
    end
    idle_inputs();
  endtask

  // Remainder unit side
  task automatic check_output();
    out_word_t seen;
    out_word_t wanted;
    seen.data  = syn_words.data;
    seen.first = syn_words.first;
    seen.last  = syn_words.last;
    seen.meta  = syn_words.meta;
    seen.count = syn_words.count;
    seen.up    = syn_words.up;
    if (expect_out.size() == 0) begin
      $error("unexpected output word %h", seen.data);
      errors++;
      return;
    end
    wanted = expect_out.pop_front();
    words_due[wanted.meta.job]--;
    // count and up are defined on the last word only
    if (!wanted.last) begin
      seen.count = wanted.count;
      seen.up    = wanted.up;
    end
    checks++;
    if (seen != wanted) begin
      $error(
          "output word %h first %b last %b meta %h count %0d up %0d, expected %h %b %b %h %0d %0d",
          seen.data, seen.first, seen.last, seen.meta, seen.count, seen.up, wanted.data,
          wanted.first, wanted.last, wanted.meta, wanted.count, wanted.up);
      errors++;
    end
    if (seen.last) begin
      last_out_cycle.push_back(cycle);
    end
  endtask

  // Hard staging side
  task automatic check_staging();
    stage_write_t wanted;
    if (expect_stage.size() == 0) begin
      $error("unexpected staging write %h at %h", hard_wr.data, hard_wr.addr);
      errors++;
      return;
    end
    wanted = expect_stage.pop_front();
    writes_due[wanted.addr[REGION_ADDR_WIDTH-1-:JOB_INDEX_WIDTH]]--;
    checks++;
    if (hard_wr.addr != wanted.addr || hard_wr.data != wanted.data) begin
      $error("staging write: got %h at %h, expected %h at %h", hard_wr.data, hard_wr.addr,
             wanted.data, wanted.addr);
      errors++;
    end
  endtask

  // Monitor
  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    syn_words.ready = 1'b0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > CYCLE_LIMIT) begin
        $error("timeout after %0d cycles, %0d words and %0d staging writes outstanding", cycle,
               expect_out.size(), expect_stage.size());
        $finish;
      end
      if (rst_n && syn_words.valid && syn_words.ready) begin
        check_output();
      end
      if (rst_n && hard_wr.valid) begin
        check_staging();
      end
      syn_words.ready <= random_ready ? ($urandom_range(0, 9) < 7) : 1'b1;
    end
  end

  // Every weight-3 pattern on the sweep codewords in turn, which must all decode to the codeword with
  // three flips. The up errors are the pattern's positions where the codeword holds a 1.
  task automatic sweep_weight_3(int unsigned base, int unsigned count,
                                output int unsigned patterns);
    logic          [WORD_WIDTH-1:0] error_in [   MAX_WORDS];
    logic          [WORD_WIDTH-1:0] error_raw[   MAX_WORDS];
    int unsigned                    positions[SWEEP_WEIGHT];
    int unsigned                    pad;
    int unsigned                    up;
    vector_index_t                  v;
    patterns = 0;
    // Plain loop variables, because Verilator takes no array element as one
    for (int unsigned first = 0; first < SWEEP_N; first++) begin
      for (int unsigned second = first + 1; second < SWEEP_N; second++) begin
        for (int unsigned third = second + 1; third < SWEEP_N; third++) begin
          positions = '{first, second, third};
          v = vector_index_t'(base + patterns % count);
          pad = vec_words[v] * WORD_WIDTH - SWEEP_N;
          error_in = '{default: '0};
          error_raw = '{default: '0};
          up = 0;
          foreach (positions[e]) begin
            error_in[(positions[e]+pad)/WORD_WIDTH][(positions[e]+pad)%WORD_WIDTH] = 1'b1;
            error_raw[positions[e]/WORD_WIDTH][positions[e]%WORD_WIDTH] = 1'b1;
            up += vec_raw[v][positions[e]/WORD_WIDTH][positions[e]%WORD_WIDTH];
          end
          drive_errors(v, 1'b0, error_in, error_raw, SWEEP_WEIGHT, up);
          patterns++;
        end
      end
    end
  endtask

  task automatic drain();
    while (expect_out.size() != 0 || expect_stage.size() != 0) begin
      @(posedge clk);
    end
    repeat (DRAIN_CYCLES) @(posedge clk);
    #1;
  endtask

  initial begin
    string       vector_path;
    string       stream_path;
    int unsigned stream_base;
    int unsigned stream_count;
    int unsigned sweep_base;
    int unsigned sweep_count;
    int unsigned sweep_patterns;
    int unsigned checks_before;
    int unsigned errors_before;
    int          fd;
    int unsigned run_errors;
    real         cycles_per_word;
    real         bits_per_cycle;

    run_errors = 0;
    next_job = '0;
    words_due = '{default: 0};
    writes_due = '{default: 0};
    random_ready = 1'b1;
    rst_n = 1'b0;
    idle_inputs();
    if (!$value$plusargs("vectors=%s", vector_path)) begin
      $fatal(1, "give +vectors=FILE from gen_vectors.py");
    end
    if (!$value$plusargs("throughput=%s", stream_path)) begin
      $fatal(1, "give +throughput=FILE from gen_vectors.py");
    end
    fd = open_vectors(vector_path);
    vector_count = load_section(fd, vector_path, 0);
    sweep_base = vector_count;
    sweep_count = load_section(fd, vector_path, sweep_base);
    $fclose(fd);
    fd = open_vectors(stream_path);
    stream_base = sweep_base + sweep_count;
    stream_count = load_section(fd, stream_path, stream_base);
    $fclose(fd);
    if (sweep_count == 0) begin
      $fatal(1, "%s holds no codewords for the weight-3 sweep", vector_path);
    end
    for (int unsigned v = sweep_base; v < sweep_base + sweep_count; v++) begin
      if (vec_code[v] != CODE_63_45 || vec_shortening[v] != '0 || vec_flips[v] != 0 ||
          vec_up[v] != 0) begin
        $fatal(1, "sweep codeword %0d is not an unshortened (63,45) codeword", v - sweep_base);
      end
    end
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // Functional vectors with gaps on both sides
    for (int unsigned v = 0; v < vector_count; v++) begin
      drive_vector(vector_index_t'(v), 1'b1);
    end
    drain();
    $display("functional: %0d vectors, %0d checks, %0d errors", vector_count, checks, errors);

    // Weight floor(J1/2) exhaustively, with the sink always ready
    random_ready  = 1'b0;
    checks_before = checks;
    errors_before = errors;
    sweep_weight_3(sweep_base, sweep_count, sweep_patterns);
    drain();
    random_ready = 1'b1;
    $display("weight 3 on (63,45): %0d patterns over %0d codewords, %0d checks, %0d errors",
             sweep_patterns, sweep_count, checks - checks_before, errors - errors_before);
    if (sweep_patterns != SWEEP_PATTERNS) begin
      $error("weight-3 sweep ran %0d patterns, expected %0d", sweep_patterns, SWEEP_PATTERNS);
      run_errors++;
    end
    if (checks - checks_before !=
        sweep_patterns * (vec_words[sweep_base] + vec_info_words[sweep_base])) begin
      $error("weight-3 sweep made %0d checks for %0d patterns", checks - checks_before,
             sweep_patterns);
      run_errors++;
    end

    // Reset while a word is decoded, then the stream starts clean
    drive_vector('0, 1'b0);
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b0;
    expect_out.delete();
    expect_stage.delete();
    words_due  = '{default: 0};
    writes_due = '{default: 0};
    @(posedge clk);
    #1 rst_n = 1'b1;

    // Back-to-back (1023,813) words with the sink always ready
    random_ready = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    last_out_cycle.delete();
    for (int unsigned v = 0; v < stream_count; v++) begin
      drive_vector(vector_index_t'(stream_base + v), 1'b0);
    end
    drain();
    if (unsigned'(last_out_cycle.size()) != stream_count || stream_count < 2) begin
      $error("back-to-back run finished %0d of %0d words", last_out_cycle.size(), stream_count);
      run_errors++;
    end else begin
      cycles_per_word = real'(last_out_cycle[stream_count-1] - last_out_cycle[0]) /
          real'(stream_count - 1);
      bits_per_cycle = real'(code_n(CODE_1023_813)) / cycles_per_word;
      $display("back-to-back (1023,813): %0.2f cycles per codeword, %0.2f code bits per cycle",
               cycles_per_word, bits_per_cycle);
      $display("last input word to last output word: %0d cycles",
               last_out_cycle[stream_count-1] - last_in_cycle);
      if (bits_per_cycle < MIN_BITS_PER_CYCLE) begin
        $error("throughput %0.2f code bits per cycle is below %0.1f", bits_per_cycle,
               MIN_BITS_PER_CYCLE);
        run_errors++;
      end
    end

    run_errors += errors + dut.u_chk.failures;
    if (run_errors == 0 && checks > 0) begin
      $display("%0d checks passed", checks);
      $display("TEST PASSED mlgd");
    end else begin
      $error("TEST FAILED mlgd: %0d errors in %0d checks", run_errors, checks);
    end
    $finish;
  end

endmodule

// Encoder unit testbench
module enc_tb;
  import acf_pkg::*;


  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned RESET_AFTER_JOB = 37;
  localparam int unsigned RESET_WORD = 3;
  localparam real MIN_BITS_PER_CYCLE = 28.0;

  logic clk;
  logic rst_n;

  acf_word_if words ();
  acf_sram_wr_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) staging_wr ();
  acf_verdict_if done ();

  acf_enc u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .words     (words.sink),
      .staging_wr(staging_wr.writer),
      .done      (done.source)
  );

  // Vectors, one header per job and flat word lists
  int unsigned job_phase[$];
  int unsigned job_code[$];
  int unsigned job_shortening[$];
  int unsigned job_in_words[$];
  int unsigned job_out_words[$];
  int unsigned job_in_base[$];
  int unsigned job_out_base[$];
  logic [WORD_WIDTH-1:0] in_data[$];
  logic [WORD_WIDTH-1:0] in_raw[$];
  logic [WORD_WIDTH-1:0] out_words[$];

  // Scoreboard
  logic [WORD_WIDTH-1:0] region_data[FLIGHT_COUNT][MAX_WORDS];
  int unsigned region_writes[FLIGHT_COUNT];
  logic [MAX_WORDS-1:0] region_written[FLIGHT_COUNT];
  int unsigned pending_jobs[$];
  int unsigned started_jobs;
  int unsigned finished_jobs;
  int unsigned dropped_jobs;
  int unsigned checks;
  int unsigned errors;
  longint unsigned cycle;
  longint unsigned stream_start[$];
  int unsigned reset_job;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic load_vectors();
    string path;
    int fd;
    int unsigned header[5];
    logic [WORD_WIDTH-1:0] data;
    logic [WORD_WIDTH-1:0] raw;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors=<file> given");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, "%d %d %d %d %d", header[0], header[1], header[2], header[3], header[4]
    ) == 5) begin
      job_phase.push_back(header[0]);
      job_code.push_back(header[1]);
      job_shortening.push_back(header[2]);
      job_in_words.push_back(header[3]);
      job_out_words.push_back(header[4]);
      job_in_base.push_back(in_data.size());
      job_out_base.push_back(out_words.size());
      for (int unsigned index = 0; index < header[3]; index++) begin
        if ($fscanf(fd, "%h %h", data, raw) != 2) $fatal(1, "short information list in %s", path);
        in_data.push_back(data);
        in_raw.push_back(raw);
      end
      for (int unsigned index = 0; index < header[4]; index++) begin
        if ($fscanf(fd, "%h", data) != 1) $fatal(1, "short codeword list in %s", path);
        out_words.push_back(data);
      end
    end
    $fclose(fd);
    if (job_phase.size() == 0) $fatal(1, "no jobs in %s", path);
  endtask

  // Inputs change on the falling edge so every process samples them settled at the rising edge
  task automatic idle_source();
    words.valid = 1'b0;
    words.data  = 'x;
    words.raw   = 'x;
    words.first = 1'b0;
    words.last  = 1'b0;
    words.meta  = 'x;
    words.count = '0;
  endtask

  task automatic send_word(input int unsigned job, input int unsigned index);
    word_meta_t meta;
    logic accepted;
    meta.job = JOB_INDEX_WIDTH'(job % FLIGHT_COUNT);
    meta.attempt = '0;
    meta.code = code_e'(job_code[job]);
    meta.shortening = POS_WIDTH'(job_shortening[job]);
    @(negedge clk);
    words.valid = 1'b1;
    words.data  = in_data[job_in_base[job]+index];
    words.raw   = in_raw[job_in_base[job]+index];
    words.first = index == 0;
    words.last  = index == job_in_words[job] - 1;
    words.meta  = meta;
    do begin
      #1 accepted = words.ready;
      @(posedge clk);
      if (!accepted) @(negedge clk);
    end while (!accepted);
  endtask

  task automatic pause(input int unsigned cycles);
    @(negedge clk);
    idle_source();
    repeat (cycles) @(posedge clk);
  endtask

  // Apply reset in the middle of one job; everything in the encoder is abandoned
  task automatic mid_job_reset();
    @(negedge clk);
    idle_source();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic drive();
    for (int unsigned job = 0; job < job_phase.size(); job++) begin
      for (int unsigned index = 0; index < job_in_words[job]; index++) begin
        if (job == reset_job && index == RESET_WORD) begin
          mid_job_reset();
          break;
        end
        if (job_phase[job] == 0 && $urandom_range(0, 3) == 0) pause($urandom_range(1, 4));
        send_word(job, index);
      end
    end
    pause(1);
  endtask

  // Writes are only allowed into the region of a job the encoder has started and not completed
  function automatic bit region_busy(logic [JOB_INDEX_WIDTH-1:0] region);
    foreach (pending_jobs[index]) begin
      if (JOB_INDEX_WIDTH'(pending_jobs[index] % FLIGHT_COUNT) === region) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Watch the handshake, the staging port and the completions
  always @(posedge clk) begin
    logic [ JOB_INDEX_WIDTH-1:0] write_region;
    logic [WORD_INDEX_WIDTH-1:0] write_word;
    if (!rst_n) begin
      dropped_jobs += pending_jobs.size();
      pending_jobs.delete();
    end else begin
      if (words.valid && words.ready && words.first) begin
        region_writes[words.meta.job]  = 0;
        region_written[words.meta.job] = '0;
        if (job_phase[started_jobs] == 1) stream_start.push_back(cycle);
        pending_jobs.push_back(started_jobs);
        started_jobs++;
      end
      if ($isunknown(staging_wr.valid)) fail("staging write enable unknown");
      if (staging_wr.valid) begin
        write_region = staging_wr.addr[REGION_ADDR_WIDTH-1-:JOB_INDEX_WIDTH];
        write_word   = staging_wr.addr[WORD_INDEX_WIDTH-1:0];
        if (!region_busy(write_region)) begin
          fail($sformatf(
               "cycle %0d: staging write to region %0h with no job of it in the encoder",
               cycle,
               write_region
               ));
        end
        region_data[write_region][write_word] = staging_wr.data;
        region_writes[write_region]++;
        region_written[write_region][write_word] = 1'b1;
      end
      if (done.valid) check_done();
    end
  end

  task automatic check_done();
    int unsigned job;
    int unsigned region;
    if (pending_jobs.size() == 0) begin
      fail("completion with no job outstanding");
      return;
    end
    job = pending_jobs.pop_front();
    region = job % FLIGHT_COUNT;
    checks++;
    if (done.job != JOB_INDEX_WIDTH'(region))
      fail($sformatf("job %0d: completion names region %0d", job, done.job));
    if (!done.zero || done.corrected != '0 || done.attempt != '0)
      fail($sformatf(
           "job %0d: completion zero %0b corrected %0d attempt %0d",
           job,
           done.zero,
           done.corrected,
           done.attempt
           ));
    if (region_writes[region] != job_out_words[job])
      fail($sformatf(
           "job %0d: %0d staging writes, expected %0d",
           job,
           region_writes[region],
           job_out_words[job]
           ));
    for (int unsigned index = 0; index < job_out_words[job]; index++) begin
      if (!region_written[region][index] ||
          region_data[region][index] !== out_words[job_out_base[job]+index]) begin
        fail($sformatf(
             "job %0d code %0d s %0d word %0d: got %08h expected %08h",
             job,
             job_code[job],
             job_shortening[job],
             index,
             region_data[region][index],
             out_words[job_out_base[job]+index]
             ));
      end
    end
    finished_jobs++;
  endtask

  initial begin
    real cycles_per_codeword;
    longint unsigned stream_cycles;
    cycle = 0;
    started_jobs = 0;
    finished_jobs = 0;
    dropped_jobs = 0;
    checks = 0;
    errors = 0;
    load_vectors();
    // Cut the first long enough job after RESET_AFTER_JOB
    reset_job = RESET_AFTER_JOB;
    while (reset_job < job_phase.size() && job_in_words[reset_job] <= RESET_WORD + 1) reset_job++;
    if (reset_job >= job_phase.size() || job_phase[reset_job] != 0) begin
      $fatal(1, "no job to cut by reset");
    end
    idle_source();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        drive();
        repeat (20) @(posedge clk);
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        fail("watchdog: encoder stopped");
      end
    join_any
    disable fork;

    // Only the job cut by reset goes without a completion
    if (finished_jobs + 1 != job_phase.size() || dropped_jobs != 1) begin
      fail($sformatf(
           "%0d of %0d jobs completed, %0d dropped by reset",
           finished_jobs,
           job_phase.size(),
           dropped_jobs
           ));
    end
    if (stream_start.size() < 2) begin
      fail("no back-to-back stream to measure");
    end else begin
      stream_cycles = stream_start[$] - stream_start[0];
      cycles_per_codeword = real'(stream_cycles) / real'(stream_start.size() - 1);
      $display("enc_tb: %0d back-to-back (1023,813) encodes", stream_start.size());
      $display("enc_tb: %0.2f cycles per codeword, %0.2f code bits per cycle", cycles_per_codeword,
               1023.0 / cycles_per_codeword);
      if (1023.0 / cycles_per_codeword < MIN_BITS_PER_CYCLE)
        fail("encoder below 28 code bits per cycle");
    end
    $display("enc_tb: %0d jobs started, %0d checked, %0d errors", started_jobs, checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED enc_tb");
    else $display("TEST FAILED enc_tb");
    $finish;
  end

endmodule

// Stimulus and verdict check for one remainder engine
module syn_tb_engine
  import acf_pkg::*;
#(
    parameter int unsigned WIDTH = WORD_WIDTH,
    parameter string NAME = "hard",
    parameter bit GAPS_TO_END = 1'b0,
    parameter bit ONE_ATTEMPT = 1'b0
) (
    input logic clk,
    input logic rst_n,

           acf_word_if.source  words,
           acf_verdict_if.sink verdict,
    output logic               finished,
    output int unsigned        checks,
    output int unsigned        errors,
    output int unsigned        jobs,
    output int unsigned        cut,
    output int unsigned        flushed,
    output int unsigned        back_to_back
);

  typedef struct {
    int unsigned job;
    logic [JOB_INDEX_WIDTH-1:0] region;
    logic [ATTEMPT_WIDTH-1:0] attempt;
    logic zero;
    logic [BIT_COUNT_WIDTH-1:0] count;
    logic [BIT_COUNT_WIDTH-1:0] up;
  } expect_t;

  int unsigned job_code[$];
  int unsigned job_shortening[$];
  logic job_zero[$];
  int unsigned job_count[$];
  int unsigned job_up[$];
  int unsigned job_words[$];
  int unsigned job_base[$];
  logic [WIDTH-1:0] word_list[$];
  expect_t expected[$];
  int unsigned drive_job;
  logic [ATTEMPT_WIDTH-1:0] drive_attempt;
  bit reset_seen;

  task automatic fail(input string message);
    errors++;
    $error("%s engine: %s", NAME, message);
  endtask

  task automatic load_vectors();
    string path;
    int fd;
    int unsigned header[7];
    logic [WORD_WIDTH-1:0] wide;
    logic [LANE_COUNT-1:0] narrow;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors=<file> given");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d",
        header[0],
        header[1],
        header[2],
        header[3],
        header[4],
        header[5],
        header[6]
    ) == 7) begin
      job_code.push_back(header[0]);
      job_shortening.push_back(header[1]);
      job_zero.push_back(header[2] != 0);
      job_count.push_back(header[3]);
      job_up.push_back(header[4]);
      job_words.push_back(WIDTH == WORD_WIDTH ? header[5] : header[6]);
      job_base.push_back(word_list.size());
      for (int unsigned index = 0; index < header[5]; index++) begin
        if ($fscanf(fd, "%h", wide) != 1) $fatal(1, "short word list in %s", path);
        if (WIDTH == WORD_WIDTH) word_list.push_back(WIDTH'(wide));
      end
      for (int unsigned index = 0; index < header[6]; index++) begin
        if ($fscanf(fd, "%h", narrow) != 1) $fatal(1, "short word list in %s", path);
        if (WIDTH == LANE_COUNT) word_list.push_back(WIDTH'(narrow));
      end
    end
    $fclose(fd);
    if (job_code.size() == 0) $fatal(1, "no jobs in %s", path);
  endtask

  // Inputs change on the falling edge so every process samples them settled at the rising edge
  task automatic idle_source();
    words.valid = 1'b0;
    words.data  = 'x;
    words.raw   = 'x;
    words.first = 1'b0;
    words.last  = 1'b0;
    words.meta  = 'x;
    words.count = 'x;
    words.up    = 'x;
  endtask

  // Returns 0 when reset cut the job short
  task automatic send_job(input int unsigned job, input bit gaps, output bit sent);
    word_meta_t meta;
    logic accepted;
    meta.job = JOB_INDEX_WIDTH'(job % FLIGHT_COUNT);
    meta.attempt = ONE_ATTEMPT ? '0 : ATTEMPT_WIDTH'($urandom);
    meta.code = code_e'(job_code[job]);
    meta.shortening = POS_WIDTH'(job_shortening[job]);
    sent = 1'b0;
    for (int unsigned index = 0; index < job_words[job]; index++) begin
      if (gaps && $urandom_range(0, 3) == 0) begin
        @(negedge clk);
        idle_source();
        repeat ($urandom_range(1, 3)) @(posedge clk);
      end
      if (!rst_n || reset_seen) return;
      @(negedge clk);
      drive_job = job;
      drive_attempt = meta.attempt;
      words.valid = 1'b1;
      words.data = word_list[job_base[job]+index];
      words.raw = 'x;
      words.first = index == 0;
      words.last = index == job_words[job] - 1;
      words.meta = meta;
      words.count = index == job_words[job] - 1 ? BIT_COUNT_WIDTH'(job_count[job]) : 'x;
      words.up = index == job_words[job] - 1 ? BIT_COUNT_WIDTH'(job_up[job]) : 'x;
      do begin
        #1 accepted = words.ready;
        @(posedge clk);
        if (!accepted) @(negedge clk);
      end while (!accepted);
      if (!rst_n || reset_seen) begin
        @(negedge clk);
        idle_source();
        return;
      end
    end
    sent = 1'b1;
  endtask

  // Jobs in the first half come with random gaps, the rest back to back
  initial begin
    bit sent;
    reset_seen = 1'b0;
    finished = 1'b0;
    cut = 0;
    load_vectors();
    jobs = job_code.size();
    idle_source();
    @(posedge clk);
    wait (rst_n);
    reset_seen = 1'b0;
    for (int unsigned job = 0; job < job_code.size(); job++) begin
      send_job(job, GAPS_TO_END || job < job_code.size() / 2, sent);
      if (!sent) begin
        cut++;
        wait (rst_n);
        reset_seen = 1'b0;
      end
    end
    @(negedge clk);
    idle_source();
    repeat (8) @(posedge clk);
    finished = 1'b1;
  end

  initial begin
    checks       = 0;
    errors       = 0;
    flushed      = 0;
    back_to_back = 0;
  end

  // A job whose first word is taken in the cycle after the last word of a job with another index
  // or attempt
  logic                       last_taken;
  logic [JOB_INDEX_WIDTH-1:0] last_region;
  logic [  ATTEMPT_WIDTH-1:0] last_attempt;

  always @(posedge clk) begin
    if (rst_n && words.valid && words.ready && words.first && last_taken &&
        {words.meta.job, words.meta.attempt} != {last_region, last_attempt}) begin
      back_to_back++;
    end
    last_taken   <= rst_n && words.valid && words.ready && words.last;
    last_region  <= words.meta.job;
    last_attempt <= words.meta.attempt;
  end

  always @(posedge clk) begin
    expect_t entry;
    if (!rst_n) begin
      reset_seen = 1'b1;
      flushed += expected.size();
      expected.delete();
    end else begin
      if (words.valid && words.ready && words.last) begin
        entry.job = drive_job;
        entry.region = words.meta.job;
        entry.attempt = drive_attempt;
        entry.zero = job_zero[drive_job];
        entry.count = words.count;
        entry.up = words.up;
        expected.push_back(entry);
      end
      if (verdict.valid) begin
        if (expected.size() == 0) begin
          fail("verdict with no job outstanding");
        end else begin
          entry = expected.pop_front();
          checks++;
          if (verdict.job != entry.region || verdict.attempt !== entry.attempt ||
              verdict.zero !== entry.zero || verdict.corrected !== entry.count ||
              verdict.up !== entry.up) begin
            fail($sformatf(
                 {
                   "job %0d code %0d s %0d: verdict job %0d attempt %0d zero %0b count %0d up %0d, ",
                   "expected %0d %0d %0b %0d %0d"
                 },
                 entry.job,
                 job_code[entry.job],
                 job_shortening[entry.job],
                 verdict.job,
                 verdict.attempt,
                 verdict.zero,
                 verdict.corrected,
                 verdict.up,
                 entry.region,
                 entry.attempt,
                 entry.zero,
                 entry.count,
                 entry.up
                 ));
          end
        end
      end
    end
  end

endmodule

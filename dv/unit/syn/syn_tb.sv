// Remainder unit testbench: all three engines at once, with a reset in mid-traffic
module syn_tb;
  import acf_pkg::*;


  localparam int unsigned ENGINE_COUNT = 3;
  localparam int unsigned RESET_CYCLE = 1000;
  localparam int unsigned WATCHDOG_CYCLES = 100_000;

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  acf_word_if hard_words ();
  acf_word_if #(.WIDTH(LANE_COUNT)) soft_words ();
  acf_word_if #(.WIDTH(LANE_COUNT)) load_words ();
  acf_verdict_if hard_verdict ();
  acf_verdict_if soft_verdict ();
  acf_verdict_if load_verdict ();

  logic [ENGINE_COUNT-1:0] finished;
  int unsigned checks[ENGINE_COUNT];
  int unsigned errors[ENGINE_COUNT];
  int unsigned jobs[ENGINE_COUNT];
  int unsigned cut[ENGINE_COUNT];
  int unsigned flushed[ENGINE_COUNT];
  int unsigned back_to_back[ENGINE_COUNT];

  acf_syn u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .hard_words  (hard_words.sink),
      .hard_verdict(hard_verdict.source),
      .soft_words  (soft_words.sink),
      .soft_verdict(soft_verdict.source),
      .load_words  (load_words.sink),
      .load_verdict(load_verdict.source)
  );

  syn_tb_engine #(
      .WIDTH      (WORD_WIDTH),
      .NAME       ("hard"),
      .ONE_ATTEMPT(1'b1)
  ) u_hard (
      .clk         (clk),
      .rst_n       (rst_n),
      .words       (hard_words.source),
      .verdict     (hard_verdict.sink),
      .finished    (finished[0]),
      .checks      (checks[0]),
      .errors      (errors[0]),
      .jobs        (jobs[0]),
      .cut         (cut[0]),
      .flushed     (flushed[0]),
      .back_to_back(back_to_back[0])
  );

  syn_tb_engine #(
      .WIDTH(LANE_COUNT),
      .NAME ("soft")
  ) u_soft (
      .clk         (clk),
      .rst_n       (rst_n),
      .words       (soft_words.source),
      .verdict     (soft_verdict.sink),
      .finished    (finished[1]),
      .checks      (checks[1]),
      .errors      (errors[1]),
      .jobs        (jobs[1]),
      .cut         (cut[1]),
      .flushed     (flushed[1]),
      .back_to_back(back_to_back[1])
  );

  syn_tb_engine #(
      .WIDTH      (LANE_COUNT),
      .NAME       ("load"),
      .GAPS_TO_END(1'b1)
  ) u_load (
      .clk         (clk),
      .rst_n       (rst_n),
      .words       (load_words.source),
      .verdict     (load_verdict.sink),
      .finished    (finished[2]),
      .checks      (checks[2]),
      .errors      (errors[2]),
      .jobs        (jobs[2]),
      .cut         (cut[2]),
      .flushed     (flushed[2]),
      .back_to_back(back_to_back[2])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    int unsigned total_checks;
    int unsigned total_errors;
    cycle = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Reset while every engine is inside a job
    repeat (RESET_CYCLE) @(posedge clk);
    while (!(hard_words.valid && !hard_words.first && soft_words.valid && !soft_words.first &&
             load_words.valid && !load_words.first)) begin
      @(posedge clk);
      if (cycle > longint'(WATCHDOG_CYCLES)) $fatal(1, "no cycle with every engine inside a job");
    end
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    fork
      wait (&finished);
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $error("watchdog: remainder unit stopped");
      end
    join_any
    disable fork;

    total_checks = 0;
    total_errors = 0;
    for (int unsigned engine = 0; engine < ENGINE_COUNT; engine++) begin
      $display("syn_tb: engine %0d checked %0d of %0d jobs, %0d back to back", engine,
               checks[engine], jobs[engine], back_to_back[engine]);
      $display("syn_tb: engine %0d had %0d cut and %0d flushed by reset, %0d errors", engine,
               cut[engine], flushed[engine], errors[engine]);
      total_checks += checks[engine];
      total_errors += errors[engine];
      if (!finished[engine]) begin
        total_errors++;
        $error("engine %0d did not finish", engine);
      end
      // Reset may take at most the job it cut and the ones still in the pipeline
      if (checks[engine] + cut[engine] + flushed[engine] != jobs[engine] ||
          cut[engine] + flushed[engine] > 2 || checks[engine] == 0) begin
        total_errors++;
        $error("engine %0d: jobs unaccounted for", engine);
      end
    end
    // The iterative engine takes a bit phase's first group right after the last of another job
    if (back_to_back[1] == 0) begin
      total_errors++;
      $error("no soft job followed another with no gap");
    end
    if (total_errors == 0 && total_checks > 0) $display("TEST PASSED syn_tb");
    else $display("TEST FAILED syn_tb");
    $finish;
  end

endmodule

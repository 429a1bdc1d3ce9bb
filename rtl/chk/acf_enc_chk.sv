// Assertions for acf_enc
module acf_enc_chk
  import acf_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               word_valid,
    input logic                               word_ready,
    input logic       [       WORD_WIDTH-1:0] word_data,
    input logic       [       WORD_WIDTH-1:0] word_raw,
    input logic                               word_first,
    input logic                               word_last,
    input word_meta_t                         word_meta,
    input logic                               write_valid,
    input logic       [REGION_ADDR_WIDTH-1:0] write_addr,
    input logic                               done_valid,
    input logic       [  JOB_INDEX_WIDTH-1:0] done_job,

    // Bound with the unit's own modport, which the checker only reads
    acf_verdict_if.source done
);

  localparam int unsigned DONE_LATENCY_MAX = 11;

  logic                                                  word_take;
  logic                                                  pass_open;
  word_meta_t                                            pass_meta;
  logic       [  WORD_INDEX_WIDTH:0]                     pass_words;
  logic       [    FLIGHT_COUNT-1:0]                     job_open;
  logic       [    FLIGHT_COUNT-1:0][WORD_INDEX_WIDTH:0] job_total;
  logic       [    FLIGHT_COUNT-1:0][WORD_INDEX_WIDTH:0] job_writes;
  logic       [ JOB_INDEX_WIDTH-1:0]                     write_job;
  logic       [WORD_INDEX_WIDTH-1:0]                     write_word;

  assign word_take  = word_valid && word_ready;
  assign write_job  = write_addr[REGION_ADDR_WIDTH-1-:JOB_INDEX_WIDTH];
  assign write_word = write_addr[WORD_INDEX_WIDTH-1:0];

  // Pass and job tracking
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_open  <= 1'b0;
      pass_meta  <= '0;
      pass_words <= '0;
      job_open   <= '0;
      job_total  <= '0;
      job_writes <= '0;
    end else begin
      if (word_take) begin
        pass_open  <= !word_last;
        pass_meta  <= word_meta;
        pass_words <= word_first ? (WORD_INDEX_WIDTH + 1)'(1) : pass_words + 1'b1;
      end
      if (write_valid) job_writes[write_job] <= job_writes[write_job] + 1'b1;
      if (done_valid) job_open[done_job] <= 1'b0;
      if (word_take && word_first) begin
        job_open[word_meta.job] <= 1'b1;
        job_total[word_meta.job] <= bits_to_words(
            pass_bits(word_meta.code, word_meta.shortening, OP_DECODE)
        );
        job_writes[word_meta.job] <= '0;
      end
    end
  end

  // Input stream
  a_word_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_valid && !word_ready |=> word_valid &&
      $stable(
      {word_data, word_raw, word_first, word_last, word_meta}
  ));

  a_word_known :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> !$isunknown(
      {word_data, word_raw, word_first, word_last, word_meta}
  ));

  a_first_opens_pass :
  assert property (@(posedge clk) disable iff (!rst_n) word_take |-> word_first == !pass_open);

  a_meta_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_take && pass_open |-> word_meta == pass_meta);

  a_word_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_take && word_last |-> (word_first ? (WORD_INDEX_WIDTH + 1)'(1) : pass_words + 1'b1) ==
      bits_to_words(
      pass_bits(word_meta.code, word_meta.shortening, OP_ENCODE)
  ));

  a_shortening_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_take && word_first |-> 32'(word_meta.shortening) < code_k(
      word_meta.code
  ));

  // A job index is not reused before its completion
  a_job_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_take && word_first |-> !job_open[word_meta.job]);

  // Staging writes stay inside the job's region, in order and within its word count
  a_write_open_job :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> job_open[write_job]);

  a_write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid |-> (WORD_INDEX_WIDTH + 1)'(write_word) == job_writes[write_job]);

  a_write_in_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid |-> job_writes[write_job] < job_total[write_job]);

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(write_valid));

  // One completion per job, after all of its writes
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> job_open[done_job]);

  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid |-> job_writes[done_job] == job_total[done_job]);

  a_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid |-> !(write_valid && write_job == done_job));

  // Encoder jobs have one attempt only
  a_done_attempt_zero :
  assert property (@(posedge clk) disable iff (!rst_n) done.valid |-> done.attempt == '0);

  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_take && word_last |-> ##[1:DONE_LATENCY_MAX] done_valid);

endmodule

bind acf_enc acf_enc_chk u_chk (.*);

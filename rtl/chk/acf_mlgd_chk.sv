// Assertions of acf_mlgd
module acf_mlgd_chk
  import acf_pkg::*;
  import acf_mlgd_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               in_valid,
    input logic                               in_ready,
    input logic       [       WORD_WIDTH-1:0] in_data,
    input logic                               in_first,
    input logic                               in_last,
    input word_meta_t                         in_meta,
    input logic                               out_valid,
    input logic                               out_ready,
    input logic       [       WORD_WIDTH-1:0] out_data,
    input logic                               out_first,
    input logic                               out_last,
    input word_meta_t                         out_meta,
    input logic       [  BIT_COUNT_WIDTH-1:0] out_count,
    input logic       [  BIT_COUNT_WIDTH-1:0] out_up,
    input logic                               stage_valid,
    input logic       [REGION_ADDR_WIDTH-1:0] stage_addr,
    input logic                               fill_full,
    input logic                               fill_take,
    input logic                               line_full,
    input logic                               line_take,
    input logic       [QUEUE_COUNT_WIDTH-1:0] queued,
    input logic                               word_valid
);

  localparam int unsigned JOB_COUNT = 2 ** JOB_INDEX_WIDTH;
  localparam int unsigned IN_PAYLOAD_WIDTH = WORD_WIDTH + unsigned'($bits(word_meta_t)) + 2;
  localparam int unsigned OUT_PAYLOAD_WIDTH = IN_PAYLOAD_WIDTH + 2 * BIT_COUNT_WIDTH;
  localparam logic [QUEUE_COUNT_WIDTH-1:0] QUEUE_LIMIT = QUEUE_COUNT_WIDTH'(QUEUE_DEPTH);

  logic                                in_accept;
  logic                                out_accept;
  logic        [   WORD_INDEX_WIDTH:0] in_position;
  logic        [   WORD_INDEX_WIDTH:0] out_position;
  logic        [                  7:0] jobs_in;
  logic        [                  7:0] jobs_out;
  code_e                               job_code         [JOB_COUNT];
  logic        [        POS_WIDTH-1:0] job_shortening   [JOB_COUNT];
  logic        [  JOB_INDEX_WIDTH-1:0] stage_job;
  logic        [   WORD_INDEX_WIDTH:0] stage_limit;
  logic        [       WORD_WIDTH-1:0] pad_mask;
  logic        [  BIT_INDEX_WIDTH-1:0] out_pad;
  logic        [   WORD_INDEX_WIDTH:0] in_words;
  logic        [   WORD_INDEX_WIDTH:0] out_words;
  logic        [ IN_PAYLOAD_WIDTH-1:0] in_payload;
  logic        [OUT_PAYLOAD_WIDTH-1:0] out_payload;
  logic        [ IN_PAYLOAD_WIDTH-1:0] in_payload_held;
  logic        [OUT_PAYLOAD_WIDTH-1:0] out_payload_held;
  logic                                in_stalled;
  logic                                out_stalled;

  // Failures, also read by unit testbenches
  int unsigned                         failures;

  initial failures = 0;

  function automatic void fail(string what);
    failures++;
    $error("acf_mlgd: %s", what);
  endfunction

  assign in_accept   = in_valid && in_ready;
  assign in_payload  = {in_data, in_first, in_last, in_meta};
  assign in_words    = pass_words(in_meta.code, in_meta.shortening, OP_DECODE);
  assign out_accept  = out_valid && out_ready;
  assign out_payload = {out_data, out_first, out_last, out_meta, out_count, out_up};
  assign out_words   = pass_words(out_meta.code, out_meta.shortening, OP_DECODE);

  function automatic logic [WORD_INDEX_WIDTH:0] pass_words(
      code_e code, logic [POS_WIDTH-1:0] shortening, op_e op);
    return bits_to_words(pass_bits(code, shortening, op));
  endfunction

  // Word positions within each job, and jobs seen on either side
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_position  <= '0;
      out_position <= '0;
      jobs_in      <= '0;
      jobs_out     <= '0;
    end else begin
      if (in_accept) begin
        in_position <= in_last ? '0 : in_position + 1'b1;
        jobs_in     <= jobs_in + 8'(in_last);
      end
      if (out_accept) begin
        out_position <= out_last ? '0 : out_position + 1'b1;
        jobs_out     <= jobs_out + 8'(out_last);
      end
    end
  end

  // Payloads of the last cycle, for the stability checks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_stalled  <= 1'b0;
      out_stalled <= 1'b0;
    end else begin
      in_stalled  <= in_valid && !in_ready;
      out_stalled <= out_valid && !out_ready;
    end
    in_payload_held  <= in_payload;
    out_payload_held <= out_payload;
  end

  always_ff @(posedge clk) begin
    if (in_accept && in_first) begin
      job_code[in_meta.job]       <= in_meta.code;
      job_shortening[in_meta.job] <= in_meta.shortening;
    end
  end

  // Input stream
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_stalled |-> in_valid && in_payload == in_payload_held)
  else fail("input word changed while stalled");

  a_in_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_accept |-> in_first == (in_position == '0))
  else fail("input first flag out of place");

  a_in_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_accept |-> in_last == (in_position + 1'b1 == in_words))
  else fail("input job is not W words long");

  // Output stream: stable until taken, W words per job, and never ahead of the input
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_stalled |-> out_valid && out_payload == out_payload_held)
  else fail("output word changed while stalled");

  a_out_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_accept |-> out_first == (out_position == '0))
  else fail("output first flag out of place");

  a_out_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_accept |-> out_last == (out_position + 1'b1 == out_words))
  else fail("output job is not W words long");

  a_out_after_in :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_accept && out_last |-> jobs_out != jobs_in)
  else fail("more jobs out than in");

  // Up errors are a part of the flips
  a_out_up :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_up <= out_count)
  else fail("more up errors than flips");

  // Shortened and pad positions of the first word are never set
  assign out_pad  = pad_bits(pass_bits(out_meta.code, out_meta.shortening, OP_DECODE));
  assign pad_mask = ~({WORD_WIDTH{1'b1}} << out_pad);

  a_out_pinned :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_first |-> (out_data & pad_mask) == '0)
  else fail("shortened position set in the output");

  // Staging writes stay inside the information words of their job
  assign stage_job   = stage_addr[REGION_ADDR_WIDTH-1-:JOB_INDEX_WIDTH];
  assign stage_limit = pass_words(job_code[stage_job], job_shortening[stage_job], OP_ENCODE);

  a_stage_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_valid |-> (WORD_INDEX_WIDTH + 1)'(stage_addr[WORD_INDEX_WIDTH-1:0]) < stage_limit)
  else fail("staging write past the information words");

  // Stage hand-offs and the output queue
  a_fill_take :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take |-> fill_full)
  else fail("step 1 took an empty fill register");

  a_line_take :
  assert property (@(posedge clk) disable iff (!rst_n) line_take |-> line_full)
  else fail("step 2 took before step 1 finished");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> queued < QUEUE_LIMIT)
  else fail("output queue overflow");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queued <= QUEUE_LIMIT)
  else fail("output queue count out of range");

  a_queue_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (queued != '0))
  else fail("output valid disagrees with the queue");

endmodule

bind acf_mlgd acf_mlgd_chk u_chk (.*);

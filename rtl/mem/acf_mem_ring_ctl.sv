// Ring controller of the iterative path. The line unit and the bit unit each have their own issuer,
// which takes a phase start and sends its groups one a cycle, and reads the channel LLR word of
// every bit group. We count the groups of each context that are out (issued and not yet written
// back), and a phase is done once its last group has been issued and its context's count is zero.
// Its unit's done pulses in the cycle after the last group comes back.
module acf_mem_ring_ctl
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    acf_phase_if.ring line_phase,
    acf_phase_if.ring bit_phase,

    input logic                     line_return,
    input logic [CONTEXT_WIDTH-1:0] line_return_context,
    input logic                     bit_return,
    input logic [CONTEXT_WIDTH-1:0] bit_return_context,

    output logic   line_accepted,
    output logic   line_issue,
    output group_t line_group,
    output logic   bit_accepted,
    output logic   bit_issue,
    output group_t bit_group,

    output logic [CONTEXT_COUNT-1:0][STEP_COUNT_WIDTH-1:0] outstanding,

    output logic                         chan_rd_en,
    output logic   [CHAN_ADDR_WIDTH-1:0] chan_rd_addr,
    output group_t                       chan_rd_group
);

  // Group issue
  logic line_next_last;
  logic bit_next_last;

  acf_mem_ring_issue u_line_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (line_phase.start),
      .context_id  (line_phase.context_id),
      .job         (line_phase.job),
      .attempt     (line_phase.attempt),
      .from_channel(line_phase.from_channel),
      .code        (line_phase.code),
      .shortening  (line_phase.shortening),
      .algorithm   (line_phase.algorithm),
      .tau8        (line_phase.tau8),
      .lambda8     (line_phase.lambda8),
      .accepted    (line_accepted),
      .issue       (line_issue),
      .next_last   (line_next_last),
      .group       (line_group)
  );

  acf_mem_ring_issue u_bit_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (bit_phase.start),
      .context_id  (bit_phase.context_id),
      .job         (bit_phase.job),
      .attempt     (bit_phase.attempt),
      .from_channel(bit_phase.from_channel),
      .code        (bit_phase.code),
      .shortening  (bit_phase.shortening),
      .algorithm   (bit_phase.algorithm),
      .tau8        (bit_phase.tau8),
      .lambda8     (bit_phase.lambda8),
      .accepted    (bit_accepted),
      .issue       (bit_issue),
      .next_last   (bit_next_last),
      .group       (bit_group)
  );

  assign line_phase.issuing         = line_issue;
  assign line_phase.issue_next_last = line_next_last;
  assign line_phase.issue_last      = line_issue && line_group.last;
  assign bit_phase.issuing          = bit_issue;
  assign bit_phase.issue_next_last  = bit_next_last;
  assign bit_phase.issue_last       = bit_issue && bit_group.last;

  // Channel LLR read
  assign chan_rd_en                 = bit_issue;
  assign chan_rd_addr               = {bit_group.job, bit_group.step};
  assign chan_rd_group              = bit_group;

  // Groups out per context, and the phases whose issue has ended
  logic [CONTEXT_COUNT-1:0][STEP_COUNT_WIDTH-1:0] count_q;
  logic [CONTEXT_COUNT-1:0][STEP_COUNT_WIDTH-1:0] count_next;
  logic [CONTEXT_COUNT-1:0]                       line_ended_q;
  logic [CONTEXT_COUNT-1:0]                       bit_ended_q;
  logic [CONTEXT_COUNT-1:0]                       line_ending;
  logic [CONTEXT_COUNT-1:0]                       bit_ending;
  logic [CONTEXT_COUNT-1:0]                       line_finish;
  logic [CONTEXT_COUNT-1:0]                       bit_finish;

  for (genvar ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin : g_count
    localparam logic [CONTEXT_WIDTH-1:0] CONTEXT_ID = CONTEXT_WIDTH'(ctx);

    logic line_out;
    logic bit_out;
    logic line_back;
    logic bit_back;

    assign line_out = line_issue && line_group.context_id == CONTEXT_ID;
    assign bit_out = bit_issue && bit_group.context_id == CONTEXT_ID;
    assign line_back = line_return && line_return_context == CONTEXT_ID;
    assign bit_back = bit_return && bit_return_context == CONTEXT_ID;

    assign count_next[ctx] = count_q[ctx] + STEP_COUNT_WIDTH'(line_out) +
        STEP_COUNT_WIDTH'(bit_out) - STEP_COUNT_WIDTH'(line_back) - STEP_COUNT_WIDTH'(bit_back);

    assign line_ending[ctx] = line_out && line_group.last;
    assign bit_ending[ctx] = bit_out && bit_group.last;
    assign line_finish[ctx] = (line_ended_q[ctx] || line_ending[ctx]) && count_next[ctx] == '0;
    assign bit_finish[ctx] = (bit_ended_q[ctx] || bit_ending[ctx]) && count_next[ctx] == '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_q[ctx]      <= '0;
        line_ended_q[ctx] <= 1'b0;
        bit_ended_q[ctx]  <= 1'b0;
      end else begin
        count_q[ctx]      <= count_next[ctx];
        line_ended_q[ctx] <= (line_ended_q[ctx] || line_ending[ctx]) && !line_finish[ctx];
        bit_ended_q[ctx]  <= (bit_ended_q[ctx] || bit_ending[ctx]) && !bit_finish[ctx];
      end
    end
  end

  assign outstanding = count_q;

  // Done of each unit. Groups of one unit come back in order, so at most one of its phases
  // finishes in a cycle.
  function automatic logic [CONTEXT_WIDTH-1:0] finished_context(logic [CONTEXT_COUNT-1:0] finish);
    logic [CONTEXT_WIDTH-1:0] index;
    index = '0;
    for (int unsigned ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin
      if (finish[ctx]) index = CONTEXT_WIDTH'(ctx);
    end
    return index;
  endfunction

  logic                     line_done_q;
  logic [CONTEXT_WIDTH-1:0] line_done_context_q;
  logic                     bit_done_q;
  logic [CONTEXT_WIDTH-1:0] bit_done_context_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_done_q         <= 1'b0;
      line_done_context_q <= '0;
      bit_done_q          <= 1'b0;
      bit_done_context_q  <= '0;
    end else begin
      line_done_q         <= |line_finish;
      line_done_context_q <= finished_context(line_finish);
      bit_done_q          <= |bit_finish;
      bit_done_context_q  <= finished_context(bit_finish);
    end
  end

  assign line_phase.done         = line_done_q;
  assign line_phase.done_context = line_done_context_q;
  assign bit_phase.done          = bit_done_q;
  assign bit_phase.done_context  = bit_done_context_q;

endmodule

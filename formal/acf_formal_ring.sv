// Ring controller model of one unit for the formal harness of job tracking
//
// A start is taken while the unit is not issuing or in the cycle of its last group. The phase
// issues GROUPS groups from the cycle after the start, marks the group before the last as the
// design's issuer does, and may report done from DONE_DELAY cycles after its last group, in start
// order and at most one a cycle. When is free (done_go).
module acf_formal_ring
  import acf_pkg::*;
#(
    parameter int unsigned GROUPS      = 4,
    parameter int unsigned DONE_DELAY  = 2,
    parameter int unsigned DEPTH       = 4,
    parameter int unsigned INDEX_WIDTH = $clog2(DEPTH),
    parameter int unsigned ISSUE_WIDTH = $clog2(GROUPS + 1),
    parameter int unsigned AGE_WIDTH   = $clog2(DONE_DELAY + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic done_go,

    acf_phase_if.ring phase,

    // Start taken, and the start of a phase that the unit could not take
    output logic taken,
    output logic refused,
    output logic full
);

  // Phases in flight, oldest first
  logic [DEPTH-1:0][  CONTEXT_WIDTH-1:0] entry_context;
  logic [DEPTH-1:0][JOB_INDEX_WIDTH-1:0] entry_job;
  logic [DEPTH-1:0][  ATTEMPT_WIDTH-1:0] entry_attempt;
  logic [DEPTH-1:0]                      entry_channel;
  logic [DEPTH-1:0][      AGE_WIDTH-1:0] entry_age;
  logic [INDEX_WIDTH-1:0]                read_index;
  logic [INDEX_WIDTH-1:0]                write_index;
  logic [  INDEX_WIDTH:0]                count;
  logic [  INDEX_WIDTH:0]                issued;
  logic [  ISSUE_WIDTH-1:0]              issue_left;
  logic                                  head_ready;

  // Issue of the newest phase
  assign phase.issuing = issue_left != '0;
  assign phase.issue_next_last = issue_left == ISSUE_WIDTH'(2);
  assign phase.issue_last = issue_left == ISSUE_WIDTH'(1);
  assign taken = enable && rst_n && phase.start && (!phase.issuing || phase.issue_last);
  assign refused = enable && rst_n && phase.start && phase.issuing && !phase.issue_last;
  assign full = count == (INDEX_WIDTH + 1)'(DEPTH);

  // Done of the oldest phase once its issue has ended and its drain delay has passed
  assign head_ready = count != '0 && issued != '0 &&
      entry_age[read_index] == AGE_WIDTH'(DONE_DELAY);
  assign phase.done = enable && rst_n && head_ready && done_go;
  assign phase.done_context = entry_context[read_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_left <= '0;
      read_index <= '0;
      write_index <= '0;
      count <= '0;
      issued <= '0;
    end else begin
      if (taken) begin
        issue_left <= ISSUE_WIDTH'(GROUPS);
      end else if (phase.issuing) begin
        issue_left <= issue_left - 1'b1;
      end
      if (taken) begin
        write_index <= write_index + 1'b1;
      end
      if (phase.done) begin
        read_index <= read_index + 1'b1;
      end
      count <= count + (INDEX_WIDTH + 1)'(taken) - (INDEX_WIDTH + 1)'(phase.done);
      issued <= issued + (INDEX_WIDTH + 1)'(phase.issue_last) - (INDEX_WIDTH + 1)'(phase.done);
    end
  end

  // Drain age of every phase whose issue has ended
  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (taken && write_index == INDEX_WIDTH'(index)) begin
        entry_age[index] <= '0;
      end else if (entry_age[index] != AGE_WIDTH'(DONE_DELAY) &&
                   (entry_age[index] != '0 || (phase.issue_last &&
                    write_index - 1'b1 == INDEX_WIDTH'(index)))) begin
        entry_age[index] <= entry_age[index] + 1'b1;
      end
    end
    if (taken) begin
      entry_context[write_index] <= phase.context_id;
      entry_job[write_index] <= phase.job;
      entry_attempt[write_index] <= phase.attempt;
      entry_channel[write_index] <= phase.from_channel;
    end
  end

  a_ring_model_shape :
  assert property (@(posedge clk) !rst_n || (count <= (INDEX_WIDTH + 1)'(DEPTH) &&
      issue_left <= ISSUE_WIDTH'(GROUPS) &&
      write_index == read_index + count[INDEX_WIDTH-1:0] &&
      32'(issued) + 32'(phase.issuing) == 32'(count)));

endmodule

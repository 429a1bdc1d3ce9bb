// Context table of the iterative path
//
// Each of the three contexts is bound to one soft job from its first line phase until its release,
// and has at most one phase in flight, from the start to the done of that phase. From these
// registers and the job state we tell each launcher which contexts are ready: a bound context
// whose job goes on, or the lowest free context while a job waits in the channel ring and fewer
// than CONTEXTS contexts are taken. A bound context counts as ready for its next phase already in
// the cycle of its done pulse, which comes from a register of the ring controller. A context whose
// job is aborted, corrupt or at Kmax is released in the first cycle in which it has no phase in
// flight.
module acf_jobq_contexts
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [CONTEXTS_WIDTH-1:0] contexts,

    // Jobs
    input logic [FLIGHT_COUNT-1:0] job_go,
    input logic [FLIGHT_COUNT-1:0] job_more,
    input logic [FLIGHT_COUNT-1:0] job_stop,
    input logic [FLIGHT_COUNT-1:0] verdict_due,
    input logic [FLIGHT_COUNT-1:0] job_finish,

    // Job waiting in the channel ring
    input logic                       ring_waiting,
    input logic [JOB_INDEX_WIDTH-1:0] ring_job,

    // Launches and dones
    input logic                       line_launch,
    input logic [  CONTEXT_WIDTH-1:0] line_launch_context,
    input logic [JOB_INDEX_WIDTH-1:0] line_launch_job,
    input logic                       line_launch_bind,
    input logic                       bit_launch,
    input logic [  CONTEXT_WIDTH-1:0] bit_launch_context,
    input logic                       line_done,
    input logic [  CONTEXT_WIDTH-1:0] line_done_context,
    input logic                       bit_done,
    input logic [  CONTEXT_WIDTH-1:0] bit_done_context,

    // Candidates
    output logic [CONTEXT_COUNT-1:0]                      line_ready,
    output logic [CONTEXT_COUNT-1:0]                      line_speculative,
    output logic [CONTEXT_COUNT-1:0]                      line_from_channel,
    output logic [CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] line_job,
    output logic [CONTEXT_COUNT-1:0]                      bit_ready,

    // Table and events of this cycle
    output logic [CONTEXT_COUNT-1:0]                      bound,
    output logic [CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] context_job,
    output logic [CONTEXT_COUNT-1:0]                      busy,
    output logic [CONTEXT_COUNT-1:0]                      line_busy,
    output logic [CONTEXT_COUNT-1:0]                      want_line,
    output logic [CONTEXT_COUNT-1:0]                      release_now,
    output logic [CONTEXT_COUNT-1:0]                      line_end
);

  logic [CONTEXT_COUNT-1:0] phase_line;
  logic [CONTEXT_COUNT-1:0] line_done_here;
  logic [CONTEXT_COUNT-1:0] bit_done_here;
  logic [CONTEXT_COUNT-1:0] idle;
  logic [CONTEXT_COUNT-1:0] line_next;
  logic [CONTEXT_COUNT-1:0] occupied;
  logic [CONTEXT_COUNT-1:0] lowest_free;
  logic [ CONTEXTS_WIDTH:0] taken;
  logic                     bind_allowed;

  // Binding: the lowest free context, while fewer than CONTEXTS are taken. A context counts as
  // taken while it has a phase in flight, also after a zero verdict has let its job go.
  assign occupied  = bound | busy;
  assign line_busy = busy & phase_line;

  always_comb begin
    taken = '0;
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      taken = taken + (CONTEXTS_WIDTH + 1)'(occupied[index]);
    end
    lowest_free = '0;
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      lowest_free[index] = !occupied[index];
      for (int unsigned lower = 0; lower < index; lower++) begin
        if (!occupied[lower]) lowest_free[index] = 1'b0;
      end
    end
  end

  assign bind_allowed = ring_waiting && job_go[ring_job] && taken < {1'b0, contexts};

  // A phase whose done pulses in this cycle no longer holds its context, and the next phase it
  // calls for follows from the unit that is done
  for (genvar index = 0; index < CONTEXT_COUNT; index++) begin : g_done
    assign line_done_here[index] = line_done && line_done_context == CONTEXT_WIDTH'(index);
    assign bit_done_here[index] = bit_done && bit_done_context == CONTEXT_WIDTH'(index);
    assign idle[index] = !busy[index] || line_done_here[index] || bit_done_here[index];
    assign line_next[index] = bit_done_here[index] || (want_line[index] && !line_done_here[index]);
  end

  // Readiness
  always_comb begin
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      logic [JOB_INDEX_WIDTH-1:0] job;
      job = context_job[index];
      if (bound[index]) begin
        line_ready[index] = idle[index] && line_next[index] && job_go[job] && job_more[job];
        line_speculative[index] = verdict_due[job];
        line_from_channel[index] = 1'b0;
        line_job[index] = job;
      end else begin
        line_ready[index] = lowest_free[index] && bind_allowed;
        line_speculative[index] = 1'b0;
        line_from_channel[index] = 1'b1;
        line_job[index] = ring_job;
      end
      bit_ready[index] = bound[index] && idle[index] && !line_next[index] && !verdict_due[job] &&
          job_go[job];
      release_now[index] = bound[index] && !busy[index] &&
          (job_stop[job] || (want_line[index] && !job_more[job]));
      line_end[index] = bound[index] && line_done_here[index];
    end
  end

  // Table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bound <= '0;
      busy  <= '0;
    end else begin
      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        if (release_now[index] || (bound[index] && job_finish[context_job[index]])) begin
          bound[index] <= 1'b0;
        end
        if (line_done && line_done_context == CONTEXT_WIDTH'(index)) busy[index] <= 1'b0;
        if (bit_done && bit_done_context == CONTEXT_WIDTH'(index)) busy[index] <= 1'b0;
        // A speculative line phase launched as its job's zero verdict lands runs out as a tail
        if (line_launch && line_launch_context == CONTEXT_WIDTH'(index)) begin
          if (line_launch_bind) bound[index] <= 1'b1;
          busy[index] <= 1'b1;
        end
        if (bit_launch && bit_launch_context == CONTEXT_WIDTH'(index)) busy[index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      if (line_done && line_done_context == CONTEXT_WIDTH'(index)) want_line[index] <= 1'b0;
      if (bit_done && bit_done_context == CONTEXT_WIDTH'(index)) want_line[index] <= 1'b1;
      if (line_launch && line_launch_context == CONTEXT_WIDTH'(index)) begin
        context_job[index] <= line_launch_job;
        phase_line[index]  <= 1'b1;
        want_line[index]   <= 1'b1;
      end
      if (bit_launch && bit_launch_context == CONTEXT_WIDTH'(index)) phase_line[index] <= 1'b0;
    end
  end

endmodule

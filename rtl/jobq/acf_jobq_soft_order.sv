// Soft-path order
//
// Job indices enter in the order their jobs enter the soft path, at most two in a cycle (a failed
// HARD verdict and a dispatch of a soft-first job, in that order). Three pointers walk the same
// FIFO, so each job passes its stage start, its load request and its completion in soft order.
// A pointer never passes the one ahead of it. An age matrix beside the FIFO tells, for any two job
// indices, which entered first, so the launchers can take the oldest candidate without a search.
module acf_jobq_soft_order
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entries
    input logic                       verdict_enter,
    input logic [JOB_INDEX_WIDTH-1:0] verdict_enter_job,
    input logic                       dispatch_enter,
    input logic [JOB_INDEX_WIDTH-1:0] dispatch_enter_job,

    // Stage start
    output logic                       start_valid,
    output logic [JOB_INDEX_WIDTH-1:0] start_job,
    input  logic                       start_advance,

    // Load request
    output logic                       load_valid,
    output logic [JOB_INDEX_WIDTH-1:0] load_job,
    input  logic                       load_advance,

    // Completion
    output logic                       head_valid,
    output logic [JOB_INDEX_WIDTH-1:0] head_job,
    input  logic                       head_advance,

    output logic [SOFT_POINTER_WIDTH-1:0] soft_count,

    // older[a][b]: job a entered the soft path before job b
    output logic [FLIGHT_COUNT-1:0][FLIGHT_COUNT-1:0] older
);

  logic [   JOB_INDEX_WIDTH-1:0] entries        [FLIGHT_COUNT];
  logic [SOFT_POINTER_WIDTH-1:0] write_pointer;
  logic [SOFT_POINTER_WIDTH-1:0] start_pointer;
  logic [SOFT_POINTER_WIDTH-1:0] load_pointer;
  logic [SOFT_POINTER_WIDTH-1:0] read_pointer;
  logic [SOFT_POINTER_WIDTH-1:0] second_pointer;

  assign start_valid = start_pointer != write_pointer;
  assign load_valid = load_pointer != start_pointer;
  assign head_valid = read_pointer != load_pointer;
  assign start_job = entries[start_pointer[JOB_INDEX_WIDTH-1:0]];
  assign load_job = entries[load_pointer[JOB_INDEX_WIDTH-1:0]];
  assign head_job = entries[read_pointer[JOB_INDEX_WIDTH-1:0]];
  assign soft_count = write_pointer - read_pointer;
  assign second_pointer = write_pointer + SOFT_POINTER_WIDTH'(verdict_enter);

  // Pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      start_pointer <= '0;
      load_pointer  <= '0;
      read_pointer  <= '0;
    end else begin
      write_pointer <= second_pointer + SOFT_POINTER_WIDTH'(dispatch_enter);
      if (start_advance) start_pointer <= start_pointer + 1'b1;
      if (load_advance) load_pointer <= load_pointer + 1'b1;
      if (head_advance) read_pointer <= read_pointer + 1'b1;
    end
  end

  // Entry storage
  always_ff @(posedge clk) begin
    if (verdict_enter) begin
      entries[write_pointer[JOB_INDEX_WIDTH-1:0]] <= verdict_enter_job;
    end
    if (dispatch_enter) begin
      entries[second_pointer[JOB_INDEX_WIDTH-1:0]] <= dispatch_enter_job;
    end
  end

  // Age matrix. An entry is younger than every other index, and of two entries in one cycle the
  // verdict entry is the older. A restart keeps its place.
  logic [FLIGHT_COUNT-1:0][FLIGHT_COUNT-1:0] older_next;

  always_comb begin
    older_next = older;
    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      for (int unsigned other = 0; other < FLIGHT_COUNT; other++) begin
        if (verdict_enter && verdict_enter_job == JOB_INDEX_WIDTH'(job)) begin
          older_next[job][other] = 1'b0;
          older_next[other][job] = other != job;
        end
      end
    end
    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      for (int unsigned other = 0; other < FLIGHT_COUNT; other++) begin
        if (dispatch_enter && dispatch_enter_job == JOB_INDEX_WIDTH'(job)) begin
          older_next[job][other] = 1'b0;
          older_next[other][job] = other != job;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older <= '0;
    end else begin
      older <= older_next;
    end
  end

endmodule

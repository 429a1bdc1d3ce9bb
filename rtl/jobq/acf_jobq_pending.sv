// Pending queue of admitted commands
//
// A 16-entry FIFO in flops, popped by dispatch. Each entry keeps an abort mark that a matching
// abort pulse sets while the job waits, and the queue names the oldest bound entry for the
// ingress, which may be behind INVALID entries at the head.
module acf_jobq_pending
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     push_valid,
    input pending_t push_entry,
    input logic     pop,

    input logic                 abort_valid,
    input logic [TAG_WIDTH-1:0] abort_tag,

    output logic     head_valid,
    output pending_t head_entry,
    output logic     head_aborted,

    output logic                         pending_full,
    output logic [PENDING_INDEX_WIDTH:0] pending_count,

    output logic                 upcoming_valid,
    output logic [TAG_WIDTH-1:0] upcoming_tag
);

  pending_t                           entries     [PENDING_DEPTH];
  logic     [      PENDING_DEPTH-1:0] occupied;
  logic     [      PENDING_DEPTH-1:0] aborted;
  logic     [PENDING_INDEX_WIDTH-1:0] write_index;
  logic     [PENDING_INDEX_WIDTH-1:0] read_index;

  assign pending_full = (pending_count == (PENDING_INDEX_WIDTH + 1)'(PENDING_DEPTH));
  assign head_valid   = occupied[read_index];
  assign head_entry   = entries[read_index];
  assign head_aborted = aborted[read_index];

  // Pointers and marks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
      aborted <= '0;
      write_index <= '0;
      read_index <= '0;
      pending_count <= '0;
    end else begin
      for (int unsigned index = 0; index < PENDING_DEPTH; index++) begin
        if (abort_valid && occupied[index] && !entries[index].invalid &&
            entries[index].tag == abort_tag) begin
          aborted[index] <= 1'b1;
        end
      end
      if (pop) begin
        occupied[read_index] <= 1'b0;
        read_index <= read_index + 1'b1;
      end
      if (push_valid) begin
        occupied[write_index] <= 1'b1;
        aborted[write_index] <= 1'b0;
        write_index <= write_index + 1'b1;
      end
      if (push_valid && !pop) begin
        pending_count <= pending_count + 1'b1;
      end else if (pop && !push_valid) begin
        pending_count <= pending_count - 1'b1;
      end
    end
  end

  // Entry storage
  always_ff @(posedge clk) begin
    if (push_valid) begin
      entries[write_index] <= push_entry;
    end
  end

  // Oldest bound entry
  always_comb begin
    logic [PENDING_INDEX_WIDTH-1:0] index;
    upcoming_valid = 1'b0;
    upcoming_tag   = '0;
    for (int unsigned offset = 0; offset < PENDING_DEPTH; offset++) begin
      index = read_index + PENDING_INDEX_WIDTH'(offset);
      if (!upcoming_valid && occupied[index] && !entries[index].invalid) begin
        upcoming_valid = 1'b1;
        upcoming_tag   = entries[index].tag;
      end
    end
  end

endmodule

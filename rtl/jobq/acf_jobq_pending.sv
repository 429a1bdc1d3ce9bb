// Pending queue of admitted commands
//
// A 16-entry FIFO in flops, popped by dispatch. Each entry keeps an abort mark that a matching
// abort pulse sets while the job waits. Every bound entry is also shown to the ingress as a
// waiting job, straight from its flops, so a job counts there from the cycle after its push until
// the cycle of its dispatch handshake.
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

    input logic [SLOT_COUNT-1:0] slot_mark,

    output logic     head_valid,
    output pending_t head_entry,
    output logic     head_aborted,

    output logic                         pending_full,
    output logic [PENDING_INDEX_WIDTH:0] pending_count,

    output logic [PENDING_DEPTH-1:0]                 waiting_valid,
    output logic [PENDING_DEPTH-1:0][ TAG_WIDTH-1:0] waiting_tag,
    output logic [PENDING_DEPTH-1:0][PASS_WIDTH-1:0] waiting_last_pass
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

  // Entry storage, with stale marks on waiting entries
  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < PENDING_DEPTH; index++) begin
      if (push_valid && write_index == PENDING_INDEX_WIDTH'(index)) begin
        entries[index] <= push_entry;
      end else if (occupied[index] && slot_mark[entries[index].slot]) begin
        entries[index].stale <= 1'b1;
      end
    end
  end

  // Waiting list
  always_comb begin
    for (int unsigned index = 0; index < PENDING_DEPTH; index++) begin
      waiting_valid[index] = occupied[index] && !entries[index].invalid;
      waiting_tag[index] = entries[index].tag;
      waiting_last_pass[index] = pass_total(entries[index].encode, entries[index].three_reads) -
          1'b1;
    end
  end

endmodule

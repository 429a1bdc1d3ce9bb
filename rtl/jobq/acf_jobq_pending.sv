// Pending queue of admitted commands
//
// A 16-entry FIFO in flops, popped by dispatch. Each entry keeps an abort mark that a matching
// abort pulse sets while the job waits. The queue also names the oldest bound entry for the
// ingress, which may be behind INVALID entries at the head. That name is registered, so we
// find it one cycle ahead from this cycle's push and pop.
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

    output logic                 upcoming_valid,
    output logic [TAG_WIDTH-1:0] upcoming_tag
);

  pending_t                           entries             [PENDING_DEPTH];
  logic     [      PENDING_DEPTH-1:0] occupied;
  logic     [      PENDING_DEPTH-1:0] aborted;
  logic     [PENDING_INDEX_WIDTH-1:0] write_index;
  logic     [PENDING_INDEX_WIDTH-1:0] read_index;
  logic     [      PENDING_DEPTH-1:0] bound;
  logic     [      PENDING_DEPTH-1:0] past_head;
  logic     [      PENDING_DEPTH-1:0] head_select;
  logic     [    2*PENDING_DEPTH-1:0] behind;
  logic     [    2*PENDING_DEPTH-1:0] behind_first;
  logic     [      PENDING_DEPTH-1:0] behind_pick;
  logic                               head_bound;
  logic                               behind_valid;
  logic     [          TAG_WIDTH-1:0] behind_tag;
  logic                               upcoming_valid_next;
  logic     [          TAG_WIDTH-1:0] upcoming_tag_next;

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

  // Bound entries and those past the head
  always_comb begin
    for (int unsigned index = 0; index < PENDING_DEPTH; index++) begin
      bound[index] = occupied[index] && !entries[index].invalid;
      past_head[index] = PENDING_INDEX_WIDTH'(index) > read_index;
    end
  end

  // Entries behind the head in queue order, the ones past it first and the wrapped ones second
  assign behind = {bound & ~past_head & ~head_select, bound & past_head};
  assign head_select = PENDING_DEPTH'(1) << read_index;

  // First of them
  assign behind_first[0] = behind[0];
  for (genvar index = 1; index < 2 * PENDING_DEPTH; index++) begin : g_first
    assign behind_first[index] = behind[index] && behind[index-1:0] == '0;
  end

  always_comb begin
    behind_pick  = behind_first[PENDING_DEPTH-1:0] | behind_first[2*PENDING_DEPTH-1:PENDING_DEPTH];
    behind_valid = behind != '0;
    behind_tag   = '0;
    for (int unsigned index = 0; index < PENDING_DEPTH; index++) begin
      behind_tag = behind_tag | ({TAG_WIDTH{behind_pick[index]}} & entries[index].tag);
    end
  end

  // Oldest bound entry in the next cycle
  always_comb begin
    head_bound = head_valid && !head_entry.invalid;
    if (head_bound && !pop) begin
      upcoming_valid_next = 1'b1;
      upcoming_tag_next   = head_entry.tag;
    end else if (behind_valid) begin
      upcoming_valid_next = 1'b1;
      upcoming_tag_next   = behind_tag;
    end else begin
      upcoming_valid_next = push_valid && !push_entry.invalid;
      upcoming_tag_next   = push_entry.tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upcoming_valid <= 1'b0;
    end else begin
      upcoming_valid <= upcoming_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    upcoming_tag <= upcoming_tag_next;
  end

endmodule

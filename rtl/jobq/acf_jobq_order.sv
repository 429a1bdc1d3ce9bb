// Hard-path completion order
//
// Jobs enter this FIFO as they leave the pending queue, which keeps the hard path in admission
// order. The head waits until its job is finished, then its record is built and loaded into the
// output register that faces the output unit. An abort that hits the register while the record
// waits there turns it into an ABORTED record. A job that moves to the soft path has its entry
// marked as dropped, and a dropped entry leaves the head without a record.
module acf_jobq_order
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic   order_push,
    input  order_t order_entry,
    output logic   order_full,

    // Job leaving for the soft path
    input logic                       drop_valid,
    input logic [JOB_INDEX_WIDTH-1:0] drop_job,

    // Job table
    input logic        [FLIGHT_COUNT-1:0]                      job_finished,
    input job_info_t   [FLIGHT_COUNT-1:0]                      job_info,
    input job_result_t [FLIGHT_COUNT-1:0]                      job_result,
    input logic        [FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] job_corrected,
    input logic        [FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] job_up,

    input logic                 abort_valid,
    input logic [TAG_WIDTH-1:0] abort_tag,

    input logic [SLOT_COUNT-1:0] slot_mark,

    // Output unit
    output logic  done_valid,
    input  logic  done_ready,
    output done_t done_rec
);

  order_t                         entries      [ORDER_DEPTH];
  logic   [      ORDER_DEPTH-1:0] dropped;
  logic   [      ORDER_DEPTH-1:0] entry_valid;
  logic                           head_dropped;
  logic                           skip;
  logic   [ORDER_INDEX_WIDTH-1:0] write_index;
  logic   [ORDER_INDEX_WIDTH-1:0] read_index;
  logic   [  ORDER_INDEX_WIDTH:0] order_count;
  order_t                         head;
  logic                           head_valid;
  logic                           head_ready;
  logic                           head_abort;
  done_t                          head_rec;
  logic                           load;
  logic                           done_abort;

  assign order_full = (order_count == (ORDER_INDEX_WIDTH + 1)'(ORDER_DEPTH));
  assign head_valid = (order_count != '0);
  assign head = entries[read_index];
  assign head_dropped = dropped[read_index];

  always_comb begin
    for (int unsigned index = 0; index < ORDER_DEPTH; index++) begin
      entry_valid[index] = {1'b0, ORDER_INDEX_WIDTH'(index - read_index)} < order_count;
    end
  end

  // Record of the head
  assign head_abort = abort_valid && job_info[head.job].tag == abort_tag;
  assign head_ready = head_valid && (!head.bound || job_finished[head.job]);
  assign head_rec = head.bound ? job_record(
      job_info[head.job],
      job_result[head.job],
      job_corrected[head.job],
      job_up[head.job],
      head.job,
      head_abort
  ) : invalid_record(
      head.tag, head.slot, head.stale
  );
  assign skip = head_valid && head_dropped;
  assign load = head_ready && !head_dropped && (!done_valid || done_ready);

  // FIFO
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      order_count <= '0;
    end else begin
      if (order_push) begin
        write_index <= write_index + 1'b1;
      end
      if (load || skip) begin
        read_index <= read_index + 1'b1;
      end
      if (order_push && !(load || skip)) begin
        order_count <= order_count + 1'b1;
      end else if ((load || skip) && !order_push) begin
        order_count <= order_count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < ORDER_DEPTH; index++) begin
      if (order_push && write_index == ORDER_INDEX_WIDTH'(index)) begin
        entries[index] <= order_entry;
      end else if (entry_valid[index] && slot_mark[entries[index].slot]) begin
        entries[index].stale <= 1'b1;
      end
    end
  end

  // A bound job has one entry at most, so the mark finds exactly one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped <= '0;
    end else begin
      for (int unsigned index = 0; index < ORDER_DEPTH; index++) begin
        if (order_push && write_index == ORDER_INDEX_WIDTH'(index)) begin
          dropped[index] <= 1'b0;
        end else if (drop_valid && entry_valid[index] && entries[index].bound &&
                     entries[index].job == drop_job) begin
          dropped[index] <= 1'b1;
        end
      end
    end
  end

  // Output register
  assign done_abort = abort_valid && done_rec.owner && done_rec.tag == abort_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else if (load) begin
      done_valid <= 1'b1;
    end else if (done_ready) begin
      done_valid <= 1'b0;
    end
  end

  // A record taken in the abort cycle is aborted by the output unit, not here. A load takes the
  // stale mark of its own cycle, which the table entry that the record is built from shows only
  // from the next cycle.
  always_ff @(posedge clk) begin
    if (load) begin
      done_rec <= stale_marked(head_rec, slot_mark);
    end else if (done_valid && !done_ready && done_abort) begin
      done_rec <= aborted_record(stale_marked(done_rec, slot_mark));
    end else if (done_valid && slot_mark[done_rec.slot]) begin
      done_rec.stale <= 1'b1;
    end
  end

endmodule

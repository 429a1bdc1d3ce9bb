// Completion register of the soft path
module acf_jobq_soft_done
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Head of the soft order
    input  logic                       head_valid,
    input  logic [JOB_INDEX_WIDTH-1:0] head_job,
    output logic                       head_advance,

    // Job table and state
    input job_info_t     [FLIGHT_COUNT-1:0]                    job_info,
    input job_result_t   [FLIGHT_COUNT-1:0]                    job_result,
    input soft_state_e   [FLIGHT_COUNT-1:0]                    soft_state,
    input soft_outcome_t [FLIGHT_COUNT-1:0]                    outcome,
    input logic          [FLIGHT_COUNT-1:0]                    aborted,
    input logic          [FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] job_restarts,
    input logic          [FLIGHT_COUNT-1:0]                    job_corrupt,
    input logic          [FLIGHT_COUNT-1:0]                    job_corrupt_now,
    input logic          [FLIGHT_COUNT-1:0]                    job_draining,
    input logic          [FLIGHT_COUNT-1:0]                    event_pending,

    input logic                 abort_valid,
    input logic [TAG_WIDTH-1:0] abort_tag,

    input logic [SLOT_COUNT-1:0] slot_mark,

    // Output unit
    output logic  done_valid,
    input  logic  done_ready,
    output done_t done_rec
);

  logic  head_abort;
  logic  head_ready;
  logic  head_block;
  done_t head_rec;
  logic  done_abort;

  // A record waits for its job's error count, and for a flag that came with or after the verdict
  // to take effect. We do not wait out the line flags of the job's last line phase, because
  // that would move completions of short codes, so those flags must arrive before the verdict.
  // An aborted job has no verdict after its last line phase, so its record waits out that
  // phase's drain instead, or a late flag would find the record gone and never be counted.
  assign head_abort = abort_valid && job_info[head_job].tag == abort_tag;
  assign head_block = event_pending[head_job] || job_corrupt_now[head_job] ||
      (aborted[head_job] && job_draining[head_job]) ||
      (job_corrupt[head_job] && !aborted[head_job] && !outcome[head_job].state_error &&
       !outcome[head_job].profile_error);
  assign head_ready = head_valid && soft_state[head_job] == SOFT_DONE && !head_block;
  assign head_rec = soft_record(
      job_info[head_job],
      job_result[head_job],
      outcome[head_job],
      head_job,
      head_abort,
      job_restarts[head_job]
  );
  assign head_advance = head_ready && (!done_valid || done_ready);
  assign done_abort = abort_valid && done_rec.tag == abort_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else if (head_advance) begin
      done_valid <= 1'b1;
    end else if (done_ready) begin
      done_valid <= 1'b0;
    end
  end

  // A load takes the stale mark of its own cycle, as the hard path's completion register does
  always_ff @(posedge clk) begin
    if (head_advance) begin
      done_rec <= stale_marked(head_rec, slot_mark);
    end else if (done_valid && !done_ready && done_abort) begin
      done_rec <= aborted_record(stale_marked(done_rec, slot_mark));
    end else if (done_valid && slot_mark[done_rec.slot]) begin
      done_rec.stale <= 1'b1;
    end
  end

endmodule

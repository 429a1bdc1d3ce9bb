// Table of the four jobs in flight
//
// Dispatch writes an entry at its job index, then pass close events, decoder and encoder
// verdicts and aborts update it until the job is finished. The entry stays busy until the
// completion handshake of its record, because the output unit may still be reading the staging
// regions of the job. A failed HARD verdict with a soft stage to follow moves the job to the
// soft path, and the table reports that move to both completion orders.
module acf_jobq_table
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Dispatch
    input logic                            job_write,
    input logic      [JOB_INDEX_WIDTH-1:0] job_write_index,
    input job_info_t                       job_write_info,
    input logic                            job_write_aborted,

    // Ingress close events
    input logic                       close_valid,
    input logic [JOB_INDEX_WIDTH-1:0] close_job,
    input logic                       close_last,
    input logic                       close_framing_error,

    // Decoder and encoder results
    input logic                       hard_verdict_valid,
    input logic [JOB_INDEX_WIDTH-1:0] hard_verdict_job,
    input logic                       hard_verdict_zero,
    input logic [BIT_COUNT_WIDTH-1:0] hard_verdict_corrected,
    input logic [BIT_COUNT_WIDTH-1:0] hard_verdict_up,
    input logic                       enc_verdict_valid,
    input logic [JOB_INDEX_WIDTH-1:0] enc_verdict_job,

    input logic                 abort_valid,
    input logic [TAG_WIDTH-1:0] abort_tag,

    input logic [SLOT_COUNT-1:0] slot_mark,

    // Completion handshakes of bound jobs
    input logic [PATH_COUNT-1:0]                      job_free_valid,
    input logic [PATH_COUNT-1:0][JOB_INDEX_WIDTH-1:0] job_free,

    // Move to the soft path
    output logic                       verdict_enter,
    output logic [JOB_INDEX_WIDTH-1:0] verdict_enter_job,

    output logic        [FLIGHT_COUNT-1:0]                      job_busy,
    output logic        [FLIGHT_COUNT-1:0]                      job_closed,
    output logic        [FLIGHT_COUNT-1:0]                      job_finished,
    output job_info_t   [FLIGHT_COUNT-1:0]                      job_info,
    output job_result_t [FLIGHT_COUNT-1:0]                      job_result,
    output logic        [FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] job_corrected,
    output logic        [FLIGHT_COUNT-1:0][BIT_COUNT_WIDTH-1:0] job_up
);

  logic [FLIGHT_COUNT-1:0] job_verdict_seen;

  assign verdict_enter = hard_verdict_valid && job_busy[hard_verdict_job] && !hard_verdict_zero &&
      job_info[hard_verdict_job].plan.soft_next && !job_result[hard_verdict_job].soft_path;
  assign verdict_enter_job = hard_verdict_job;

  // Job state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_busy <= '0;
      job_closed <= '0;
      job_verdict_seen <= '0;
      job_result <= '0;
    end else begin
      for (int unsigned index = 0; index < FLIGHT_COUNT; index++) begin
        if (job_write && job_write_index == JOB_INDEX_WIDTH'(index)) begin
          job_busy[index] <= 1'b1;
          job_closed[index] <= 1'b0;
          job_verdict_seen[index] <= 1'b0;
          job_result[index].aborted <= job_write_aborted;
          job_result[index].framing_error <= 1'b0;
          job_result[index].verdict_zero <= 1'b0;
          job_result[index].soft_path <= (job_write_info.plan.route == ROUTE_SOFT);
        end else if (job_busy[index]) begin
          if (close_valid && close_job == JOB_INDEX_WIDTH'(index)) begin
            if (close_framing_error) begin
              job_result[index].framing_error <= 1'b1;
            end
            if (close_last) begin
              job_closed[index] <= 1'b1;
            end
          end

          if (hard_verdict_valid && hard_verdict_job == JOB_INDEX_WIDTH'(index)) begin
            job_verdict_seen[index] <= 1'b1;
            job_result[index].verdict_zero <= hard_verdict_zero;
          end
          if (verdict_enter && verdict_enter_job == JOB_INDEX_WIDTH'(index)) begin
            job_result[index].soft_path <= 1'b1;
          end

          if (enc_verdict_valid && enc_verdict_job == JOB_INDEX_WIDTH'(index)) begin
            job_verdict_seen[index] <= 1'b1;
            job_result[index].verdict_zero <= 1'b1;
          end

          if (abort_valid && job_info[index].tag == abort_tag) begin
            job_result[index].aborted <= 1'b1;
          end
        end

        for (int unsigned path = 0; path < PATH_COUNT; path++) begin
          if (job_free_valid[path] && job_free[path] == JOB_INDEX_WIDTH'(index)) begin
            job_busy[index] <= 1'b0;
          end
        end
      end
    end
  end

  // Fixed fields, stale marks and error counts. An entry is busy until its completion handshake,
  // so its mark covers the whole life of the job after dispatch.
  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < FLIGHT_COUNT; index++) begin
      if (job_write && job_write_index == JOB_INDEX_WIDTH'(index)) begin
        job_info[index] <= job_write_info;
      end else if (job_busy[index] && slot_mark[job_info[index].slot]) begin
        job_info[index].stale <= 1'b1;
      end
      if (hard_verdict_valid && hard_verdict_job == JOB_INDEX_WIDTH'(index)) begin
        job_corrected[index] <= hard_verdict_corrected;
        job_up[index] <= hard_verdict_up;
      end
    end
  end

  // Finished jobs wait only for their turn in the completion order
  always_comb begin
    for (int unsigned index = 0; index < FLIGHT_COUNT; index++) begin
      job_finished[index] = job_busy[index] && job_closed[index];
      if (job_info[index].plan.route == ROUTE_HARD || job_info[index].plan.route == ROUTE_ENC) begin
        job_finished[index] = job_finished[index] && job_verdict_seen[index];
      end
    end
  end

endmodule

// Shared channel ring and the load request
//
// The channel ring holds one soft job at a time, from its load request until its first line phase
// is done. We offer the loader a restart first and otherwise the next job of the soft order, and
// only while the ring is free. A loaded job with a nonzero load verdict waits in the ring until a
// line launcher binds it to a context, and a job that ends at its load verdict, or is aborted while
// it waits, gives the ring back at once.
module acf_jobq_ring
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Next job of the soft order and of the restart station
    input logic                       order_valid,
    input logic [JOB_INDEX_WIDTH-1:0] order_job,
    input logic                       order_ready,
    input logic                       order_done,
    input logic                       order_aborted,
    input logic                       restart_claim,
    input logic                       restart_pending,
    input logic                       restart_aborted,
    input logic [JOB_INDEX_WIDTH-1:0] restart_job,

    // Loader
    output logic                       load_valid,
    input  logic                       load_ready,
    output logic [JOB_INDEX_WIDTH-1:0] load_job,
    output logic                       load_take,
    output logic                       load_from_restart,
    output logic                       load_skip,
    output logic                       load_drop,
    output logic                       load_advance,

    // Load verdict of the ring's job, matched to its attempt
    input logic load_verdict_take,
    input logic load_verdict_end,

    // Binding by the first line phase and its done
    input logic                     bind_valid,
    input logic [CONTEXT_WIDTH-1:0] bind_context,
    input logic                     line_done,
    input logic [CONTEXT_WIDTH-1:0] line_done_context,

    // Abort of the job that waits
    input  logic [FLIGHT_COUNT-1:0] aborted,
    output logic                    ring_drop,

    output ring_state_e                       ring_state,
    output logic        [JOB_INDEX_WIDTH-1:0] ring_job,
    output logic        [  CONTEXT_WIDTH-1:0] ring_context,
    output logic                              ring_waiting
);

  logic ring_free;
  logic restart_offer;
  logic load_offer;

  assign ring_free = ring_state == RING_FREE && !load_valid;
  assign ring_waiting = ring_state == RING_WAITING;
  assign ring_drop = ring_waiting && aborted[ring_job];

  // Offers. A job that waits in the ring keeps it, so a restart waits for the ring like any job.
  // The soft order gets no offer while the restart station claims the ring, which covers the
  // station's profile read, so a job of the soft order cannot take the ring ahead of a restart.
  assign load_skip = order_valid && order_done;
  assign load_drop = order_valid && order_ready && order_aborted && !load_valid;
  assign restart_offer = restart_pending && !restart_aborted && ring_free;
  assign load_offer = restart_offer ||
      (order_valid && order_ready && !order_aborted && ring_free && !restart_claim);
  assign load_take = load_valid && load_ready;
  assign load_advance = load_skip || load_drop || (load_take && !load_from_restart);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
      load_from_restart <= 1'b0;
    end else if (load_offer) begin
      load_valid <= 1'b1;
      load_from_restart <= restart_offer;
    end else if (load_ready) begin
      load_valid <= 1'b0;
      load_from_restart <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_offer) load_job <= restart_offer ? restart_job : order_job;
  end

  // Ring owner
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_state <= RING_FREE;
    end else begin
      case (ring_state)
        RING_FREE: if (load_take) ring_state <= RING_LOADING;
        RING_LOADING: begin
          if (load_verdict_take) ring_state <= load_verdict_end ? RING_FREE : RING_WAITING;
        end
        RING_WAITING: begin
          if (ring_drop) ring_state <= RING_FREE;
          else if (bind_valid) ring_state <= RING_READING;
        end
        default: begin
          if (line_done && line_done_context == ring_context) ring_state <= RING_FREE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (load_take) ring_job <= load_job;
    if (bind_valid) ring_context <= bind_context;
  end

endmodule

// Dispatch of the pending head
//
// While the head of the pending queue is a bound job we read its bank every cycle and keep the
// stage decision of the latest response. The job can then leave in the cycle after a job index
// frees. Once the offer to the ingress is up it is frozen until taken, and the parity it carries
// was read at most two cycles earlier. INVALID commands skip the ingress and go straight into
// the completion order, and jobs whose first stage is soft go to the soft path instead.
// A soft stage start may take the profile port for a cycle. The plan is then dropped, so that
// an offer never carries parity older than two cycles. The offer and its job index come from
// registers, loaded from the stage, the job indices and the completion order as they will stand
// in the next cycle.
module acf_jobq_dispatch
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pending head
    input  logic     head_valid,
    input  pending_t head_entry,
    input  logic     head_aborted,
    output logic     pop,

    input logic                 abort_valid,
    input logic [TAG_WIDTH-1:0] abort_tag,

    input logic [SLOT_COUNT-1:0] slot_mark,

    // Profile read
    output logic                                     profile_req_valid,
    output logic [   SLOT_WIDTH-1:0]                 profile_req_slot,
    output logic                                     profile_req_bank,
    input  logic                                     profile_req_grant,
    input  logic                                     profile_rsp_valid,
    input  logic [PROFILE_WORDS-1:0][WORD_WIDTH-1:0] profile_rsp_words,
    input  logic                                     profile_rsp_parity_ok,

    // Ingress
    output logic                         dispatch_valid,
    input  logic                         dispatch_ready,
    output logic   [JOB_INDEX_WIDTH-1:0] dispatch_job,
    output logic   [      TAG_WIDTH-1:0] dispatch_tag,
    output logic   [     PASS_WIDTH-1:0] dispatch_pass_count,
    output op_e                          dispatch_op,
    output route_e                       dispatch_route,
    output code_e                        dispatch_code,
    output logic   [      POS_WIDTH-1:0] dispatch_shortening,

    // Job table
    input  logic      [FLIGHT_COUNT-1:0]                      job_busy,
    input  logic      [  PATH_COUNT-1:0]                      job_free_valid,
    input  logic      [  PATH_COUNT-1:0][JOB_INDEX_WIDTH-1:0] job_free,
    output logic                                              job_write,
    output job_info_t                                         job_write_info,
    output logic                                              job_write_aborted,

    // Completion order
    input  logic   order_full,
    output logic   order_push,
    output order_t order_entry
);

  logic                               stage_valid;
  logic                               stage_valid_next;
  plan_t                              stage_plan;
  plan_t                              next_plan;
  logic         [    LIMIT_WIDTH-1:0] stage_limit;
  // Kmax, tau and lambda are for the soft stages
  // verilator lint_off UNUSEDSIGNAL
  profile_cfg_t                       rsp_cfg;
  // verilator lint_on UNUSEDSIGNAL
  logic                               offer_hold;
  logic                               offer_next;
  logic         [JOB_INDEX_WIDTH-1:0] offer_job;
  logic         [   FLIGHT_COUNT-1:0] busy_next;
  logic         [JOB_INDEX_WIDTH-1:0] free_job;
  logic                               any_free;
  logic                               take;
  logic                               skip_invalid;

  // Job indices in the next cycle
  always_comb begin
    busy_next = job_busy;
    if (take) begin
      busy_next[dispatch_job] = 1'b1;
    end
    for (int unsigned path = 0; path < PATH_COUNT; path++) begin
      if (job_free_valid[path]) begin
        busy_next[job_free[path]] = 1'b0;
      end
    end
  end

  // Lowest free job index
  always_comb begin
    free_job = '0;
    any_free = 1'b0;
    for (int unsigned index = FLIGHT_COUNT; index > 0; index--) begin
      if (!busy_next[index-1]) begin
        free_job = JOB_INDEX_WIDTH'(index - 1);
        any_free = 1'b1;
      end
    end
  end

  // Offer to the ingress
  assign dispatch_valid = offer_hold;
  assign take = dispatch_valid && dispatch_ready;
  assign skip_invalid = head_valid && head_entry.invalid && !order_full;
  assign pop = take || skip_invalid;
  assign dispatch_job = offer_job;

  // Only dispatch pushes into the completion order, and a cycle that pushes also ends the stage,
  // so an order with room now still has room in the next cycle. A full order that frees an
  // entry therefore delays the offer by one cycle.
  assign offer_next = stage_valid_next && any_free && !order_full;

  // The pending head stays in place while it is offered
  assign dispatch_tag = head_entry.tag;
  assign dispatch_pass_count = pass_total(head_entry.encode, head_entry.three_reads);
  assign dispatch_op = head_entry.encode ? OP_ENCODE : OP_DECODE;
  assign dispatch_route = stage_plan.route;
  assign dispatch_code = stage_plan.code;
  assign dispatch_shortening = stage_plan.shortening;

  // Profile read ahead of a free index
  assign profile_req_valid = head_valid && !head_entry.invalid && !dispatch_valid;
  assign profile_req_slot = head_entry.slot;
  assign profile_req_bank = head_entry.bank;
  assign rsp_cfg = profile_unpack(profile_rsp_words).cfg;
  assign next_plan = plan_job(
      head_entry.encode,
      head_entry.three_reads,
      rsp_cfg.policy,
      rsp_cfg.code,
      rsp_cfg.shortening,
      profile_rsp_parity_ok
  );

  // Stage decision of the head
  always_comb begin
    stage_valid_next = stage_valid;
    if (take) begin
      stage_valid_next = 1'b0;
    end else if (profile_rsp_valid && !dispatch_valid) begin
      stage_valid_next = 1'b1;
    end else if (profile_req_valid && !profile_req_grant) begin
      stage_valid_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      offer_hold  <= 1'b0;
    end else begin
      stage_valid <= stage_valid_next;
      offer_hold  <= offer_next;
    end
  end

  // Hold the offered index, because a lower one may free while the offer waits
  always_ff @(posedge clk) begin
    if (profile_rsp_valid && !dispatch_valid) begin
      stage_plan  <= next_plan;
      stage_limit <= profile_unpack(profile_rsp_words).limit;
    end
    if (!offer_hold || take) begin
      offer_job <= free_job;
    end
  end

  // New table entry
  assign job_write = take;
  always_comb begin
    job_write_info.tag = head_entry.tag;
    job_write_info.slot = head_entry.slot;
    job_write_info.bank = head_entry.bank;
    job_write_info.encode = head_entry.encode;
    job_write_info.stale = head_entry.stale || slot_mark[head_entry.slot];
    job_write_info.limit = stage_limit;
    job_write_info.plan = stage_plan;
  end
  assign job_write_aborted = head_aborted || (abort_valid && abort_tag == head_entry.tag);

  // Completion order entry
  assign order_push = skip_invalid || (take && stage_plan.route != ROUTE_SOFT);
  always_comb begin
    order_entry.bound = !head_entry.invalid;
    order_entry.job   = head_entry.invalid ? '0 : dispatch_job;
    order_entry.tag   = head_entry.tag;
    order_entry.slot  = head_entry.slot;
    order_entry.stale = head_entry.stale || slot_mark[head_entry.slot];
  end

endmodule

// Stage start of soft jobs, with the soft fields of each job's profile
module acf_jobq_soft_start
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stage start station of the soft order
    input  logic                       start_valid,
    input  logic [JOB_INDEX_WIDTH-1:0] start_job,
    output logic                       start_skip,
    output logic                       start_advance,
    output logic                       read_pending,

    // Job table and state
    input logic        [FLIGHT_COUNT-1:0] job_closed,
    input job_info_t   [FLIGHT_COUNT-1:0] job_info,
    input job_result_t [FLIGHT_COUNT-1:0] job_result,
    input soft_state_e [FLIGHT_COUNT-1:0] soft_state,
    input logic        [FLIGHT_COUNT-1:0] aborted,

    // Restart station
    input logic                       restart_read,
    input logic                       restart_read_pending,
    input logic [JOB_INDEX_WIDTH-1:0] restart_job,

    // Profile read
    output logic                                     stage_req_valid,
    output logic [   SLOT_WIDTH-1:0]                 stage_req_slot,
    output logic                                     stage_req_bank,
    input  logic                                     stage_rsp_valid,
    input  logic [PROFILE_WORDS-1:0][WORD_WIDTH-1:0] stage_rsp_words,

    // Soft fields of each job's profile
    output soft_cfg_t [FLIGHT_COUNT-1:0] cfg
);

  logic     start_ready;
  logic     start_request;
  // The tracking limit was latched at dispatch
  // verilator lint_off UNUSEDSIGNAL
  profile_t rsp_profile;
  // verilator lint_on UNUSEDSIGNAL

  // One profile read at a time, answered in the next cycle. A restart reads first.
  assign start_ready = start_valid && job_closed[start_job] && !read_pending &&
      soft_state[start_job] == SOFT_START && !restart_read;
  assign start_skip = start_ready && (aborted[start_job] || job_result[start_job].framing_error);
  assign start_request = start_ready && !start_skip;
  assign stage_req_valid = start_request || restart_read;
  assign stage_req_slot = restart_read ? job_info[restart_job].slot : job_info[start_job].slot;
  assign stage_req_bank = restart_read ? job_info[restart_job].bank : job_info[start_job].bank;
  assign start_advance = start_skip || read_pending;
  assign rsp_profile = profile_unpack(stage_rsp_words);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
    end else begin
      read_pending <= start_request;
    end
  end

  always_ff @(posedge clk) begin
    if ((read_pending || restart_read_pending) && stage_rsp_valid) begin
      logic [JOB_INDEX_WIDTH-1:0] job;
      job = read_pending ? start_job : restart_job;
      cfg[job].kmax <= rsp_profile.cfg.kmax;
      cfg[job].algorithm <= rsp_profile.cfg.algorithm;
      cfg[job].tau8 <= rsp_profile.cfg.tau8;
      cfg[job].lambda8 <= rsp_profile.cfg.lambda8;
      cfg[job].map1 <= rsp_profile.map1;
      cfg[job].map3 <= rsp_profile.map3;
    end
  end

endmodule

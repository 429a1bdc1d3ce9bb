// Job tracking types and record rules
package acf_jobq_pkg;
  import acf_pkg::*;

  localparam int unsigned TAG_COUNT = 2 ** TAG_WIDTH;
  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned ORDER_INDEX_WIDTH = 3;
  localparam int unsigned SOFT_POINTER_WIDTH = JOB_INDEX_WIDTH + 1;
  localparam int unsigned DRAIN_START = PARITY_DRAIN + 1;
  localparam int unsigned DRAIN_WIDTH = $clog2(DRAIN_START + 1);
  localparam int unsigned FLAG_SOURCES = 3;

  // Read and pass counts
  localparam logic [READS_WIDTH-1:0] READS_ONE = 1;
  localparam logic [READS_WIDTH-1:0] READS_THREE = 3;
  localparam logic [PASS_WIDTH-1:0] PASSES_ONE = 1;
  localparam logic [PASS_WIDTH-1:0] PASSES_THREE = PASS_WIDTH'(PASS_COUNT);

  // Completion sources, one per path
  localparam int unsigned PATH_COUNT = 2;
  localparam int unsigned PATH_HARD = 0;
  localparam int unsigned PATH_SOFT = 1;

  // Admitted command waiting for dispatch
  typedef struct packed {
    logic                  invalid;
    logic                  encode;
    logic                  three_reads;
    logic [TAG_WIDTH-1:0]  tag;
    logic [SLOT_WIDTH-1:0] slot;
    logic                  bank;
    logic                  stale;
  } pending_t;

  // Stage decision taken from the bound profile
  typedef struct packed {
    route_e                     route;
    logic                       profile_error;
    logic                       no_stage;
    logic                       soft_next;
    logic                       soft3;
    logic                       retry;
    code_e                      code;
    logic [POS_WIDTH-1:0]       shortening;
    logic [BIT_COUNT_WIDTH-1:0] data_bits;
  } plan_t;

  // Fixed fields of a job in flight
  typedef struct packed {
    logic [TAG_WIDTH-1:0]   tag;
    logic [SLOT_WIDTH-1:0]  slot;
    logic                   bank;
    logic                   encode;
    logic                   stale;
    logic [LIMIT_WIDTH-1:0] limit;
    plan_t                  plan;
  } job_info_t;

  // Outcome of a job in flight so far
  typedef struct packed {
    logic aborted;
    logic framing_error;
    logic verdict_zero;
    logic soft_path;
  } job_result_t;

  // Where a job of the soft path stands
  typedef enum logic [2:0] {
    SOFT_IDLE    = 3'd0,
    SOFT_START   = 3'd1,
    SOFT_READY   = 3'd2,
    SOFT_LOAD    = 3'd3,
    SOFT_HELD    = 3'd4,
    SOFT_FINAL   = 3'd5,
    SOFT_DONE    = 3'd6,
    SOFT_RESTART = 3'd7
  } soft_state_e;

  // Shared channel ring
  typedef enum logic [1:0] {
    RING_FREE    = 2'd0,
    RING_LOADING = 2'd1,
    RING_WAITING = 2'd2,
    RING_READING = 2'd3
  } ring_state_e;

  // State parity report of one checking unit
  typedef struct packed {
    logic                       valid;
    logic [CONTEXT_WIDTH-1:0]   context_id;
    logic [JOB_INDEX_WIDTH-1:0] job;
    logic [ATTEMPT_WIDTH-1:0]   attempt;
    store_e                     store;
    logic                       bit_phase;
  } parity_flag_t;

  // Where a counted error was found
  typedef struct packed {
    logic [CONTEXT_WIDTH-1:0] context_id;
    store_e                   store;
    logic                     bit_phase;
  } error_info_t;

  // Soft stage settings read at the stage start
  typedef struct packed {
    logic [ITER_WIDTH-1:0]                       kmax;
    algorithm_e                                  algorithm;
    logic [SCALE_WIDTH-1:0]                      tau8;
    logic [SCALE_WIDTH-1:0]                      lambda8;
    logic [MAP1_ENTRIES-1:0][CHAN_LLR_WIDTH-1:0] map1;
    logic [MAP3_ENTRIES-1:0][CHAN_LLR_WIDTH-1:0] map3;
  } soft_cfg_t;

  // Outcome of a soft stage
  typedef struct packed {
    logic                       profile_error;
    logic                       state_error;
    logic                       ok;
    logic [ITER_WIDTH-1:0]      iterations;
    logic [BIT_COUNT_WIDTH-1:0] corrected;
    logic [BIT_COUNT_WIDTH-1:0] up;
  } soft_outcome_t;

  // Place in the hard completion order
  typedef struct packed {
    logic                       bound;
    logic [JOB_INDEX_WIDTH-1:0] job;
    logic [TAG_WIDTH-1:0]       tag;
    logic [SLOT_WIDTH-1:0]      slot;
    logic                       stale;
  } order_t;

  function automatic logic [PASS_WIDTH-1:0] pass_total(logic encode, logic three_reads);
    return (three_reads && !encode) ? PASSES_THREE : PASSES_ONE;
  endfunction

  // Stage decision
  function automatic plan_t plan_job(logic encode, logic three_reads,
                                     logic [POLICY_WIDTH-1:0] policy, code_e code,
                                     logic [POS_WIDTH-1:0] shortening, logic parity_ok);
    plan_t plan;
    logic  hard;
    logic  soft1;
    logic  soft3;

    hard = policy[POLICY_HARD];
    soft3 = policy[POLICY_SOFT3] && three_reads;
    soft1 = policy[POLICY_SOFT1] && !soft3;

    plan.profile_error = !parity_ok;
    plan.no_stage = !encode && !hard && !soft1 && !soft3;
    plan.soft_next = soft1 || soft3;
    plan.soft3 = soft3;
    plan.retry = policy[POLICY_SOFT3] && !three_reads;
    plan.code = code;
    plan.shortening = shortening;
    if (encode) begin
      plan.data_bits = BIT_COUNT_WIDTH'(code_n(code)) - BIT_COUNT_WIDTH'(shortening);
    end else begin
      plan.data_bits = BIT_COUNT_WIDTH'(code_k(code)) - BIT_COUNT_WIDTH'(shortening);
    end

    if (plan.profile_error || plan.no_stage) begin
      plan.route = ROUTE_SINK;
    end else if (encode) begin
      plan.route = ROUTE_ENC;
    end else if (hard) begin
      plan.route = ROUTE_HARD;
    end else begin
      plan.route = ROUTE_SOFT;
    end
    return plan;
  endfunction

  // Records of bound jobs. The builders read only the fields of their own path.
  // verilator lint_off UNUSEDSIGNAL

  // Fields of every record of a bound job, before its status is known
  function automatic done_t bound_record(job_info_t info, logic [JOB_INDEX_WIDTH-1:0] job);
    done_t rec;

    rec = '0;
    rec.job = job;
    rec.bound = 1'b1;
    rec.owner = 1'b1;
    rec.tag = info.tag;
    rec.slot = info.slot;
    rec.bank = info.bank;
    rec.limit = info.limit;
    rec.stale = info.stale;
    rec.status = STATUS_OK;
    rec.stage = STAGE_NONE;
    rec.source = SOURCE_NONE;
    return rec;
  endfunction

  // Record of a job that completes in the hard path
  function automatic done_t job_record(
      job_info_t info, job_result_t result, logic [BIT_COUNT_WIDTH-1:0] corrected,
      logic [BIT_COUNT_WIDTH-1:0] up, logic [JOB_INDEX_WIDTH-1:0] job, logic abort_now);
    done_t rec;

    rec = bound_record(info, job);

    if (result.aborted || abort_now) begin
      rec.status = STATUS_ABORTED;
    end else if (result.framing_error) begin
      rec.status = STATUS_FRAMING_ERROR;
    end else if (info.plan.profile_error) begin
      rec.status = STATUS_PROFILE_ERROR;
    end else if (info.plan.no_stage) begin
      rec.status = STATUS_INVALID;
    end else if (info.encode) begin
      rec.source = SOURCE_ENC_STAGING;
      rec.bit_count = info.plan.data_bits;
    end else if (!result.verdict_zero) begin
      rec.status = STATUS_UNCORRECTABLE;
      rec.retry = info.plan.retry;
      rec.stage = STAGE_HARD;
      rec.source = SOURCE_READ0;
      rec.bit_count = info.plan.data_bits;
    end else begin
      rec.stage = STAGE_HARD;
      rec.corrected = corrected;
      rec.up = up;
      rec.source = SOURCE_HARD_STAGING;
      rec.bit_count = info.plan.data_bits;
    end
    return rec;
  endfunction

  // Record of a job that completes in the soft path
  function automatic done_t soft_record(job_info_t info, job_result_t result,
                                        soft_outcome_t outcome, logic [JOB_INDEX_WIDTH-1:0] job,
                                        logic abort_now, logic [RESTART_WIDTH-1:0] restarts);
    done_t rec;

    rec = bound_record(info, job);
    rec.restarts = restarts;

    if (result.aborted || abort_now) begin
      rec.status = STATUS_ABORTED;
    end else if (result.framing_error) begin
      rec.status = STATUS_FRAMING_ERROR;
    end else if (outcome.profile_error) begin
      rec.status = STATUS_PROFILE_ERROR;
    end else if (outcome.state_error) begin
      rec.status = STATUS_STATE_ERROR;
    end else begin
      rec.stage = info.plan.soft3 ? STAGE_SOFT3 : STAGE_SOFT1;
      rec.iterations = outcome.iterations;
      rec.bit_count = info.plan.data_bits;
      if (outcome.ok) begin
        rec.corrected = outcome.corrected;
        rec.up = outcome.up;
        rec.source = SOURCE_SOFT_STAGING;
      end else begin
        rec.status = STATUS_UNCORRECTABLE;
        rec.retry  = info.plan.retry;
        rec.source = SOURCE_READ0;
      end
    end
    return rec;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Record of a command refused at admission
  function automatic done_t invalid_record(logic [TAG_WIDTH-1:0] tag, logic [SLOT_WIDTH-1:0] slot,
                                           logic stale);
    done_t rec;
    rec = '0;
    rec.tag = tag;
    rec.slot = slot;
    rec.stale = stale;
    rec.status = STATUS_INVALID;
    rec.stage = STAGE_NONE;
    rec.source = SOURCE_NONE;
    return rec;
  endfunction

  // The same record after an abort
  function automatic done_t aborted_record(done_t rec);
    done_t result;
    result = rec;
    result.status = STATUS_ABORTED;
    result.retry = 1'b0;
    result.stage = STAGE_NONE;
    result.iterations = '0;
    result.corrected = '0;
    result.up = '0;
    result.source = SOURCE_NONE;
    result.bit_count = '0;
    return result;
  endfunction

endpackage

// Attempts and restarts of soft jobs
//
// Every job index keeps the attempt number of its soft stage, its restart count and the limit
// latched at dispatch. Matched parity flags make the current attempt corrupt, or are held while
// they come from a speculative line phase, and each attempt counts one error at most as a
// state_error event. Once the soft scheduler has released a corrupt job and its verdict and line
// flags have drained, the restart station re-reads the profile and hands the job to the load
// station ahead of the soft order, or the job expires as STATE_ERROR.
module acf_jobq_restart
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Dispatch
    input logic                       job_write,
    input logic [JOB_INDEX_WIDTH-1:0] job_write_index,
    input logic [  RESTART_WIDTH-1:0] restart_limit,

    // Soft jobs
    input soft_state_e [FLIGHT_COUNT-1:0] soft_state,
    input logic        [FLIGHT_COUNT-1:0] verdict_due,
    input logic        [FLIGHT_COUNT-1:0] aborted,
    input job_info_t   [FLIGHT_COUNT-1:0] job_info,

    // Matched flags
    input  logic        [ FLIGHT_COUNT-1:0]                      line_hit,
    input  error_info_t [ FLIGHT_COUNT-1:0]                      line_info,
    input  logic        [ FLIGHT_COUNT-1:0]                      bit_hit,
    input  error_info_t [ FLIGHT_COUNT-1:0]                      bit_info,
    input  logic        [CONTEXT_COUNT-1:0]                      tail_hit,
    input  store_e      [CONTEXT_COUNT-1:0]                      tail_store,
    output logic        [CONTEXT_COUNT-1:0]                      tail_armed_next,
    output logic        [CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] tail_job_next,
    output logic        [CONTEXT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] tail_attempt_next,

    // Accepted bit phase verdict
    input logic                       verdict_take,
    input logic [JOB_INDEX_WIDTH-1:0] verdict_job,
    input logic                       verdict_zero,
    input logic [   FLIGHT_COUNT-1:0] verdict_take_job,

    // Line phases
    input logic                       line_launch,
    input logic [JOB_INDEX_WIDTH-1:0] line_launch_job,
    input logic [  CONTEXT_WIDTH-1:0] line_launch_context,
    input logic                       line_end,
    input logic [JOB_INDEX_WIDTH-1:0] line_end_job,
    input logic [  CONTEXT_COUNT-1:0] line_busy,
    input logic [  CONTEXT_COUNT-1:0] line_done,

    // Restart station
    input  logic                       stage_rsp_parity_ok,
    input  logic                       load_busy,
    input  logic                       restart_load_take,
    output logic                       restart_read,
    output logic                       restart_read_pending,
    output logic                       restart_load_ready,
    output logic [JOB_INDEX_WIDTH-1:0] restart_job,
    output logic                       restart_drop,
    output logic                       restart_claim,
    output logic [   FLIGHT_COUNT-1:0] restart_owned,
    output logic [   FLIGHT_COUNT-1:0] expire,

    // Per job
    output logic [FLIGHT_COUNT-1:0][ATTEMPT_WIDTH-1:0] job_attempt,
    output logic [FLIGHT_COUNT-1:0][ATTEMPT_WIDTH-1:0] job_attempt_next,
    output logic [FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] job_restarts,
    output logic [FLIGHT_COUNT-1:0][RESTART_WIDTH-1:0] job_limit,
    output logic [FLIGHT_COUNT-1:0]                    job_corrupt,
    output logic [FLIGHT_COUNT-1:0]                    job_corrupt_now,
    output logic [FLIGHT_COUNT-1:0]                    job_draining,
    output logic [FLIGHT_COUNT-1:0]                    job_held,
    output logic [FLIGHT_COUNT-1:0]                    job_counted,
    output logic [FLIGHT_COUNT-1:0]                    event_pending,

    // Counted errors
    output logic                       state_error_valid,
    output logic   [    TAG_WIDTH-1:0] state_error_tag,
    output logic   [   SLOT_WIDTH-1:0] state_error_slot,
    output logic   [CONTEXT_WIDTH-1:0] state_error_context,
    output store_e                     state_error_store,
    output logic                       state_error_bit_phase
);

  typedef enum logic [1:0] {
    STATION_IDLE = 2'd0,
    STATION_READ = 2'd1,
    STATION_WAIT = 2'd2,
    STATION_LOAD = 2'd3
  } station_e;

  // Per job
  logic        [   FLIGHT_COUNT-1:0]                      spec_line;
  logic        [   FLIGHT_COUNT-1:0][  CONTEXT_WIDTH-1:0] spec_context;
  logic        [   FLIGHT_COUNT-1:0][    DRAIN_WIDTH-1:0] drain;
  error_info_t [   FLIGHT_COUNT-1:0]                      held_info;
  error_info_t [   FLIGHT_COUNT-1:0]                      pending_info;

  logic        [   FLIGHT_COUNT-1:0][  RESTART_WIDTH-1:0] restarts_next;
  logic        [   FLIGHT_COUNT-1:0]                      corrupt_next;
  logic        [   FLIGHT_COUNT-1:0]                      held_next;
  logic        [   FLIGHT_COUNT-1:0]                      counted_next;
  logic        [   FLIGHT_COUNT-1:0]                      spec_line_next;
  logic        [   FLIGHT_COUNT-1:0][  CONTEXT_WIDTH-1:0] spec_context_next;
  logic        [   FLIGHT_COUNT-1:0][    DRAIN_WIDTH-1:0] drain_next;
  error_info_t [   FLIGHT_COUNT-1:0]                      held_info_next;
  logic        [   FLIGHT_COUNT-1:0]                      pending_next;
  error_info_t [   FLIGHT_COUNT-1:0]                      pending_info_next;

  // Tails of speculative line phases whose job ended on a zero verdict
  logic        [  CONTEXT_COUNT-1:0]                      tail_valid;
  logic        [  CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] tail_job;
  logic        [  CONTEXT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] tail_attempt;
  logic        [  CONTEXT_COUNT-1:0][      TAG_WIDTH-1:0] tail_tag;
  logic        [  CONTEXT_COUNT-1:0][     SLOT_WIDTH-1:0] tail_slot;
  logic        [  CONTEXT_COUNT-1:0]                      tail_counted;
  logic        [  CONTEXT_COUNT-1:0][    DRAIN_WIDTH-1:0] tail_prior;
  logic        [  CONTEXT_COUNT-1:0]                      tail_valid_next;
  logic        [  CONTEXT_COUNT-1:0][    DRAIN_WIDTH-1:0] tail_prior_next;
  logic        [  CONTEXT_COUNT-1:0]                      tail_live;
  logic        [  CONTEXT_COUNT-1:0][    DRAIN_WIDTH-1:0] tail_count;
  logic        [  CONTEXT_COUNT-1:0]                      tail_pending;
  logic        [  CONTEXT_COUNT-1:0][      TAG_WIDTH-1:0] tail_pending_tag;
  logic        [  CONTEXT_COUNT-1:0][     SLOT_WIDTH-1:0] tail_pending_slot;
  store_e      [  CONTEXT_COUNT-1:0]                      tail_pending_store;
  logic        [  CONTEXT_COUNT-1:0]                      tail_create;
  logic        [  CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] tail_create_job;
  logic        [  CONTEXT_COUNT-1:0]                      tail_create_counted;
  logic        [  CONTEXT_COUNT-1:0]                      tail_create_live;
  logic                                                   late_tail;
  logic        [JOB_INDEX_WIDTH-1:0]                      late_tail_job;
  logic        [  CONTEXT_WIDTH-1:0]                      late_tail_context;

  // Errors found this cycle
  logic        [   FLIGHT_COUNT-1:0]                      verdict_now;
  logic        [   FLIGHT_COUNT-1:0]                      line_spec;
  logic        [   FLIGHT_COUNT-1:0]                      held_any;
  logic        [   FLIGHT_COUNT-1:0]                      error;
  logic        [   FLIGHT_COUNT-1:0]                      count;
  error_info_t [   FLIGHT_COUNT-1:0]                      info;

  // Station and events
  station_e                                               station;
  logic        [   FLIGHT_COUNT-1:0]                      ready;
  logic                                                   restart_pick;
  logic                                                   pick_found;
  logic                                                   pick_due;
  logic        [JOB_INDEX_WIDTH-1:0]                      pick_job;
  logic                                                   event_found;
  logic                                                   event_tail;
  logic        [JOB_INDEX_WIDTH-1:0]                      event_job;
  logic        [  CONTEXT_WIDTH-1:0]                      event_context;
  logic        [  CONTEXT_COUNT-1:0]                      event_select;
  logic        [      TAG_WIDTH-1:0]                      event_tail_tag;
  logic        [     SLOT_WIDTH-1:0]                      event_tail_slot;
  store_e                                                 event_tail_store;

  for (genvar job = 0; job < FLIGHT_COUNT; job++) begin : g_job_out
    assign restart_owned[job] = station != STATION_IDLE && restart_job == JOB_INDEX_WIDTH'(job);
    assign job_draining[job]  = drain[job] != '0;
  end

  // Errors found this cycle. A line flag is held only once the line phase before the
  // speculative one has drained, because until then we cannot tell which of the two found it.
  // The error takes the verdict from the per-job copy, which equals verdict_now and is shorter
  // on the way to the launchers.
  always_comb begin
    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      verdict_now[job] = verdict_take && verdict_job == JOB_INDEX_WIDTH'(job);
      line_spec[job] = line_hit[job] && spec_line[job] && verdict_due[job] && drain[job] == '0;
      held_any[job] = job_held[job] || line_spec[job];
      error[job] = bit_hit[job] || (line_hit[job] && !line_spec[job]) ||
          (verdict_take_job[job] && !verdict_zero && held_any[job]);
      count[job] = soft_state[job] != SOFT_IDLE && !job_counted[job] &&
          (error[job] || (verdict_now[job] && verdict_zero && held_any[job]));
      job_corrupt_now[job] = error[job] && soft_state[job] != SOFT_IDLE && !job_corrupt[job];

      if (job_held[job]) begin
        info[job] = held_info[job];
      end else if (line_hit[job] &&
                   (!bit_hit[job] || line_info[job].store <= bit_info[job].store)) begin
        info[job] = line_info[job];
      end else begin
        info[job] = bit_info[job];
      end
    end
  end

  // Attempts, held errors and counting
  always_comb begin
    job_attempt_next = job_attempt;
    restarts_next = job_restarts;
    corrupt_next = job_corrupt | job_corrupt_now;
    held_next = job_held;
    counted_next = job_counted;
    spec_line_next = spec_line;
    spec_context_next = spec_context;
    held_info_next = held_info;
    pending_next = event_pending;
    pending_info_next = pending_info;
    tail_create = '0;
    tail_create_job = '0;
    tail_create_counted = '0;
    tail_create_live = '0;

    // Late tail, which a tail made by this cycle's verdict replaces
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      if (late_tail && late_tail_context == CONTEXT_WIDTH'(index)) begin
        tail_create[index] = 1'b1;
        tail_create_job[index] = late_tail_job;
        tail_create_counted[index] = job_counted[late_tail_job];
        tail_create_live[index] = 1'b1;
      end
    end

    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      logic launch_now;

      launch_now = line_launch && line_launch_job == JOB_INDEX_WIDTH'(job);

      if (count[job]) begin
        counted_next[job] = 1'b1;
        pending_next[job] = 1'b1;
        pending_info_next[job] = info[job];
      end

      // Speculative line phase and its held error
      if (line_spec[job] && !job_held[job] && !verdict_now[job]) begin
        held_next[job] = 1'b1;
        held_info_next[job] = line_info[job];
      end
      if (launch_now) begin
        spec_line_next[job] = verdict_due[job] && !verdict_now[job];
        spec_context_next[job] = line_launch_context;
      end
      if (verdict_now[job]) begin
        held_next[job] = 1'b0;
        if (!launch_now) spec_line_next[job] = 1'b0;
        if (verdict_zero && spec_line[job]) begin
          for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
            if (spec_context[job] == CONTEXT_WIDTH'(index)) begin
              tail_create[index] = 1'b1;
              tail_create_job[index] = JOB_INDEX_WIDTH'(job);
              tail_create_counted[index] = job_counted[job] || count[job];
              tail_create_live[index] = line_busy[index] && !line_done[index];
            end
          end
        end
      end

      // Restart pick and dispatch start a fresh attempt
      if (restart_pick && pick_job == JOB_INDEX_WIDTH'(job)) begin
        job_attempt_next[job] = job_attempt[job] + 1'b1;
        restarts_next[job] = job_restarts[job] + 1'b1;
        corrupt_next[job] = 1'b0;
        held_next[job] = 1'b0;
        counted_next[job] = 1'b0;
        spec_line_next[job] = 1'b0;
      end
      if (job_write && job_write_index == JOB_INDEX_WIDTH'(job)) begin
        job_attempt_next[job] = job_attempt[job] + 1'b1;
        restarts_next[job] = '0;
        corrupt_next[job] = 1'b0;
        held_next[job] = 1'b0;
        counted_next[job] = 1'b0;
        spec_line_next[job] = 1'b0;
      end
    end

    // The event sent this cycle
    if (event_found && !event_tail) pending_next[event_job] = 1'b0;
  end

  // Line drain. A flag may arrive PARITY_DRAIN cycles after done and is matched one cycle
  // later, so the count starts at PARITY_DRAIN + 1 and reaches zero only once every flag of the
  // phase has been matched. A speculative line phase that turns real at a nonzero verdict may
  // already have ended, so we start its drain again at that verdict.
  always_comb begin
    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      drain_next[job] = drain[job] == '0 ? '0 : drain[job] - 1'b1;
      if (line_end && line_end_job == JOB_INDEX_WIDTH'(job) && !spec_line[job]) begin
        drain_next[job] = DRAIN_WIDTH'(DRAIN_START);
      end
      if (verdict_take && verdict_job == JOB_INDEX_WIDTH'(job) && !verdict_zero && spec_line[job]) begin
        drain_next[job] = DRAIN_WIDTH'(DRAIN_START);
      end
      if (job_write && job_write_index == JOB_INDEX_WIDTH'(job)) drain_next[job] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_attempt <= '0;
      job_restarts <= '0;
      job_limit <= '0;
      job_corrupt <= '0;
      job_held <= '0;
      job_counted <= '0;
      spec_line <= '0;
      drain <= '0;
      event_pending <= '0;
    end else begin
      job_attempt <= job_attempt_next;
      job_restarts <= restarts_next;
      job_corrupt <= corrupt_next;
      job_held <= held_next;
      job_counted <= counted_next;
      spec_line <= spec_line_next;
      drain <= drain_next;
      event_pending <= pending_next;
      if (job_write) job_limit[job_write_index] <= restart_limit;
    end
  end

  always_ff @(posedge clk) begin
    spec_context <= spec_context_next;
    held_info <= held_info_next;
    pending_info <= pending_info_next;
  end

  // A line phase picked in the cycle in which its job's zero verdict is taken gets its tail a
  // cycle later, from these registers, to keep the launcher's pick off the tail record's inputs.
  // The phase starts a cycle after its pick and its first flag comes later still, so no flag of
  // it can miss the tail.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_tail <= 1'b0;
    end else begin
      late_tail <= verdict_take && verdict_zero && line_launch && line_launch_job == verdict_job;
    end
  end

  always_ff @(posedge clk) begin
    late_tail_job <= verdict_job;
    late_tail_context <= line_launch_context;
  end

  // Tail records of the next cycle, which the flag match takes as well. The prior count keeps
  // its own register update below, and this copy of its next value only arms the tail.
  always_comb begin
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      tail_valid_next[index] = tail_valid[index];
      tail_prior_next[index] = tail_prior[index] == '0 ? '0 : tail_prior[index] - 1'b1;
      tail_job_next[index] = tail_job[index];
      tail_attempt_next[index] = tail_attempt[index];
      if (!tail_live[index] && tail_count[index] == '0) tail_valid_next[index] = 1'b0;
      if (tail_create[index]) begin
        tail_valid_next[index] = 1'b1;
        tail_prior_next[index] = drain_next[tail_create_job[index]];
        tail_job_next[index] = tail_create_job[index];
        tail_attempt_next[index] = job_attempt[tail_create_job[index]];
      end
      tail_armed_next[index] = tail_valid_next[index] && tail_prior_next[index] == '0;
    end
  end

  // Tails
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_valid <= '0;
      tail_prior <= '0;
      tail_live <= '0;
      tail_count <= '0;
      tail_counted <= '0;
      tail_pending <= '0;
    end else begin
      tail_valid <= tail_valid_next;
      tail_job <= tail_job_next;
      tail_attempt <= tail_attempt_next;
      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        if (tail_prior[index] != '0) tail_prior[index] <= tail_prior[index] - 1'b1;
        if (tail_live[index]) begin
          if (line_done[index]) tail_live[index] <= 1'b0;
        end else if (tail_count[index] != '0) begin
          tail_count[index] <= tail_count[index] - 1'b1;
        end

        if (tail_hit[index] && !tail_counted[index]) begin
          tail_counted[index] <= 1'b1;
          tail_pending[index] <= 1'b1;
          tail_pending_tag[index] <= tail_tag[index];
          tail_pending_slot[index] <= tail_slot[index];
          tail_pending_store[index] <= tail_store[index];
        end
        if (event_found && event_tail && event_context == CONTEXT_WIDTH'(index)) begin
          tail_pending[index] <= 1'b0;
        end

        if (tail_create[index]) begin
          tail_tag[index] <= job_info[tail_create_job[index]].tag;
          tail_slot[index] <= job_info[tail_create_job[index]].slot;
          tail_counted[index] <= tail_create_counted[index];
          tail_prior[index] <= drain_next[tail_create_job[index]];
          tail_live[index] <= tail_create_live[index];
          tail_count[index] <= DRAIN_WIDTH'(PARITY_DRAIN);
        end
      end
    end
  end

  // Events, one a cycle: job indices first, then tails
  always_comb begin
    event_found = 1'b0;
    event_tail = 1'b0;
    event_job = '0;
    event_context = '0;
    event_select = '0;
    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      if (!event_found && event_pending[job]) begin
        event_found = 1'b1;
        event_job   = JOB_INDEX_WIDTH'(job);
      end
    end
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      if (!event_found && tail_pending[index]) begin
        event_found = 1'b1;
        event_tail = 1'b1;
        event_context = CONTEXT_WIDTH'(index);
        event_select[index] = 1'b1;
      end
    end
  end

  // Tail record of the event, one-hot
  always_comb begin
    event_tail_tag   = '0;
    event_tail_slot  = '0;
    event_tail_store = STORE_CHAN;
    for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
      if (event_select[index]) begin
        event_tail_tag   = tail_pending_tag[index];
        event_tail_slot  = tail_pending_slot[index];
        event_tail_store = tail_pending_store[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_error_valid <= 1'b0;
    end else begin
      state_error_valid <= event_found;
    end
  end

  always_ff @(posedge clk) begin
    if (event_tail) begin
      state_error_tag <= event_tail_tag;
      state_error_slot <= event_tail_slot;
      state_error_context <= event_context;
      state_error_store <= event_tail_store;
      state_error_bit_phase <= 1'b0;
    end else begin
      state_error_tag <= job_info[event_job].tag;
      state_error_slot <= job_info[event_job].slot;
      state_error_context <= pending_info[event_job].context_id;
      state_error_store <= pending_info[event_job].store;
      state_error_bit_phase <= pending_info[event_job].bit_phase;
    end
  end

  // Jobs released after a corrupt attempt, with their verdict and line flags drained
  always_comb begin
    pick_found = 1'b0;
    pick_job   = '0;
    for (int unsigned job = 0; job < FLIGHT_COUNT; job++) begin
      ready[job] = soft_state[job] == SOFT_RESTART && !verdict_due[job] && drain[job] == '0 &&
          !aborted[job] && !event_pending[job] && !restart_owned[job];
      expire[job] = ready[job] && job_restarts[job] >= job_limit[job];
      if (!pick_found && ready[job] && job_restarts[job] < job_limit[job]) begin
        pick_found = 1'b1;
        pick_job   = JOB_INDEX_WIDTH'(job);
      end
    end
  end

  // Restart station: profile read, then the load request. The station claims the channel ring
  // from the cycle after a restart is first found ready until its load is taken or dropped, and
  // picks only once a soft-order load is neither offered nor pending, so the restart takes the
  // ring next. The claim comes from registers to keep the load offer path short.
  assign restart_pick  = station == STATION_IDLE && pick_found && pick_due && !load_busy;
  assign restart_claim = station != STATION_IDLE || pick_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_due <= 1'b0;
    end else begin
      pick_due <= station == STATION_IDLE && pick_found && !restart_pick;
    end
  end

  assign restart_read = station == STATION_READ && !aborted[restart_job];
  assign restart_read_pending = station == STATION_WAIT;
  assign restart_load_ready = station == STATION_LOAD;
  assign restart_drop = aborted[restart_job] &&
      (station == STATION_READ || (station == STATION_LOAD && !load_busy));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      station <= STATION_IDLE;
    end else begin
      case (station)
        STATION_IDLE: if (restart_pick) station <= STATION_READ;
        STATION_READ: station <= restart_drop ? STATION_IDLE : STATION_WAIT;
        STATION_WAIT: station <= stage_rsp_parity_ok ? STATION_LOAD : STATION_IDLE;
        default: if (restart_drop || restart_load_take) station <= STATION_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (restart_pick) restart_job <= pick_job;
  end

endmodule

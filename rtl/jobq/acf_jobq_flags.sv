// State parity flag collection
//
// The three checking units report at most one flag each per cycle. We register the reports as
// they arrive and match them in the next cycle against the current attempt of their job, so a
// flag of an attempt that has since been restarted or replaced finds nothing. Line-phase flags
// that belong to the tail of a speculative line phase whose job already ended go to that
// context's tail record instead of the job.
module acf_jobq_flags
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input parity_flag_t line_flag,
    input parity_flag_t acc_flag,
    input parity_flag_t bit_flag,

    input logic [FLIGHT_COUNT-1:0][ATTEMPT_WIDTH-1:0] job_attempt,

    // Tails of speculative line phases, per context
    input logic [CONTEXT_COUNT-1:0]                      tail_armed,
    input logic [CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] tail_job,
    input logic [CONTEXT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] tail_attempt,

    // Matches of the registered flags
    output logic        [ FLIGHT_COUNT-1:0] line_hit,
    output error_info_t [ FLIGHT_COUNT-1:0] line_info,
    output logic        [ FLIGHT_COUNT-1:0] bit_hit,
    output error_info_t [ FLIGHT_COUNT-1:0] bit_info,
    output logic        [CONTEXT_COUNT-1:0] tail_hit,
    output store_e      [CONTEXT_COUNT-1:0] tail_store
);

  parity_flag_t [FLAG_SOURCES-1:0] flags;

  // Input registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flags <= '0;
    end else begin
      flags <= {bit_flag, acc_flag, line_flag};
    end
  end

  // Match, lowest store first
  always_comb begin
    line_hit = '0;
    line_info = '0;
    bit_hit = '0;
    bit_info = '0;
    tail_hit = '0;
    tail_store = '{default: STORE_CHAN};

    for (int unsigned source = 0; source < FLAG_SOURCES; source++) begin
      logic        [CONTEXT_COUNT-1:0] context_select;
      logic        [CONTEXT_COUNT-1:0] tail_select;
      logic                            tail_match;
      logic                            job_match;
      error_info_t                     info;

      info.context_id = flags[source].context_id;
      info.store = flags[source].store;
      info.bit_phase = flags[source].bit_phase;

      // Context 3 selects no tail
      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        context_select[index] = flags[source].context_id == CONTEXT_WIDTH'(index);
        tail_select[index] = context_select[index] && tail_armed[index] &&
            tail_job[index] == flags[source].job && tail_attempt[index] == flags[source].attempt;
      end
      tail_match = flags[source].valid && !flags[source].bit_phase && tail_select != '0;
      job_match = flags[source].valid && !tail_match &&
          job_attempt[flags[source].job] == flags[source].attempt;

      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        if (tail_match && context_select[index]) begin
          if (!tail_hit[index] || flags[source].store < tail_store[index]) begin
            tail_store[index] = flags[source].store;
          end
          tail_hit[index] = 1'b1;
        end
      end

      if (job_match && flags[source].bit_phase) begin
        if (!bit_hit[flags[source].job] || info.store < bit_info[flags[source].job].store) begin
          bit_info[flags[source].job] = info;
        end
        bit_hit[flags[source].job] = 1'b1;
      end

      if (job_match && !flags[source].bit_phase) begin
        if (!line_hit[flags[source].job] || info.store < line_info[flags[source].job].store) begin
          line_info[flags[source].job] = info;
        end
        line_hit[flags[source].job] = 1'b1;
      end
    end
  end

endmodule

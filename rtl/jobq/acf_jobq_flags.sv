// State parity flag collection
//
// The three checking units report at most one flag each per cycle. We register the reports as
// they arrive and match them in the next cycle against the current attempt of their job, so a
// flag of an attempt that has since been restarted or replaced finds nothing. Line-phase flags
// that belong to the tail of a speculative line phase whose job already ended go to that
// context's tail record instead of the job. The attempt and tail compares are made on arrival
// against the next-state attempts and tails and registered beside the reports, which keeps them
// off the scheduler's paths from the matched flags.
module acf_jobq_flags
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input parity_flag_t line_flag,
    input parity_flag_t acc_flag,
    input parity_flag_t bit_flag,

    // Attempts and tails of speculative line phases, as registered next cycle
    input logic [ FLIGHT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] job_attempt_next,
    input logic [CONTEXT_COUNT-1:0]                      tail_armed_next,
    input logic [CONTEXT_COUNT-1:0][JOB_INDEX_WIDTH-1:0] tail_job_next,
    input logic [CONTEXT_COUNT-1:0][  ATTEMPT_WIDTH-1:0] tail_attempt_next,

    // Matches of the registered flags
    output logic        [ FLIGHT_COUNT-1:0] line_hit,
    output error_info_t [ FLIGHT_COUNT-1:0] line_info,
    output logic        [ FLIGHT_COUNT-1:0] bit_hit,
    output error_info_t [ FLIGHT_COUNT-1:0] bit_info,
    output logic        [CONTEXT_COUNT-1:0] tail_hit,
    output store_e      [CONTEXT_COUNT-1:0] tail_store
);

  parity_flag_t [FLAG_SOURCES-1:0]                    flags_next;
  parity_flag_t [FLAG_SOURCES-1:0]                    flags;
  logic         [FLAG_SOURCES-1:0]                    attempt_match_next;
  logic         [FLAG_SOURCES-1:0]                    attempt_match;
  logic         [FLAG_SOURCES-1:0][CONTEXT_COUNT-1:0] tail_select_next;
  logic         [FLAG_SOURCES-1:0][CONTEXT_COUNT-1:0] tail_select;

  assign flags_next = {bit_flag, acc_flag, line_flag};

  // Compares on arrival. Context 3 selects no tail.
  always_comb begin
    for (int unsigned source = 0; source < FLAG_SOURCES; source++) begin
      attempt_match_next[source] = flags_next[source].valid &&
          job_attempt_next[flags_next[source].job] == flags_next[source].attempt;
      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        tail_select_next[source][index] = flags_next[source].valid &&
            !flags_next[source].bit_phase &&
            flags_next[source].context_id == CONTEXT_WIDTH'(index) && tail_armed_next[index] &&
            tail_job_next[index] == flags_next[source].job &&
            tail_attempt_next[index] == flags_next[source].attempt;
      end
    end
  end

  // Input registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flags <= '0;
      attempt_match <= '0;
      tail_select <= '0;
    end else begin
      flags <= flags_next;
      attempt_match <= attempt_match_next;
      tail_select <= tail_select_next;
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
      logic        tail_match;
      logic        job_match;
      error_info_t info;

      info.context_id = flags[source].context_id;
      info.store = flags[source].store;
      info.bit_phase = flags[source].bit_phase;

      // The valid bit is taken again, although both compares hold it, so that an unset report
      // alone shows that nothing matches
      tail_match = flags[source].valid && tail_select[source] != '0;
      job_match = flags[source].valid && attempt_match[source] && !tail_match;

      for (int unsigned index = 0; index < CONTEXT_COUNT; index++) begin
        if (tail_match && tail_select[source][index]) begin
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

// Scoreboard of the whole block
//
// Every rising edge we take the cycle's port events in a fixed order, so that requests that
// meet in one cycle are resolved the way the interface rules them: presentations and aborts
// first, then IRQ_STATUS clears, admission, commit, abort and parity writes, input beats,
// output beats, completions, the counter and tracker updates of the previous cycle's completion,
// and counter clears last. IRQ_STATUS and the per-slot counters are cleared in the first cycle of
// the write's access phase, one cycle before the access completes.
module acf_tb_scoreboard #(
    parameter int MAX_JOBS = 4096,
    parameter int MAX_ALTS = 8192,
    parameter int MAX_DATA = 1 << 17,
    parameter int MAX_ITEMS = 16384,
    parameter int MAX_RECORDS = 16384,
    parameter longint WATCHDOG_CYCLES = 20000
) (
    input logic clk,
    input logic rst_n,

    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr,

    input logic       cmd_valid,
    input logic       cmd_ready,
    input logic [7:0] cmd_tag,
    input logic [2:0] cmd_slot,
    input logic [1:0] cmd_reads,
    input logic [1:0] cmd_op,
    input int         cmd_job,

    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input int   beat_item,
    input int   beat_index,
    input logic beat_stray,
    input logic beat_stray_wait,

    input logic [31:0] m_axis_tdata,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic        m_axis_tlast,
    input logic [ 7:0] m_axis_tuser,

    input logic        cpl_valid,
    input logic        cpl_ready,
    input logic [ 7:0] cpl_tag,
    input logic [ 2:0] cpl_status,
    input logic        cpl_retry,
    input logic [ 1:0] cpl_stage,
    input logic [ 3:0] cpl_iterations,
    input logic [10:0] cpl_corrected,
    input logic [10:0] cpl_up,
    input logic [ 2:0] cpl_slot,
    input logic        cpl_bank,
    input logic [ 1:0] cpl_restarts,

    input logic [63:0] read_offset,
    input int          offset_job,
    input int          offset_value,

    input  int          gate_job,
    output logic        gate_open,
    input  int          skip_job,
    output logic        gate_skip,
    output logic [63:0] cycle
);

  localparam int NONE = 'hFFFF;
  localparam int SLOTS = 8;
  localparam int TAGS = 256;

  // Completion status
  localparam int OK = 0;
  localparam int UNCORRECTABLE = 1;
  localparam int PROFILE_ERROR = 2;
  localparam int FRAMING_ERROR = 3;
  localparam int INVALID = 4;
  localparam int ABORTED = 5;
  localparam int STATE_ERROR = 6;
  localparam int STAGE_NONE = 0;
  localparam int STAGE_HARD = 1;
  localparam int STAGE_SOFT1 = 2;
  localparam int STAGE_SOFT3 = 3;
  localparam int HISTOGRAM_BINS = 9;

  // Completion paths of the model's results
  localparam int PATH_HARD = 0;
  localparam int PATH_SOFT_AFTER_HARD = 1;
  localparam int PATH_SOFT = 2;
  localparam int PATH_EITHER = 3;

  // Model annotations
  localparam int INVALID_COMMAND = 1;
  localparam int INVALID_TAG = 2;
  localparam int ABORT_NONE = 0;
  localparam int ABORT_KNOWN = 1;

  // Registers and interrupt bits
  localparam logic [11:0] REG_ABORT = 12'h008;
  localparam logic [11:0] REG_COMMIT = 12'h00C;
  localparam logic [11:0] REG_PARITY_INJECT = 12'h014;
  localparam logic [11:0] REG_DROP_COUNT = 12'h018;
  localparam logic [11:0] REG_TRACK_BOUND = 12'h028;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h400;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h404;
  localparam logic [11:0] REG_TRACK_OFFSET = 12'h440;
  localparam logic [11:0] REG_TRACK_ACCUMULATOR = 12'h460;
  localparam logic [11:0] REG_TRACK_END = 12'h480;
  localparam logic [11:0] REG_COUNTERS = 12'h500;
  localparam logic [11:0] REG_COUNTERS_END = 12'h700;
  localparam logic [5:0] COUNTER_CORRECTED = 6'h00;
  localparam logic [5:0] COUNTER_UP = 6'h30;
  localparam logic [6:0] IRQ_DONE = 7'b0000001;
  localparam logic [6:0] IRQ_UNCORRECTABLE = 7'b0000010;
  localparam logic [6:0] IRQ_ERROR = 7'b0000100;
  localparam logic [6:0] IRQ_DROP = 7'b0001000;
  localparam logic [6:0] IRQ_COMMIT = 7'b0010000;
  localparam logic [6:0] IRQ_STATE = 7'b0100000;
  localparam logic [6:0] IRQ_TRACK = 7'b1000000;

  // A state parity error may be counted up to a phase slot and 16 cycles after the completion
  // of its job, so the testbench view of the state registers settles this long after it
  localparam longint STATE_SETTLE = 200;
  localparam int STATE_UNKNOWN = 2;

  // Cover points
  localparam int COVER_TAG_REUSE = 0;
  localparam int COVER_ABORT_EDGE = 1;
  localparam int COVER_ABORT_FINISHED = 2;
  localparam int COVER_COMMIT_ADMISSION = 3;
  localparam int COVER_CLEAR_UPDATE = 4;
  localparam int COVER_IRQ_CLEAR_EVENT = 5;
  localparam int COVER_ABORT_ADMISSION = 6;
  localparam int COVER_DROP_CLEAR = 7;
  localparam int COVER_MARK_ADMISSION = 10;
  localparam int COVER_MARK_HANDSHAKE = 11;
  localparam int COVER_MARK_AGAIN = 12;

  // Jobs from the case
  int j_tag[MAX_JOBS];
  int j_slot[MAX_JOBS];
  int j_reads[MAX_JOBS];
  int j_op[MAX_JOBS];
  int j_invalid[MAX_JOBS];
  int j_tag_uncertain[MAX_JOBS];
  int j_abort_state[MAX_JOBS];
  int j_alts[MAX_JOBS];
  int j_alt_base[MAX_JOBS];
  int j_close_item[MAX_JOBS];
  int j_close_beat[MAX_JOBS];
  logic j_close_early[MAX_JOBS];
  int j_record_base[MAX_JOBS];
  int j_records[MAX_JOBS];
  int job_count = 0;

  // Per-offset results of tracked jobs
  int t_job[MAX_RECORDS];
  int t_offset[MAX_RECORDS];
  int t_image[MAX_RECORDS];
  int t_alt_base[MAX_RECORDS];
  int t_alts[MAX_RECORDS];
  int record_count = 0;
  logic slot_tracked[SLOTS];

  // Alternatives by bound profile
  int a_gen[MAX_ALTS];
  int a_status[MAX_ALTS];
  int a_stage[MAX_ALTS];
  int a_retry[MAX_ALTS];
  int a_iterations[MAX_ALTS];
  int a_corrected[MAX_ALTS];
  int a_words[MAX_ALTS];
  int a_data_base[MAX_ALTS];
  int a_path[MAX_ALTS];
  int a_restarts[MAX_ALTS];
  int a_state_errors[MAX_ALTS];
  int a_state_last[MAX_ALTS];
  int a_cover[MAX_ALTS];
  int a_up[MAX_ALTS];
  int a_limit[MAX_ALTS];
  logic [31:0] data_mem[MAX_DATA];

  // Jobs that close at a beat of an item, as a list per item. A run of lost passes closes
  // many jobs at one first beat.
  int close_head[MAX_ITEMS];
  int close_link[MAX_JOBS];

  // What we saw of each job
  logic s_admitted[MAX_JOBS];
  logic s_collision[MAX_JOBS];
  logic s_closed[MAX_JOBS];
  logic s_presented[MAX_JOBS];
  logic s_aborted[MAX_JOBS];
  logic s_completed[MAX_JOBS];
  logic s_flushed[MAX_JOBS];
  logic s_out_done[MAX_JOBS];
  longint s_admit_cycle[MAX_JOBS];
  longint s_close_cycle[MAX_JOBS];
  longint s_close_beats[MAX_JOBS];
  longint s_present_cycle[MAX_JOBS];
  longint s_complete_cycle[MAX_JOBS];
  int s_iterations[MAX_JOBS];
  int s_restarts[MAX_JOBS];
  int s_bank[MAX_JOBS];
  int s_gen[MAX_JOBS];
  logic s_offset_taken[MAX_JOBS];
  int s_offset[MAX_JOBS];
  int s_record[MAX_JOBS];
  logic j_state_possible[MAX_JOBS];

  // Testbench view of the block state
  int owner[TAGS];
  int admission_bank[SLOTS];
  int bank_gen[SLOTS][2];
  logic commit_pending[SLOTS];
  int pending_gen[SLOTS];
  int live[SLOTS][2];
  longint corrected_count[SLOTS];
  longint uncorrectable_count[SLOTS];
  longint histogram_count[SLOTS][HISTOGRAM_BINS];
  longint up_count[SLOTS];
  int drop_count;
  bit drop_due;
  logic [6:0] irq_status;
  logic [6:0] irq_enable;
  longint state_low[SLOTS];
  longint state_high[SLOTS];
  logic state_count_unknown[SLOTS];
  logic [31:0] last_allowed[$];
  int state_irq;
  longint state_quiet_from;
  longint last_state_clear;
  int order[$];
  logic update_next;
  int update_next_slot;
  int update_next_status;
  int update_next_corrected;
  int update_next_stage;
  int update_next_iterations;
  int update_next_up;
  logic update_now;
  int update_slot;
  int update_status;
  int update_corrected;
  int update_stage;
  int update_iterations;
  int update_up;
  int abort_job[$];
  longint abort_cycle[$];
  longint beats_accepted;
  longint last_stray_cycle;
  int stray_seen_item;
  int stray_seen_beat;
  longint last_access_cycle;
  longint last_reset_cycle;
  longint recent_completions[$];

  // APB access phase in progress, and what a read of a tracker register or counter must return,
  // as the registers stood in the first cycle of its access phase
  logic in_access;
  logic read_checked;
  logic [31:0] read_expected;
  logic [31:0] read_mask;
  logic [31:0] read_corrected;
  logic read_irq_track;
  logic pslverr_predicted;
  logic pslverr_expected;

  // Output stream position
  logic out_in_job;
  int out_job;
  int out_beat;
  logic cpl_shown;

  // Sequencer side data for the next APB write
  int meta_gen = NONE;
  int meta_rebind = 0;

  // Completions seen, for the log
  int tally_status[8];
  int tally_stage[4];
  int tally_iterations[HISTOGRAM_BINS];
  int tally_restarts;

  int errors;
  int checks;
  int cover_hits;
  longint last_progress;
  longint last_completion;
  longint wait_start;
  longint first_cmd_after_mark;
  logic marking;
  logic first_after_reset;
  int first_cycle_job;
  int first_cycle_item;

  acf_tb_tracker #(.SLOTS(SLOTS)) u_tracker ();

  function automatic void fail(input string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  function automatic void check(input logic ok, input string message);
    checks++;
    if (!ok) fail(message);
  endfunction

  // Every job entry free
  function automatic void clear_jobs();
    foreach (s_admitted[job]) begin
      s_admitted[job] = 1'b0;
      s_collision[job] = 1'b0;
      s_closed[job] = 1'b0;
      s_presented[job] = 1'b0;
      s_aborted[job] = 1'b0;
      s_completed[job] = 1'b0;
      s_flushed[job] = 1'b0;
      s_out_done[job] = 1'b0;
      s_offset_taken[job] = 1'b0;
      s_record[job] = -1;
    end
  endfunction

  // Fields of a line, counted by hand because Verilator's $sscanf gives -1 for a short line
  function automatic int field_count(input string line);
    int   count = 0;
    logic in_field = 1'b0;
    logic blank;
    for (int index = 0; index < line.len(); index++) begin
      blank = line[index] == " " || line[index] == "\t" || line[index] == "\n" || line[index] == "\r";
      if (!blank && !in_field) count++;
      in_field = !blank;
    end
    return count;
  endfunction

  // One record of a case file, or 0 at its end. A line with another number of fields is refused,
  // so that a case written for another format cannot be read silently.
  function automatic logic read_record(input int fd, input string file, input int count,
                                       output int f[16]);
    string line;
    int found;
    forever begin
      if ($fgets(line, fd) == 0) return 1'b0;
      found = field_count(line);
      if (found == 0) continue;
      if (found != count) begin
        $fatal(1, "%s has %0d fields in a line, not %0d: %s", file, found, count, line);
      end
      void'($sscanf(
          line,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          f[0],
          f[1],
          f[2],
          f[3],
          f[4],
          f[5],
          f[6],
          f[7],
          f[8],
          f[9],
          f[10],
          f[11],
          f[12],
          f[13],
          f[14],
          f[15]
      ));
      return 1'b1;
    end
  endfunction

  // Case files. A long case comes in parts, and the next part is loaded once every job of the
  // last one has completed, so that it takes the job, result and item entries over.
  function automatic void load(input string dir);
    int fd;
    int f[16];
    int count;
    string file;
    if (order.size() != 0 || abort_job.size() != 0) begin
      $fatal(1, "the case in %s is loaded while %0d jobs are outstanding", dir, order.size());
    end
    if (job_count != 0) $display("[%0d] jobs of the case from %s", cycle, dir);
    clear_jobs();
    file = {dir, "/jobs.txt"};
    fd   = $fopen(file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", file);
    count = 0;
    while (read_record(
        fd, file, 15, f
    )) begin
      if (count >= MAX_JOBS) $fatal(1, "too many jobs in the case");
      j_tag[count] = f[0];
      j_slot[count] = f[1];
      j_reads[count] = f[2];
      j_op[count] = f[3];
      j_invalid[count] = f[4];
      j_tag_uncertain[count] = f[5];
      j_abort_state[count] = f[6];
      j_alts[count] = f[7];
      j_alt_base[count] = f[8];
      j_close_item[count] = f[9];
      j_close_beat[count] = f[10];
      j_record_base[count] = f[12];
      j_records[count] = f[13];
      j_close_early[count] = f[14] != 0;
      count++;
    end
    $fclose(fd);
    job_count = count;
    file = {dir, "/alts.txt"};
    fd = $fopen(file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", file);
    count = 0;
    while (read_record(
        fd, file, 15, f
    )) begin
      if (count >= MAX_ALTS) $fatal(1, "too many results in the case");
      a_gen[count] = f[0];
      a_status[count] = f[1];
      a_stage[count] = f[2];
      a_retry[count] = f[3];
      a_iterations[count] = f[4];
      a_corrected[count] = f[5];
      a_words[count] = f[6];
      a_data_base[count] = f[7];
      a_path[count] = f[8];
      a_restarts[count] = f[9];
      a_state_errors[count] = f[10];
      a_state_last[count] = f[11];
      a_cover[count] = f[12];
      a_up[count] = f[13];
      a_limit[count] = f[14];
      count++;
    end
    $fclose(fd);
    load_records(dir);
    $readmemh({dir, "/data.hex"}, data_mem);
    for (int item = 0; item < MAX_ITEMS; item++) close_head[item] = -1;
    stray_seen_item = -1;
    foreach (slot_tracked[slot]) slot_tracked[slot] = 1'b0;
    for (int job = 0; job < job_count; job++) begin
      if (j_records[job] != 0) slot_tracked[j_slot[job]] = 1'b1;
      s_record[job] = -1;
      j_state_possible[job] = 1'b0;
      for (int alt = j_alt_base[job]; alt < j_alt_base[job] + j_alts[job]; alt++) begin
        if (a_state_errors[alt] != 0) j_state_possible[job] = 1'b1;
      end
      for (
          int record = j_record_base[job]; record < j_record_base[job] + j_records[job]; record++
      ) begin
        for (int alt = t_alt_base[record]; alt < t_alt_base[record] + t_alts[record]; alt++) begin
          if (a_state_errors[alt] != 0) j_state_possible[job] = 1'b1;
        end
      end
      close_link[job] = -1;
      if (j_close_item[job] != NONE) begin
        close_link[job] = close_head[j_close_item[job]];
        close_head[j_close_item[job]] = job;
      end
    end
  endfunction

  // Per-offset records of tracked jobs, which a case without tracked jobs may leave out
  function automatic void load_records(input string dir);
    int fd;
    int f[16];
    int needed = 0;
    string file = {dir, "/track.txt"};
    for (int job = 0; job < job_count; job++) begin
      if (j_records[job] != 0) needed = j_record_base[job] + j_records[job];
    end
    record_count = 0;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      if (needed != 0) $fatal(1, "cannot open %s", file);
      return;
    end
    while (read_record(
        fd, file, 5, f
    )) begin
      if (record_count >= MAX_RECORDS) $fatal(1, "too many track records in the case");
      t_job[record_count] = f[0];
      t_offset[record_count] = int'(signed'(8'(f[1])));
      t_image[record_count] = f[2];
      t_alt_base[record_count] = f[3];
      t_alts[record_count] = f[4];
      record_count++;
    end
    $fclose(fd);
    for (int job = 0; job < job_count; job++) begin
      for (
          int record = j_record_base[job]; record < j_record_base[job] + j_records[job]; record++
      ) begin
        if (record >= record_count || t_job[record] != job) begin
          $fatal(1, "%s: record %0d does not belong to job %0d", file, record, job);
        end
      end
    end
  endfunction

  // Results of the job at the offset it was read at, or of offset 0 until that is known
  function automatic int alt_base(input int job);
    return s_record[job] >= 0 ? t_alt_base[s_record[job]] : j_alt_base[job];
  endfunction

  function automatic int alt_count(input int job);
    return s_record[job] >= 0 ? t_alts[s_record[job]] : j_alts[job];
  endfunction

  // Expected completion of a job, by the rules applied to what we saw
  typedef struct {
    int status;
    int stage;
    int retry;
    int iterations;
    int corrected;
    int words;
    int data_base;
    int path;
    int bank;
    int restarts;
    int up;
    int limit;
    int alt;
  } expected_t;

  function automatic expected_t result(input expected_t seen, input int alt);
    expected_t e = seen;
    e.status = a_status[alt];
    e.stage = a_stage[alt];
    e.retry = a_retry[alt];
    e.iterations = a_iterations[alt];
    e.corrected = a_corrected[alt];
    e.words = a_words[alt];
    e.data_base = a_data_base[alt];
    e.path = a_path[alt];
    e.restarts = a_restarts[alt];
    e.up = a_up[alt];
    e.limit = a_limit[alt];
    e.alt = alt;
    return e;
  endfunction

  function automatic expected_t expected(input int job);
    expected_t e;
    e.stage = STAGE_NONE;
    e.retry = 0;
    e.iterations = 0;
    e.corrected = 0;
    e.words = 0;
    e.data_base = 0;
    e.path = 0;
    e.bank = 0;
    e.restarts = 0;
    e.up = 0;
    e.limit = 0;
    e.alt = -1;
    if (j_invalid[job] != 0 || s_collision[job]) begin
      e.status = INVALID;
      return e;
    end
    e.bank = s_bank[job];
    if (s_aborted[job]) begin
      e.status = ABORTED;
      return e;
    end
    for (int alt = alt_base(job); alt < alt_base(job) + alt_count(job); alt++) begin
      if (a_gen[alt] == s_gen[job]) return result(e, alt);
    end
    fail($sformatf(
         "job %0d is bound to profile version %0d, for which the model has no result",
         job,
         s_gen[job]
         ));
    e.status = -1;
    return e;
  endfunction

  function automatic logic has_data(input int status);
    return status == OK || status == UNCORRECTABLE;
  endfunction

  // The model may allow several outcomes of a job under one profile version when a state parity
  // flip may or may not be found. The completion picks the one with its status and restarts.
  function automatic expected_t expected_seen(input int job);
    expected_t e = expected(job);
    if (e.alt < 0) return e;
    for (int alt = alt_base(job); alt < alt_base(job) + alt_count(job); alt++) begin
      if (a_gen[alt] == s_gen[job] && a_status[alt] == int'(cpl_status)
          && a_restarts[alt] == int'(cpl_restarts) && a_iterations[alt] == int'(cpl_iterations)) begin
        return result(e, alt);
      end
    end
    return e;
  endfunction

  // Outcomes of the job's profile version with the same completion as alt
  function automatic logic same_outcome(input int job, input int alt, input int other);
    return a_gen[other] == a_gen[alt] && a_status[other] == a_status[alt]
        && a_restarts[other] == a_restarts[alt] && a_iterations[other] == a_iterations[alt];
  endfunction

  function automatic int most_restarts(input int job);
    int most = 0;
    for (int alt = alt_base(job); alt < alt_base(job) + alt_count(job); alt++) begin
      if (a_gen[alt] == s_gen[job] && a_restarts[alt] > most) most = a_restarts[alt];
    end
    return most;
  endfunction

  // State registers settle once no job that may count an error is outstanding, and a while
  // after the last one completed
  function automatic logic state_settled();
    foreach (order[i]) if (j_state_possible[order[i]]) return 1'b0;
    return longint'(cycle) >= state_quiet_from;
  endfunction

  // Counted errors of a completed job, as the range and the STATE_ERROR_LAST values allowed
  function automatic void count_state(input int job, input expected_t e, input logic aborted);
    int low = -1;
    int high = 0;
    logic [31:0] lasts[$];
    logic [31:0] kept[$];
    int slot = j_slot[job];
    // An aborted job has no matched outcome but may have met any error of its outcomes first
    if (!j_state_possible[job] || (e.alt < 0 && !aborted)) return;
    for (int alt = alt_base(job); alt < alt_base(job) + alt_count(job); alt++) begin
      if (a_gen[alt] != s_gen[job]) continue;
      if (!aborted && !same_outcome(job, e.alt, alt)) continue;
      if (low < 0 || a_state_errors[alt] < low) low = a_state_errors[alt];
      if (a_state_errors[alt] > high) high = a_state_errors[alt];
      if (a_state_errors[alt] != 0) lasts.push_back(32'(a_state_last[alt]) | 32'h8000_0000);
    end
    if (aborted) low = 0;
    if (low < 0) low = 0;
    state_low[slot] += longint'(low);
    state_high[slot] += longint'(high);
    if (low > 0) begin
      last_allowed = lasts;
      state_irq = last_state_clear < s_admit_cycle[job] ? 1 : STATE_UNKNOWN;
    end else if (high > 0) begin
      kept = last_allowed;
      foreach (lasts[i]) kept.push_back(lasts[i]);
      last_allowed = kept;
      if (state_irq == 0) state_irq = STATE_UNKNOWN;
    end
    state_quiet_from = longint'(cycle) + STATE_SETTLE;
  endfunction

  // Reads of the state registers, which the testbench knows only once they have settled
  function automatic logic state_read_ok(input int kind, input int slot, input logic [31:0] data,
                                         output logic known);
    known = state_settled();
    if (!known) return 1'b1;
    if (kind == 10) begin
      known = !state_count_unknown[slot];
      return !known || (longint'(data) >= state_low[slot] && longint'(data) <= state_high[slot]);
    end
    foreach (last_allowed[i]) if (data == last_allowed[i]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [6:0] irq_known_mask();
    return (state_irq == STATE_UNKNOWN || !state_settled()) ? ~IRQ_STATE : 7'h7F;
  endfunction

  // A job that ended in a soft stage, which HISTOGRAM counts by its iterations
  function automatic logic soft_end(input int status, input int stage, input int iterations);
    return has_data(status) && (stage == STAGE_SOFT1 || stage == STAGE_SOFT3) &&
        iterations < HISTOGRAM_BINS;
  endfunction

  // Sequencer queries
  function automatic logic all_done();
    return order.size() == 0 && !out_in_job;
  endfunction

  function automatic logic job_admitted(input int job);
    return s_admitted[job] || s_flushed[job];
  endfunction

  function automatic logic job_finished(input int job);
    return s_completed[job] || s_flushed[job];
  endfunction

  function automatic int live_value(input int slot);
    return live[slot][1] << 8 | live[slot][0];
  endfunction

  function automatic int commit_status_value();
    int value = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      value |= int'(commit_pending[slot]) << slot;
      value |= admission_bank[slot] << (8 + slot);
    end
    return value;
  endfunction

  function automatic void set_meta(input int gen, input int rebind);
    meta_gen = gen;
    meta_rebind = rebind;
  endfunction

  // Completions in the cycles from since to now, for registers that may lag a little
  function automatic int completions_since(input longint since);
    int count = 0;
    foreach (recent_completions[i]) if (recent_completions[i] >= since) count++;
    return count;
  endfunction

  function automatic void mark_start();
    marking = 1'b1;
    first_cmd_after_mark = -1;
  endfunction

  function automatic void expect_first_cycle_command(input int job);
    first_cycle_job = job;
  endfunction

  function automatic void expect_first_cycle_beat(input int item);
    first_cycle_item = item;
  endfunction

  // Block state after reset
  function automatic void reset_view();
    foreach (owner[tag]) owner[tag] = -1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      admission_bank[slot] = 0;
      bank_gen[slot][0] = 0;
      bank_gen[slot][1] = 0;
      commit_pending[slot] = 1'b0;
      live[slot][0] = 0;
      live[slot][1] = 0;
      corrected_count[slot] = 0;
      uncorrectable_count[slot] = 0;
      up_count[slot] = 0;
      for (int bin = 0; bin < HISTOGRAM_BINS; bin++) histogram_count[slot][bin] = 0;
    end
    u_tracker.reset();
    drop_count  = 0;
    drop_due    = 1'b0;
    read_checked = 1'b0;
    pslverr_predicted = 1'b0;
    update_next = 1'b0;
    update_now  = 1'b0;
    irq_status  = '0;
    irq_enable  = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      state_low[slot] = 0;
      state_high[slot] = 0;
      state_count_unknown[slot] = 1'b0;
    end
    last_allowed.delete();
    last_allowed.push_back(32'h0);
    state_irq = 0;
    state_quiet_from = 0;
    last_state_clear = -1;
    while (order.size() != 0) begin
      s_flushed[order[0]] = 1'b1;
      void'(order.pop_front());
    end
    abort_job.delete();
    abort_cycle.delete();
    out_in_job = 1'b0;
    out_job = -1;
    out_beat = 0;
    cpl_shown = 1'b0;
    stray_seen_item = -1;
  endfunction

  initial begin
    clear_jobs();
    reset_view();
    cycle = 0;
    in_access = 1'b0;
    read_checked = 1'b0;
    read_expected = '0;
    read_mask = '1;
    read_corrected = '0;
    read_irq_track = 1'b0;
    pslverr_predicted = 1'b0;
    pslverr_expected = 1'b0;
    errors = 0;
    checks = 0;
    cover_hits = 0;
    last_progress = 0;
    last_completion = 0;
    beats_accepted = 0;
    last_stray_cycle = -1;
    last_access_cycle = -1;
    last_reset_cycle = -1;
    wait_start = 0;
    first_cmd_after_mark = -1;
    marking = 1'b0;
    first_after_reset = 1'b0;
    first_cycle_job = -1;
    first_cycle_item = -1;
    foreach (tally_status[i]) tally_status[i] = 0;
    foreach (tally_stage[i]) tally_stage[i] = 0;
    foreach (tally_iterations[i]) tally_iterations[i] = 0;
    tally_restarts = 0;
  end

  // Gates of the flash model
  assign gate_open = gate_job >= 0 && gate_job < MAX_JOBS
      && (s_admitted[gate_job] || s_flushed[gate_job]);
  assign gate_skip = skip_job >= 0 && skip_job < MAX_JOBS && s_collision[skip_job];

  function automatic logic [31:0] strobe_merge(input logic [31:0] old, input logic [31:0] data,
                                               input logic [3:0] strb);
    logic [31:0] merged = old;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      if (strb[byte_index]) merged[8*byte_index+:8] = data[8*byte_index+:8];
    end
    return merged;
  endfunction

  function automatic void raise_irq(input logic [6:0] bits, input logic [6:0] cleared_now);
    if ((bits & cleared_now) != 0) cover_hits |= 1 << COVER_IRQ_CLEAR_EVENT;
    irq_status |= bits;
  endfunction

  function automatic void flip_bank(input int slot, input int gen, input logic [6:0] cleared_now);
    int other = 1 - admission_bank[slot];
    bank_gen[slot][other] = gen;
    admission_bank[slot]  = other;
    raise_irq(IRQ_COMMIT, cleared_now);
  endfunction

  // The offset the flash model read a job at, which selects the job's results
  function automatic void take_offset();
    int job = offset_job;
    int slot;
    if (job < 0) return;
    if (job >= job_count) begin
      fail($sformatf("the flash model took an offset for job %0d, which the case does not have", job
           ));
      return;
    end
    slot = j_slot[job];
    check(offset_value == int'(signed'(read_offset[8*slot+:8])), $sformatf(
          "job %0d: the flash model read offset %0d, the port shows %0d for slot %0d",
          job,
          offset_value,
          int'(signed'(read_offset[8*slot+:8])),
          slot
          ));
    s_offset_taken[job] = 1'b1;
    s_offset[job] = offset_value;
    for (
        int record = j_record_base[job]; record < j_record_base[job] + j_records[job]; record++
    ) begin
      if (t_offset[record] == offset_value) s_record[job] = record;
    end
  endfunction

  // The offset port against the tracker, reported once per run of differing cycles
  logic offset_mismatch = 1'b0;

  function automatic void check_offsets();
    logic same = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (int'(signed'(read_offset[8*slot+:8])) != u_tracker.offset[slot]) same = 1'b0;
    end
    checks++;
    if (!same && !offset_mismatch) begin
      fail($sformatf(
           "read_offset %016h, the tracker holds %0d %0d %0d %0d %0d %0d %0d %0d (slots 7 to 0)",
           read_offset,
           u_tracker.offset[7],
           u_tracker.offset[6],
           u_tracker.offset[5],
           u_tracker.offset[4],
           u_tracker.offset[3],
           u_tracker.offset[2],
           u_tracker.offset[1],
           u_tracker.offset[0]
           ));
    end
    offset_mismatch = !same;
  endfunction

  // A read samples the registers in the first cycle of its access phase. TRACK_OFFSET,
  // TRACK_ACCUMULATOR, UP and the TRACK interrupt bit are checked on every read, and CORRECTED on
  // every read of a slot with tracked jobs.
  function automatic void sample_read();
    logic [11:0] offset;
    int slot;
    read_checked = 1'b0;
    read_mask = '1;
    read_irq_track = irq_status[6];
    if (paddr[1:0] != 2'b00) return;
    if (paddr == REG_IRQ_STATUS) begin
      read_checked  = 1'b1;
      read_mask     = 32'(IRQ_TRACK);
      read_expected = 32'(irq_status & IRQ_TRACK);
    end
    if (paddr >= REG_TRACK_OFFSET && paddr < REG_TRACK_ACCUMULATOR) begin
      read_checked  = 1'b1;
      read_expected = u_tracker.offset_word(int'(paddr[4:2]));
    end else if (paddr >= REG_TRACK_ACCUMULATOR && paddr < REG_TRACK_END) begin
      read_checked  = 1'b1;
      read_expected = u_tracker.accumulator_word(int'(paddr[4:2]));
    end else if (paddr >= REG_COUNTERS && paddr < REG_COUNTERS_END) begin
      offset = paddr - REG_COUNTERS;
      slot = int'(offset[8:6]);
      read_corrected = 32'(corrected_count[slot]);
      if (offset[5:0] == COUNTER_UP) begin
        read_checked  = 1'b1;
        read_expected = 32'(up_count[slot]);
      end
      if (offset[5:0] == COUNTER_CORRECTED && slot_tracked[slot]) begin
        read_checked  = 1'b1;
        read_expected = read_corrected;
      end
    end
  endfunction

  // Offset writes act in the first cycle of their access phase, and TRACK_BOUND has no wait state,
  // so its first access cycle is its only one
  function automatic void tracker_write();
    int slot;
    if (paddr[1:0] != 2'b00) return;
    if (paddr >= REG_TRACK_OFFSET && paddr < REG_TRACK_ACCUMULATOR) begin
      slot = int'(paddr[4:2]);
      pslverr_predicted = 1'b1;
      pslverr_expected = u_tracker.offset_write_refused(pwdata, pstrb);
      if (pslverr_expected) return;
      if (update_now && update_slot == slot) begin
        $display("[%0d] offset write of slot %0d meets the update of a completion of the slot",
                 cycle, slot);
      end
      u_tracker.write_offset(slot, int'(signed'(pwdata)));
    end else if (paddr >= REG_TRACK_ACCUMULATOR && paddr < REG_TRACK_END) begin
      pslverr_predicted = 1'b1;
      pslverr_expected  = 1'b1;
    end else if (paddr == REG_TRACK_BOUND) begin
      pslverr_predicted = 1'b1;
      pslverr_expected  = u_tracker.bound_write_refused(pwdata, pstrb);
      if (pstrb[0] && !pslverr_expected) u_tracker.write_bound(int'(pwdata[6:0]));
    end
  endfunction

  // Per-cycle processing
  logic apb_done;
  logic access_first;
  logic cmd_fire;
  logic in_fire;
  logic out_fire;
  logic cpl_fire;
  logic [6:0] cleared_now;
  int admitted_slot;
  longint closed_waiting;

  always @(posedge clk) begin
    apb_done = psel && penable && pready;
    access_first = psel && penable && !in_access;
    in_access = psel && penable && !pready;
    cmd_fire = cmd_valid && cmd_ready;
    in_fire = s_axis_tvalid && s_axis_tready;
    out_fire = m_axis_tvalid && m_axis_tready;
    cpl_fire = cpl_valid && cpl_ready;
    cleared_now = '0;
    admitted_slot = -1;
    if (access_first) last_access_cycle = longint'(cycle);
    take_offset();

    if (!rst_n) begin
      reset_view();
      last_reset_cycle = longint'(cycle);
      first_after_reset = 1'b1;
      last_progress = longint'(cycle);
    end else begin
      if (cmd_fire || in_fire || out_fire || cpl_fire || apb_done) last_progress = longint'(cycle);
      update_now = update_next;
      update_slot = update_next_slot;
      update_status = update_next_status;
      update_corrected = update_next_corrected;
      update_stage = update_next_stage;
      update_iterations = update_next_iterations;
      update_up = update_next_up;
      update_next = 1'b0;

      // The command and APB access of the first cycle after reset must be taken at once
      if (first_after_reset) begin
        if (first_cycle_job >= 0) begin
          check(cmd_fire && cmd_job == first_cycle_job,
                "the command presented in the first cycle after reset was not accepted");
          first_cycle_job = -1;
        end
        if (first_cycle_item >= 0) begin
          check(s_axis_tvalid && beat_item == first_cycle_item && beat_index == 0, $sformatf(
                "the first beat of item %0d was not presented in the first cycle after reset",
                first_cycle_item));
          first_cycle_item = -1;
        end
        first_after_reset = 1'b0;
      end

      // Tracker registers as they stand in this cycle
      check_offsets();
      if (access_first && !pwrite) sample_read();
      if (apb_done && !pwrite && read_checked) begin
        check(!pslverr && (prdata & read_mask) == (read_expected & read_mask), $sformatf(
              "read of %03h: %08h with PSLVERR %0d, the testbench holds %08h under %08h",
              paddr,
              prdata,
              pslverr,
              read_expected,
              read_mask
              ));
        read_checked = 1'b0;
      end

      // First presentation of an output job and of a completion
      if (m_axis_tvalid && !out_in_job && out_job < 0) begin
        out_job = owner[m_axis_tuser];
        if (out_job < 0) begin
          fail($sformatf("output beat with tag %0d, which no live job owns", m_axis_tuser));
        end else begin
          if (!s_presented[out_job]) begin
            s_presented[out_job] = 1'b1;
            s_present_cycle[out_job] = longint'(cycle);
          end
          check(s_closed[out_job] && s_close_cycle[out_job] < longint'(cycle), $sformatf(
                "job %0d presents output before its last pass has closed", out_job));
          if (!order_ok(out_job)) begin
            automatic int blocker = order_blocker(out_job);
            fail($sformatf(
                 "job %0d presents output before job %0d of its path completed", out_job, blocker));
          end
        end
      end
      if (cpl_valid && !cpl_shown && order.size() != 0) begin
        automatic int job = completing_job();
        cpl_shown = 1'b1;
        if (job >= 0 && !s_presented[job]) begin
          s_presented[job] = 1'b1;
          s_present_cycle[job] = longint'(cycle);
        end
      end

      // Aborts whose cycle t + 1 has come
      while (abort_job.size() != 0 && abort_cycle[0] + 1 <= longint'(cycle)) begin
        automatic int job = abort_job.pop_front();
        automatic longint when = abort_cycle.pop_front();
        if (s_presented[job] && s_present_cycle[job] <= when + 1) begin
          if (s_present_cycle[job] == when + 1) cover_hits |= 1 << COVER_ABORT_EDGE;
        end else if (!s_completed[job]) begin
          s_aborted[job] = 1'b1;
          if (s_closed[job] && s_close_cycle[job] <= when) cover_hits |= 1 << COVER_ABORT_FINISHED;
        end
      end

      // IRQ_STATUS clears and IRQ_ENABLE writes act before this cycle's events
      if (access_first && pwrite && paddr == REG_IRQ_STATUS) begin
        cleared_now = 7'(strobe_merge('0, pwdata, pstrb));
        irq_status &= ~cleared_now;
        if (cleared_now[5]) begin
          state_irq = state_settled() ? 0 : STATE_UNKNOWN;
          last_state_clear = longint'(cycle);
        end
      end
      if (apb_done && pwrite && !pslverr && paddr == REG_IRQ_ENABLE) begin
        irq_enable = 7'(strobe_merge(32'(irq_enable), pwdata, pstrb));
      end

      // Admission
      if (cmd_fire) admit();

      // Commit, abort and parity injection
      if (apb_done && pwrite) control_write();

      // Offset and bound writes, whose PSLVERR the tracker predicts
      if (access_first && pwrite) tracker_write();
      if (apb_done && pwrite && pslverr_predicted) begin
        check(pslverr == pslverr_expected, $sformatf(
              "write of %08h to %03h with strobes %0h: PSLVERR %0d, expected %0d",
              pwdata,
              paddr,
              pstrb,
              pslverr,
              pslverr_expected
              ));
        pslverr_predicted = 1'b0;
      end

      // A stray beat counts, and raises DROP, in the cycle after it was accepted
      if (drop_due) begin
        if (drop_count < 'hFFFF) drop_count++;
        raise_irq(IRQ_DROP, cleared_now);
      end
      drop_due = 1'b0;

      // A first beat that names a later pass closes the passes ahead of it while it is held,
      // and one that cuts an open pass closes it before the beat is judged
      if (s_axis_tvalid && beat_item >= 0) begin
        for (int job = close_head[beat_item]; job >= 0; job = close_link[job]) begin
          if (j_close_early[job] && j_close_beat[job] == beat_index && !s_closed[job]) begin
            s_closed[job] = 1'b1;
            s_close_cycle[job] = longint'(cycle);
            s_close_beats[job] = beats_accepted;
          end
        end
      end

      // A stray beat is dropped in the cycle it is presented, unless it may wait while a pass
      // ahead of it is closed or filled with zeros
      if (s_axis_tvalid && beat_item >= 0 && beat_stray && !beat_stray_wait &&
          !(beat_item == stray_seen_item && beat_index == stray_seen_beat)) begin
        check(s_axis_tready, $sformatf(
              "stray beat %0d of item %0d is held instead of being dropped in the cycle it is presented",
              beat_index, beat_item));
        stray_seen_item = beat_item;
        stray_seen_beat = beat_index;
      end

      // Input beats
      if (in_fire) begin
        if (beat_item < 0) begin
          fail("input beat accepted with no beat presented");
        end else begin
          beats_accepted++;
          if (beat_stray) begin
            last_stray_cycle = longint'(cycle);
            drop_due = 1'b1;
          end
          for (int job = close_head[beat_item]; job >= 0; job = close_link[job]) begin
            if (!j_close_early[job] && j_close_beat[job] == beat_index && !s_closed[job]) begin
              s_closed[job] = 1'b1;
              s_close_cycle[job] = longint'(cycle);
              s_close_beats[job] = beats_accepted;
            end
          end
        end
      end

      // Output beats
      if (out_fire) output_beat();

      // Completions
      if (cpl_fire) complete();

      // Counter updates of the previous cycle's completion, then clears, which win
      if (update_now) begin
        if (update_status == OK) begin
          corrected_count[update_slot] += longint'(update_corrected);
          if (corrected_count[update_slot] > 64'hFFFF_FFFF) begin
            corrected_count[update_slot] = 64'hFFFF_FFFF;
          end
        end
        if (update_status == UNCORRECTABLE) begin
          if (uncorrectable_count[update_slot] < 64'hFFFF_FFFF) uncorrectable_count[update_slot]++;
        end
        if (soft_end(update_status, update_stage, update_iterations)) begin
          if (histogram_count[update_slot][update_iterations] < 64'hFFFF_FFFF) begin
            histogram_count[update_slot][update_iterations]++;
          end
        end
        if (update_status == OK) begin
          up_count[update_slot] += longint'(update_up);
          if (up_count[update_slot] > 64'hFFFF_FFFF) up_count[update_slot] = 64'hFFFF_FFFF;
        end
      end
      u_tracker.end_cycle();
      if (u_tracker.marked_now != 0) begin
        $display("[%0d] offset write of slot %0d marks %0d live jobs stale", cycle,
                 u_tracker.write_slot, u_tracker.marked_now);
      end
      if (u_tracker.marked_admitted) cover_hits |= 1 << COVER_MARK_ADMISSION;
      if (u_tracker.marked_completing) cover_hits |= 1 << COVER_MARK_HANDSHAKE;
      if (u_tracker.marked_again) cover_hits |= 1 << COVER_MARK_AGAIN;
      if (u_tracker.stepped) begin
        $display("[%0d] slot %0d steps %s to offset %0d", cycle, u_tracker.step_slot,
                 u_tracker.step_direction > 0 ? "up" : "down",
                 u_tracker.offset[u_tracker.step_slot]);
      end
      if (u_tracker.at_bound) raise_irq(IRQ_TRACK, cleared_now);
      if (apb_done && pwrite && !pslverr && paddr == REG_DROP_COUNT) begin
        if (last_stray_cycle == longint'(cycle) - 1) cover_hits |= 1 << COVER_DROP_CLEAR;
        drop_count = 0;
      end

      // A per-slot counter is cleared in the first cycle of the write's access phase
      if (access_first && pwrite && paddr >= REG_COUNTERS && paddr < REG_COUNTERS_END) begin
        automatic logic [11:0] offset = paddr - REG_COUNTERS;
        automatic int slot = int'(offset[8:6]);
        if (offset[5:0] == 6'h00 || offset[5:0] == 6'h04) begin
          if (update_now && update_slot == slot) cover_hits |= 1 << COVER_CLEAR_UPDATE;
        end
        if (offset[5:0] == COUNTER_CORRECTED) corrected_count[slot] = 0;
        if (offset[5:0] == COUNTER_UP) up_count[slot] = 0;
        if (offset[5:0] == 6'h04) uncorrectable_count[slot] = 0;
        if (offset[5:0] >= 6'h08 && offset[5:0] < 6'(8 + 4 * HISTOGRAM_BINS)) begin
          histogram_count[slot][int'(offset[5:2])-2] = 0;
        end
        if (offset[5:0] == 6'h2C) begin
          state_count_unknown[slot] = !state_settled();
          state_low[slot] = 0;
          state_high[slot] = 0;
        end
      end

      // Watchdog: jobs that have all their passes must keep completing
      closed_waiting = 0;
      foreach (order[i]) if (s_closed[order[i]]) closed_waiting++;
      if (closed_waiting == 0) wait_start = longint'(cycle);
      if (closed_waiting != 0 && longint'(cycle) - wait_start > WATCHDOG_CYCLES &&
          longint'(cycle) - last_completion > WATCHDOG_CYCLES) begin
        report_waiting();
        $fatal(1, "watchdog: %0d jobs have all their passes but nothing completed for %0d cycles",
               closed_waiting, WATCHDOG_CYCLES);
      end
    end
    cycle <= cycle + 1;
  end

  // Path of the model's result under the bound profile version, whatever an abort does
  function automatic int model_path(input int job);
    for (int alt = alt_base(job); alt < alt_base(job) + alt_count(job); alt++) begin
      if (a_gen[alt] == s_gen[job]) return a_path[alt];
    end
    return PATH_EITHER;
  endfunction

  // Paths a job may complete in, bit 0 hard and bit 1 soft. An abort that lands before the
  // path is set leaves the job in the hard path, so an aborted job may be in either.
  function automatic int paths_of(input int job);
    int path;
    if (j_invalid[job] != 0 || s_collision[job]) return 1;
    path = model_path(job);
    if (path == PATH_HARD) return 1;
    if (path == PATH_EITHER || s_aborted[job] || j_abort_state[job] != ABORT_NONE) return 3;
    return 2;
  endfunction

  // Whether job y, admitted before x, must complete before x when x completes in path p
  // (0 hard, 1 soft). Jobs that may be in either path hold nobody back. A job whose first
  // stage is soft enters the soft path at dispatch, so it may overtake an older job that is
  // still in its HARD stage.
  function automatic logic blocks(input int y, input int x, input int p);
    int y_paths = paths_of(y);
    if (y_paths == 3) return 1'b0;
    if (p == 0) return y_paths == 1;
    if (y_paths != 2) return 1'b0;
    return !(model_path(y) == PATH_SOFT_AFTER_HARD && model_path(x) == PATH_SOFT);
  endfunction

  function automatic int first_blocker(input int x, input int p);
    foreach (order[i]) begin
      if (order[i] == x) break;
      if (blocks(order[i], x, p)) return order[i];
    end
    return -1;
  endfunction

  // Completions stay in order within each path only
  function automatic logic order_ok(input int x);
    int mask = paths_of(x);
    for (int p = 0; p < 2; p++) begin
      if (mask[p] && first_blocker(x, p) < 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int order_blocker(input int x);
    int mask = paths_of(x);
    for (int p = 0; p < 2; p++) begin
      if (mask[p]) return first_blocker(x, p);
    end
    return -1;
  endfunction

  // The job a presented completion belongs to: an outstanding job with its tag that may
  // complete now, preferring one whose expected status it carries. Only an INVALID duplicate
  // shares a tag with a live job.
  function automatic int completing_job();
    int fallback = -1;
    int legal = -1;
    foreach (order[i]) begin
      automatic int job = order[i];
      if (j_tag[job] != int'(cpl_tag)) continue;
      if (fallback < 0) fallback = job;
      if (order_ok(job)) begin
        if (legal < 0) legal = job;
        if (expected(job).status == int'(cpl_status)) return job;
      end
    end
    return legal >= 0 ? legal : fallback;
  endfunction

  // Outstanding jobs, for a watchdog report
  function automatic void report_waiting();
    foreach (order[i]) begin
      automatic int job = order[i];
      automatic expected_t e = expected(job);
      $display(
          "waiting: job %0d tag %0d slot %0d reads %0d op %0d, passes %s, expected status %0d stage %0d, path %0d%s%s",
          job, j_tag[job], j_slot[job], j_reads[job], j_op[job], s_closed[job] ? "closed" : "open",
          e.status, e.stage, model_path(job), s_presented[job] ? ", presented" : "",
          s_offset_taken[job] ? $sformatf(", read at offset %0d", s_offset[job]) : "");
    end
  endfunction

  function automatic void report_completions();
    $display("COMPLETIONS OK=%0d UNCORRECTABLE=%0d PROFILE_ERROR=%0d", tally_status[OK],
             tally_status[UNCORRECTABLE], tally_status[PROFILE_ERROR]);
    $display("COMPLETIONS FRAMING_ERROR=%0d INVALID=%0d ABORTED=%0d", tally_status[FRAMING_ERROR],
             tally_status[INVALID], tally_status[ABORTED]);
    $display("COMPLETIONS STATE_ERROR=%0d RESTARTS=%0d", tally_status[STATE_ERROR], tally_restarts);
    $display("COMPLETION_STAGES HARD=%0d SOFT1=%0d SOFT3=%0d", tally_stage[STAGE_HARD],
             tally_stage[STAGE_SOFT1], tally_stage[STAGE_SOFT3]);
    $display("SOFT_ITERATIONS 0:%0d 1:%0d 2:%0d 3:%0d 4:%0d 5:%0d 6:%0d 7:%0d 8:%0d",
             tally_iterations[0], tally_iterations[1], tally_iterations[2], tally_iterations[3],
             tally_iterations[4], tally_iterations[5], tally_iterations[6], tally_iterations[7],
             tally_iterations[8]);
    u_tracker.report();
  endfunction

  function automatic void admit();
    int job = cmd_job;
    int tag;
    int slot;
    if (job < 0 || job >= job_count) begin
      fail("command accepted that the testbench did not present");
      return;
    end
    tag  = j_tag[job];
    slot = j_slot[job];
    u_tracker.admit(job, slot);
    if (marking && first_cmd_after_mark < 0) first_cmd_after_mark = longint'(cycle);
    check(
        int'(cmd_tag) == tag && int'(cmd_slot) == slot && int'(cmd_reads) == j_reads[job]
          && int'(cmd_op) == j_op[job],
        $sformatf("command %0d payload changed", job));
    s_admitted[job] = 1'b1;
    s_admit_cycle[job] = longint'(cycle);
    order.push_back(job);
    if (j_invalid[job] == INVALID_COMMAND) begin
      s_closed[job] = 1'b1;
      s_close_cycle[job] = longint'(cycle);
      return;
    end
    if (owner[tag] >= 0) begin
      // The tag is live up to and including its completion handshake cycle
      s_collision[job] = 1'b1;
      s_closed[job] = 1'b1;
      s_close_cycle[job] = longint'(cycle);
      if (cpl_valid && cpl_ready && int'(cpl_tag) == tag) cover_hits |= 1 << COVER_TAG_REUSE;
      check(j_invalid[job] == INVALID_TAG || j_tag_uncertain[job] != 0, $sformatf(
            "job %0d: tag %0d is live, but the model expected it free", job, tag));
      return;
    end
    check(j_invalid[job] != INVALID_TAG, $sformatf(
          "job %0d: tag %0d is free, but the model expected it live", job, tag));
    check(!commit_pending[slot], $sformatf(
          "job %0d admitted on slot %0d while its commit is pending", job, slot));
    owner[tag]  = job;
    s_bank[job] = admission_bank[slot];
    s_gen[job]  = bank_gen[slot][admission_bank[slot]];
    live[slot][s_bank[job]]++;
    admitted_slot = slot;
  endfunction

  function automatic void control_write();
    int   slot;
    int   store;
    logic expect_error;
    if (paddr == REG_COMMIT) begin
      slot = int'(pwdata[2:0]);
      if (pstrb != 4'hF) begin
        check(pslverr, "COMMIT with partial strobes was not refused");
        return;
      end
      expect_error = commit_pending[slot];
      check(pslverr == expect_error, $sformatf(
            "COMMIT of slot %0d: PSLVERR %0d, expected %0d", slot, pslverr, expect_error));
      if (pslverr || expect_error) return;
      if (admitted_slot == slot) cover_hits |= 1 << COVER_COMMIT_ADMISSION;
      if (live[slot][1-admission_bank[slot]] == 0) begin
        flip_bank(slot, meta_gen, cleared_now);
      end else begin
        commit_pending[slot] = 1'b1;
        pending_gen[slot] = meta_gen;
      end
    end else if (paddr == REG_PARITY_INJECT && pstrb == 4'hF && !pslverr) begin
      slot  = int'(pwdata[2:0]);
      store = int'(pwdata[5:4]);
      if (store < 2) begin
        int old_gen = bank_gen[slot][store];
        bank_gen[slot][store] = meta_gen;
        if (meta_rebind != 0) begin
          foreach (order[i]) begin
            int job = order[i];
            if (j_slot[job] == slot && s_bank[job] == store && s_gen[job] == old_gen
                && j_invalid[job] == 0 && !s_collision[job]) begin
              s_gen[job] = meta_gen;
            end
          end
        end
      end
    end else if (paddr == REG_ABORT && pstrb == 4'hF && !pslverr) begin
      // The owner in cycle t + 1, which includes a job admitted in this cycle t
      int job = owner[pwdata[7:0]];
      if (job >= 0) begin
        if (s_admit_cycle[job] == longint'(cycle)) cover_hits |= 1 << COVER_ABORT_ADMISSION;
        abort_job.push_back(job);
        abort_cycle.push_back(longint'(cycle));
      end
    end
  endfunction

  function automatic void output_beat();
    expected_t e;
    if (out_job < 0) return;
    e = expected(out_job);
    if (!has_data(e.status)) begin
      fail($sformatf(
           "job %0d (tag %0d) sends data, but its expected status is %0d",
           out_job,
           j_tag[out_job],
           e.status
           ));
      out_job = -1;
      return;
    end
    if (!out_in_job) begin
      out_in_job = 1'b1;
      out_beat   = 0;
    end
    check(int'(m_axis_tuser) == j_tag[out_job], $sformatf(
          "job %0d beat %0d: TUSER %0d, expected tag %0d",
          out_job,
          out_beat,
          m_axis_tuser,
          j_tag[out_job]
          ));
    if (out_beat < e.words) begin
      check(m_axis_tdata == data_mem[e.data_base+out_beat], $sformatf(
            "job %0d beat %0d: data %08h, expected %08h",
            out_job,
            out_beat,
            m_axis_tdata,
            data_mem[e.data_base+out_beat]
            ));
    end
    check(m_axis_tlast == (out_beat == e.words - 1), $sformatf(
          "job %0d beat %0d of %0d: TLAST %0d", out_job, out_beat, e.words, m_axis_tlast));
    out_beat++;
    if (m_axis_tlast || out_beat >= e.words) begin
      s_out_done[out_job] = out_beat == e.words;
      out_in_job = 1'b0;
      out_job = -1;
    end
  endfunction

  function automatic void complete();
    int job;
    int slot;
    expected_t e;
    cpl_shown = 1'b0;
    last_completion = longint'(cycle);
    recent_completions.push_back(longint'(cycle));
    if (recent_completions.size() > 4) void'(recent_completions.pop_front());
    if (order.size() == 0) begin
      fail($sformatf("completion for tag %0d with no job outstanding", cpl_tag));
      return;
    end
    job = completing_job();
    if (job < 0) begin
      fail($sformatf("completion for tag %0d, which no outstanding job has", cpl_tag));
      return;
    end
    if (!order_ok(job)) begin
      automatic int blocker = order_blocker(job);
      fail($sformatf(
           "job %0d (tag %0d) completes before job %0d of its path", job, j_tag[job], blocker));
    end
    e = expected_seen(job);
    slot = j_slot[job];
    if (s_aborted[job] && j_state_possible[job]) begin
      check(int'(cpl_restarts) <= most_restarts(job), $sformatf(
            "job %0d: aborted after %0d restarts, the model allows at most %0d",
            job,
            cpl_restarts,
            most_restarts(job)
            ));
    end else begin
      check(int'(cpl_restarts) == e.restarts, $sformatf(
            "job %0d (tag %0d): %0d restarts, expected %0d", job, j_tag[job], cpl_restarts, e.restarts
            ));
    end
    if (e.alt >= 0 && !s_aborted[job]) cover_hits |= a_cover[e.alt];
    check(int'(cpl_status) == e.status, $sformatf(
          "job %0d (tag %0d): status %0d, expected %0d", job, j_tag[job], cpl_status, e.status));
    check(int'(cpl_stage) == e.stage, $sformatf(
          "job %0d: stage %0d, expected %0d", job, cpl_stage, e.stage));
    check(int'(cpl_retry) == e.retry, $sformatf(
          "job %0d: retry %0d, expected %0d", job, cpl_retry, e.retry));
    check(int'(cpl_iterations) == e.iterations, $sformatf(
          "job %0d: iterations %0d, expected %0d", job, cpl_iterations, e.iterations));
    check(int'(cpl_corrected) == e.corrected, $sformatf(
          "job %0d: corrected %0d, expected %0d", job, cpl_corrected, e.corrected));
    check(int'(cpl_up) == e.up, $sformatf("job %0d: up %0d, expected %0d", job, cpl_up, e.up));
    check(int'(cpl_slot) == slot, $sformatf("job %0d: slot %0d, expected %0d", job, cpl_slot, slot
          ));
    check(int'(cpl_bank) == e.bank, $sformatf(
          "job %0d: bank %0d, expected %0d", job, cpl_bank, e.bank));
    if (has_data(e.status)) begin
      check(s_out_done[job], $sformatf("job %0d completed before all of its data was accepted", job
            ));
      check(j_records[job] == 0 || s_offset_taken[job], $sformatf(
            "tracked job %0d completed with data, but the flash model never took its offset", job));
    end
    if (j_abort_state[job] == ABORT_KNOWN) begin
      check(s_aborted[job], $sformatf("job %0d: the model says the abort must land", job));
    end else if (j_abort_state[job] == ABORT_NONE) begin
      check(!s_aborted[job], $sformatf("job %0d: aborted, but no abort could reach it", job));
    end

    // Counters take the completion in the next cycle, interrupt events in this one
    update_next = 1'b1;
    update_next_slot = slot;
    update_next_status = e.status;
    update_next_corrected = e.corrected;
    update_next_stage = e.stage;
    update_next_iterations = e.iterations;
    update_next_up = e.up;
    s_complete_cycle[job] = longint'(cycle);

    // The tracker takes the model's counts of the offset the job was read at
    u_tracker.complete(job, slot, e.status == OK && e.stage != STAGE_NONE, e.limit, e.corrected,
                       e.up);
    s_iterations[job] = int'(cpl_iterations);
    s_restarts[job]   = int'(cpl_restarts);
    if (int'(cpl_status) < 8) tally_status[cpl_status]++;
    tally_restarts += int'(cpl_restarts);
    if (has_data(int'(cpl_status))) tally_stage[cpl_stage]++;
    if (soft_end(int'(cpl_status), int'(cpl_stage), int'(cpl_iterations))) begin
      tally_iterations[cpl_iterations]++;
    end
    raise_irq(IRQ_DONE, cleared_now);
    if (e.status == UNCORRECTABLE) raise_irq(IRQ_UNCORRECTABLE, cleared_now);
    if (e.status == PROFILE_ERROR || e.status == FRAMING_ERROR || e.status == INVALID ||
        e.status == STATE_ERROR) begin
      raise_irq(IRQ_ERROR, cleared_now);
    end
    count_state(job, e, s_aborted[job]);

    // Tag and bank release
    if (owner[j_tag[job]] == job) owner[j_tag[job]] = -1;
    if (j_invalid[job] == 0 && !s_collision[job]) begin
      live[slot][s_bank[job]]--;
      if (commit_pending[slot] && live[slot][1-admission_bank[slot]] == 0) begin
        commit_pending[slot] = 1'b0;
        flip_bank(slot, pending_gen[slot], cleared_now);
      end
    end
    s_completed[job] = 1'b1;
    foreach (order[i]) begin
      if (order[i] == job) begin
        order.delete(i);
        break;
      end
    end
  endfunction

endmodule

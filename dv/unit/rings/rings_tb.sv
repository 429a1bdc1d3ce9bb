// Unit testbench of the working-state rings and their controller
module rings_tb;
  import acf_pkg::*;
  import acf_code_tables_pkg::*;

  localparam int unsigned UNIT_COUNT = 2;
  localparam int unsigned LINE_UNIT = 0;
  localparam int unsigned BIT_UNIT = 1;
  localparam int unsigned MAX_LATENCY = 8;
  localparam int unsigned JITTER = 2;
  localparam int unsigned MAX_LOAD_GAP = 3;
  localparam int unsigned MAX_START_GAP = 3;
  localparam longint unsigned CYCLE_LIMIT = 1_000_000;
  localparam int unsigned STORE_COUNT = 3;
  localparam int unsigned INJECT_PERIOD = 24;
  localparam int NOT_FLIPPED = -1;

  typedef logic [CHAN_LLR_WIDTH-1:0] chan_llr_t;
  typedef logic [LLR_WIDTH-1:0] llr_t;

  typedef struct {
    longint unsigned due;
    group_t          group;
  } return_t;

  typedef struct {
    longint unsigned          due;
    logic [CONTEXT_WIDTH-1:0] context_id;
  } expected_done_t;

  typedef struct {
    code_e                      code;
    int unsigned                iterations;
    logic [JOB_INDEX_WIDTH-1:0] job;
    logic [POS_WIDTH-1:0]       shortening;
  } job_t;

  logic clk;
  logic rst_n;

  acf_phase_if line_phase ();
  acf_phase_if bit_phase ();
  acf_chan_if load_chan ();
  acf_tap_if line_taps ();
  acf_msg_if line_msg ();
  acf_msg_tap_if bit_taps ();
  acf_llr_if vnu_llr ();
  acf_inject_if inject ();

  logic                         chan_rd_en;
  logic   [CHAN_ADDR_WIDTH-1:0] chan_rd_addr;
  group_t                       chan_rd_group;

  acf_mem_rings u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .line_phase   (line_phase.ring),
      .bit_phase    (bit_phase.ring),
      .load_chan    (load_chan.sink),
      .line_taps    (line_taps.ring),
      .line_msg     (line_msg.sink),
      .bit_taps     (bit_taps.ring),
      .vnu_llr      (vnu_llr.sink),
      .inject       (inject.sink),
      .chan_rd_en   (chan_rd_en),
      .chan_rd_addr (chan_rd_addr),
      .chan_rd_group(chan_rd_group)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Ring contents in logical order: the shared channel ring and one of each other ring per context
  chan_llr_t       chan_model        [        MAX_N];
  llr_t            llr_model         [CONTEXT_COUNT] [        MAX_N];
  line_msg_t       msg_model         [CONTEXT_COUNT] [        MAX_N];

  // Stored parity per store and position, and the injection mode that last inverted it. The
  // channel ring is kept as context 0 of its store.
  bit              parity_model      [  STORE_COUNT] [CONTEXT_COUNT] [MAX_N];
  int              flipped_by        [  STORE_COUNT] [CONTEXT_COUNT] [MAX_N];

  // Physical state of each ring: moves made in the current turn and the code of the last move
  int unsigned     ring_moves        [  STORE_COUNT] [CONTEXT_COUNT];
  code_e           ring_code         [  STORE_COUNT] [CONTEXT_COUNT];

  // Next-write injections waiting, as the bench expects them
  bit              waiting           [  STORE_COUNT] [CONTEXT_COUNT];
  int unsigned     waiting_position  [  STORE_COUNT] [CONTEXT_COUNT];

  // Injection stimulus and what the taps showed of it
  bit              injecting;
  bit              odd_producers;
  int unsigned     injections        [  STORE_COUNT] [CONTEXT_COUNT] [    2];
  int unsigned     moving_flips      [  STORE_COUNT] [CONTEXT_COUNT];
  int unsigned     inverted_reads    [  STORE_COUNT] [CONTEXT_COUNT] [    2];
  int unsigned     odd_reads;

  // Scoreboard
  longint unsigned cycle;
  int unsigned     errors;
  longint unsigned checks;
  int unsigned     phases_run;
  int unsigned     groups_checked;

  // Issue of each unit: the phase whose groups go out, and the one started in this cycle
  bit              issue_open        [   UNIT_COUNT];
  group_t          issue_fields      [   UNIT_COUNT];
  longint unsigned issue_start       [   UNIT_COUNT];
  int unsigned     issue_count       [   UNIT_COUNT];
  bit              start_now         [   UNIT_COUNT];
  group_t          start_fields      [   UNIT_COUNT];
  int unsigned     start_gap         [   UNIT_COUNT];
  int unsigned     latency           [   UNIT_COUNT];
  bit              jitter            [   UNIT_COUNT];
  return_t         returns           [   UNIT_COUNT] [            $];
  expected_done_t  dones             [   UNIT_COUNT] [            $];

  // Jobs waiting, the one in the channel ring and the one loading
  job_t            pending           [            $];
  bit              chan_ready;
  job_t            chan_job;
  bit              chan_reading;
  bit              loading;
  job_t            load_job;
  int unsigned     load_step;
  int unsigned     load_wait;
  longint unsigned load_last;
  bit              load_gaps;

  // Phase in flight on each context, from its start until its done
  bit              busy              [CONTEXT_COUNT];
  int unsigned     busy_unit         [CONTEXT_COUNT];
  group_t          phase_fields      [CONTEXT_COUNT];
  int unsigned     phase_sent        [CONTEXT_COUNT];
  int unsigned     phase_back        [CONTEXT_COUNT];
  longint unsigned phase_start       [CONTEXT_COUNT];

  // Jobs bound to the contexts
  bit              bound             [CONTEXT_COUNT];
  job_t            context_job       [CONTEXT_COUNT];
  bit              next_is_bit       [CONTEXT_COUNT];
  int unsigned     iterations_left   [CONTEXT_COUNT];
  int unsigned     contexts_allowed;

  // Cases covered, each of which must be seen at least once
  int unsigned     first_line_phases [   CODE_COUNT] [CONTEXT_COUNT];
  int unsigned     later_line_phases [   CODE_COUNT] [CONTEXT_COUNT];
  int unsigned     bit_phases        [   CODE_COUNT] [CONTEXT_COUNT];
  int unsigned     back_to_back      [   UNIT_COUNT];
  int unsigned     back_to_back_mixed[   UNIT_COUNT];
  int unsigned     back_to_back_algorithm[UNIT_COUNT];
  int unsigned     issue_draining    [   UNIT_COUNT];
  int unsigned     three_in_flight   [   UNIT_COUNT];
  int unsigned     both_units;
  int unsigned     three_busy;
  int unsigned     loaded_waiting;
  int unsigned     jitter_phases;
  int unsigned     latency_seen      [MAX_LATENCY+1];
  int unsigned     loads_in_phases;
  int unsigned     load_gaps_seen;

  // Phase lengths with the longest latency, per code, and the issue share of each unit
  longint unsigned phase_length      [   CODE_COUNT];
  longint unsigned issue_cycles      [   UNIT_COUNT];
  bit              start_gaps;
  bit              measure;

  function automatic int unsigned steps_of(code_e code);
    return (code_n(code) + 1) / LANE_COUNT;
  endfunction

  function automatic int unsigned base_of(code_e code, int unsigned step);
    return code_n(code) - (LANE_COUNT - 1) - LANE_COUNT * step;
  endfunction

  function automatic int unsigned point(code_e code, int unsigned k);
    case (code)
      CODE_63_45:   return BASE_LINE_63[k];
      CODE_255_191: return BASE_LINE_255[k];
      default:      return BASE_LINE_1023[k];
    endcase
  endfunction

  function automatic int unsigned modulo(int value, code_e code);
    int n;
    n = int'(code_n(code));
    return unsigned'(((value % n) + n) % n);
  endfunction

  function automatic llr_t widen(chan_llr_t value);
    int scaled;
    scaled = int'($signed(value)) * (1 << LLR_FRAC_BITS);
    return llr_t'(scaled);
  endfunction

  // The channel ring is context 0 of its store in the parity and ring arrays
  function automatic int unsigned ring_context(store_e store, int unsigned context_id);
    return store == STORE_CHAN ? 0 : context_id;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // Group fields the controller must issue for a step: the phase's own fields and the step's
  function automatic void check_group(string name, group_t group, group_t fields,
                                      int unsigned step);
    int unsigned steps;
    steps = steps_of(fields.code);
    checks++;
    if (group.context_id != fields.context_id || group.job != fields.job ||
        group.attempt != fields.attempt || group.code != fields.code ||
        group.from_channel != fields.from_channel || group.shortening != fields.shortening ||
        group.algorithm !== fields.algorithm || group.tau8 != fields.tau8 ||
        group.lambda8 != fields.lambda8 ||
        32'(group.step) != step || group.first != (step == 0) ||
        group.last != (step == steps - 1) || 32'(group.group_base) != base_of(
            fields.code, step
        ) || group.lane_valid != (step == 0 ? 16'h7FFF : 16'hFFFF)) begin
      fail($sformatf("%s group of step %0d has fields %p, phase %p", name, step, group, fields));
    end
  endfunction

  // An odd word at a tap is either an injection the bench made or a producer's odd parity
  function automatic void note_parity_read(store_e store, int unsigned context_id,
                                           int unsigned position, bit odd);
    int mode;
    mode = flipped_by[store][context_id][position];
    if (!odd) return;
    if (mode == NOT_FLIPPED) odd_reads++;
    else inverted_reads[store][context_id][mode]++;
  endfunction

  // Line group: lane l reads position g + l + b_k of the channel ring or its context's LLR ring
  function automatic void check_line_taps(group_t fields, int unsigned step);
    int unsigned base;
    int unsigned position;
    int unsigned context_id;
    code_e       code;
    llr_t        expected;
    bit          expected_parity;
    store_e      store;
    context_id = 32'(fields.context_id);
    code = fields.code;
    base = base_of(code, step);
    store = fields.from_channel ? STORE_CHAN : STORE_LLR;
    check_group("line", line_taps.group, fields, step);
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      for (int unsigned k = 0; k < MAX_Q; k++) begin
        if (k < code_q(code)) begin
          position = modulo(int'(base + lane + point(code, k)), code);
          expected = fields.from_channel ? widen(chan_model[position]) :
              llr_model[context_id][position];
          expected_parity = parity_model[store][ring_context(store, context_id)][position];
          note_parity_read(store, ring_context(store, context_id), position,
                           ^expected ^ expected_parity);
        end else begin
          expected = '0;
          expected_parity = 1'b0;
        end
        checks++;
        if (line_taps.parity[lane][k] !== expected_parity) begin
          fail($sformatf(
               "line tap %0d of lane %0d at step %0d, context %0d: parity %b, expected %b",
               k,
               lane,
               step,
               context_id,
               line_taps.parity[lane][k],
               expected_parity
               ));
        end
        checks++;
        if (line_taps.taps[lane][k] !== expected) begin
          fail($sformatf(
               "line tap %0d of lane %0d at step %0d, context %0d: %h, expected %h",
               k,
               lane,
               step,
               context_id,
               line_taps.taps[lane][k],
               expected
               ));
        end
      end
    end
  endfunction

  // Bit group: lane l reads the message of line g + l - b_k
  function automatic void check_bit_taps(group_t fields, int unsigned step);
    int unsigned base;
    int unsigned position;
    int unsigned context_id;
    code_e       code;
    line_msg_t   expected;
    bit          expected_parity;
    context_id = 32'(fields.context_id);
    code = fields.code;
    base = base_of(code, step);
    check_group("bit", bit_taps.group, fields, step);
    checks++;
    if (chan_rd_en !== 1'b1 || chan_rd_addr !== {fields.job, STEP_INDEX_WIDTH'(step)} ||
        chan_rd_group !== bit_taps.group) begin
      fail($sformatf("channel read of bit step %0d: en %b addr %h", step, chan_rd_en, chan_rd_addr
           ));
    end
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      for (int unsigned k = 0; k < MAX_Q; k++) begin
        if (k < code_q(code)) begin
          position = modulo(int'(base + lane) - int'(point(code, k)), code);
          expected = msg_model[context_id][position];
          expected_parity = parity_model[STORE_MSG][context_id][position];
          note_parity_read(STORE_MSG, context_id, position, ^expected ^ expected_parity);
        end else begin
          expected = '0;
          expected_parity = 1'b0;
        end
        checks++;
        if (bit_taps.parity[lane][k] !== expected_parity) begin
          fail($sformatf(
               "bit tap %0d of lane %0d at step %0d, context %0d: parity %b, expected %b",
               k,
               lane,
               step,
               context_id,
               bit_taps.parity[lane][k],
               expected_parity
               ));
        end
        checks++;
        if (bit_taps.taps[lane][k] !== expected) begin
          fail($sformatf(
               "bit tap %0d of lane %0d at step %0d, context %0d: %h, expected %h",
               k,
               lane,
               step,
               context_id,
               bit_taps.taps[lane][k],
               expected
               ));
        end
      end
    end
  endfunction

  // A unit's pipeline keeps its groups in order, whatever latency each phase draws
  function automatic longint unsigned return_due(int unsigned unit, longint unsigned issued);
    longint unsigned due;
    due = issued + 64'(latency[unit]) + 64'(jitter[unit] ? $urandom_range(0, JITTER) : 0);
    if (returns[unit].size() > 0 && due <= returns[unit][$].due) begin
      due = returns[unit][$].due + 1;
    end
    return due;
  endfunction

  // Parity a producer hands in with its word: even, or random in the runs that test odd words
  function automatic bit producer_parity(bit even);
    return odd_producers ? 1'($urandom()) : even;
  endfunction

  // A write of one position by its producer, with the waiting injection applied
  function automatic void write_parity(store_e store, int unsigned context_id,
                                       int unsigned position, bit parity);
    if (waiting[store][context_id] && waiting_position[store][context_id] == position) begin
      waiting[store][context_id] = 1'b0;
      parity_model[store][context_id][position] = !parity;
      flipped_by[store][context_id][position] = 1;
    end else begin
      parity_model[store][context_id][position] = parity;
      flipped_by[store][context_id][position]   = NOT_FLIPPED;
    end
  endfunction

  // Slot p holds position p - 15 - 16 m after m moves of a turn, and is home after the last one
  function automatic void ring_edge(store_e store, int unsigned context_id, bit move, bit last,
                                    code_e code);
    int unsigned moves;
    int unsigned n;
    int unsigned position;
    bit          named;
    if (move) begin
      ring_code[store][context_id]  = code;
      ring_moves[store][context_id] = last ? 0 : ring_moves[store][context_id] + 1;
    end
    moves = ring_moves[store][context_id];
    n = code_n(ring_code[store][context_id]);
    named = store == STORE_CHAN || 32'(inject.context_id) == context_id;
    if (!(rst_n && inject.valid && inject.at_once && inject.store == store && named)) begin
      return;
    end
    if (move) moving_flips[store][context_id]++;
    if (32'(inject.index) >= n) return;
    position = modulo(
        int'(inject.index) - int'(LANE_COUNT - 1) - int'(LANE_COUNT * moves),
        ring_code[store][context_id]
    );
    parity_model[store][context_id][position] = !parity_model[store][context_id][position];
    flipped_by[store][context_id][position] =
        flipped_by[store][context_id][position] == NOT_FLIPPED ? 0 : NOT_FLIPPED;
  endfunction

  // A written ring moves with the returning group's code, a read ring with the issuing phase's
  function automatic void ring_edges();
    bit chan_load;
    bit chan_read;
    chan_load = load_chan.valid;
    chan_read = line_taps.valid && issue_fields[LINE_UNIT].from_channel;
    ring_edge(STORE_CHAN, 0, chan_load || chan_read,
              chan_load ? load_chan.group.last : line_taps.group.last,
              chan_load ? load_chan.group.code : issue_fields[LINE_UNIT].code);
    for (int unsigned c = 0; c < CONTEXT_COUNT; c++) begin
      bit line_here;
      bit line_back_here;
      bit bit_here;
      bit bit_back_here;
      line_here = line_taps.valid && 32'(issue_fields[LINE_UNIT].context_id) == c;
      bit_here = bit_taps.valid && 32'(issue_fields[BIT_UNIT].context_id) == c;
      line_back_here = line_msg.valid && 32'(line_msg.group.context_id) == c;
      bit_back_here = vnu_llr.valid && 32'(vnu_llr.group.context_id) == c;
      ring_edge(STORE_LLR, c, bit_back_here || (line_here && !issue_fields[LINE_UNIT].from_channel),
                bit_back_here ? vnu_llr.group.last : line_taps.group.last,
                bit_back_here ? vnu_llr.group.code : issue_fields[LINE_UNIT].code);
      ring_edge(STORE_MSG, c, line_back_here || bit_here,
                line_back_here ? line_msg.group.last : bit_taps.group.last,
                line_back_here ? line_msg.group.code : issue_fields[BIT_UNIT].code);
    end
  endfunction

  // Issue of one unit in the cycle that ends at this edge
  function automatic void monitor_issue(int unsigned unit, bit valid, group_t group, bit issuing,
                                        bit issue_next_last, bit issue_last);
    return_t     item;
    int unsigned c;
    bit          next_last;
    next_last = valid && int'(group.step) + 2 == steps_of(group.code);
    checks++;
    if (issuing !== valid || issue_last !== (valid && group.last) ||
        issue_next_last !== next_last) begin
      fail($sformatf(
           "unit %0d: issuing %b, issue_next_last %b and issue_last %b with a group %b of step %0d",
           unit,
           issuing,
           issue_next_last,
           issue_last,
           valid,
           group.step
           ));
    end
    if (!issue_open[unit]) begin
      if (valid) fail($sformatf("unit %0d issued a group outside a phase", unit));
      return;
    end
    if (!valid) begin
      fail($sformatf(
           "unit %0d: step %0d of its phase not issued in cycle %0d", unit, issue_count[unit], cycle
           ));
      return;
    end
    checks++;
    if (cycle != issue_start[unit] + 1 + issue_count[unit]) begin
      fail($sformatf(
           "unit %0d: step %0d issued in cycle %0d, phase started in %0d",
           unit,
           issue_count[unit],
           cycle,
           issue_start[unit]
           ));
    end
    if (unit == LINE_UNIT) check_line_taps(issue_fields[unit], issue_count[unit]);
    else check_bit_taps(issue_fields[unit], issue_count[unit]);
    item.due   = return_due(unit, cycle);
    item.group = group;
    returns[unit].push_back(item);
    c = 32'(issue_fields[unit].context_id);
    phase_sent[c]++;
    issue_count[unit]++;
    issue_cycles[unit]++;
    groups_checked++;
    if (issue_count[unit] == steps_of(issue_fields[unit].code)) issue_open[unit] = 1'b0;
  endfunction

  // Done of one unit: exactly one cycle after the last group of a phase came back
  function automatic void monitor_done(int unsigned unit, bit done,
                                       logic [CONTEXT_WIDTH-1:0] done_context);
    int unsigned c;
    bit          due;
    due = dones[unit].size() > 0 && dones[unit][0].due == cycle;
    checks++;
    if (done !== due || (done && done_context !== dones[unit][0].context_id)) begin
      fail($sformatf("unit %0d: done %b on context %0d, expected %b", unit, done, done_context, due
           ));
    end
    if (!due) return;
    c = 32'(dones[unit][0].context_id);
    void'(dones[unit].pop_front());
    busy[c] = 1'b0;
    if (measure) phase_length[phase_fields[c].code] = cycle - phase_start[c];
    if (unit == LINE_UNIT) begin
      if (phase_fields[c].from_channel) chan_reading = 1'b0;
      next_is_bit[c] = 1'b1;
    end else begin
      next_is_bit[c] = 1'b0;
      iterations_left[c]--;
      if (iterations_left[c] == 0) bound[c] = 1'b0;
    end
  endfunction

  // Monitor: outputs of the cycle that ends at this edge
  always @(posedge clk) begin : monitor
    int unsigned in_flight;
    int unsigned busy_count;
    if (rst_n) begin
      monitor_issue(LINE_UNIT, line_taps.valid, line_taps.group, line_phase.issuing,
                    line_phase.issue_next_last, line_phase.issue_last);
      monitor_issue(BIT_UNIT, bit_taps.valid, bit_taps.group, bit_phase.issuing,
                    bit_phase.issue_next_last, bit_phase.issue_last);
      if (!bit_taps.valid && chan_rd_en) fail("channel read without a bit group");
      ring_edges();
      monitor_done(LINE_UNIT, line_phase.done, line_phase.done_context);
      monitor_done(BIT_UNIT, bit_phase.done, bit_phase.done_context);

      // Phases started in this cycle issue from the next
      for (int unsigned unit = 0; unit < UNIT_COUNT; unit++) begin
        if (start_now[unit]) begin
          issue_open[unit]   = 1'b1;
          issue_fields[unit] = start_fields[unit];
          issue_start[unit]  = cycle;
          issue_count[unit]  = 0;
          start_now[unit]    = 1'b0;
        end
      end

      // What the cycle showed
      busy_count = 0;
      for (int unsigned c = 0; c < CONTEXT_COUNT; c++) busy_count += busy[c];
      if (busy_count == CONTEXT_COUNT) three_busy++;
      for (int unsigned unit = 0; unit < UNIT_COUNT; unit++) begin
        in_flight = 0;
        for (int unsigned c = 0; c < CONTEXT_COUNT; c++) begin
          if (busy[c] && busy_unit[c] == unit) in_flight++;
        end
        if (issue_open[unit] && in_flight >= 2) issue_draining[unit]++;
        if (in_flight >= 3) three_in_flight[unit]++;
      end
    end
    cycle++;
  end

  // Loader and its jobs
  function automatic bit any_busy();
    for (int unsigned c = 0; c < CONTEXT_COUNT; c++) begin
      if (busy[c]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void drive_load();
    group_t group;
    int unsigned base;
    load_chan.valid = 1'b0;
    load_chan.group = group_t'({$urandom(), $urandom()});
    load_chan.meta  = word_meta_t'($urandom());
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      load_chan.llr[lane] = chan_llr_t'($urandom());
    end
    load_chan.read0  = LANE_COUNT'($urandom());
    load_chan.parity = LANE_COUNT'($urandom());
    if (!loading && !chan_ready && !chan_reading && pending.size() > 0) begin
      loading   = 1'b1;
      load_job  = pending.pop_front();
      load_step = 0;
      load_wait = load_gaps ? $urandom_range(0, MAX_LOAD_GAP) : 0;
    end
    if (!loading) return;
    if (load_wait > 0) begin
      load_wait--;
      return;
    end

    // Loader groups carry the job's code and shortening. Their context field means nothing to
    // the ring, so the bench fills it at random.
    base = base_of(load_job.code, load_step);
    group = '0;
    group.context_id = CONTEXT_WIDTH'($urandom());
    group.code = load_job.code;
    group.shortening = load_job.shortening;
    group.step = STEP_INDEX_WIDTH'(load_step);
    group.first = load_step == 0;
    group.last = load_step == steps_of(load_job.code) - 1;
    group.group_base = POS_WIDTH'(base);
    group.lane_valid = load_step == 0 ? 16'h7FFF : 16'hFFFF;
    load_chan.valid = 1'b1;
    load_chan.group = group;
    load_chan.meta = '{
        job: load_job.job,
        attempt: '0,
        code: load_job.code,
        shortening: load_job.shortening
    };
    if (any_busy()) loads_in_phases++;
    if (load_step > 0 && cycle > load_last + 1) load_gaps_seen++;
    load_last = cycle;
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      load_chan.parity[lane] = producer_parity(^load_chan.llr[lane]);
      if (group.lane_valid[lane]) begin
        chan_model[base+lane] = load_chan.llr[lane];
        write_parity(STORE_CHAN, 0, base + lane, load_chan.parity[lane]);
      end
    end
    if (group.last) begin
      loading    = 1'b0;
      chan_ready = 1'b1;
      chan_job   = load_job;
    end else begin
      load_step++;
      load_wait = load_gaps ? $urandom_range(0, MAX_LOAD_GAP) : 0;
    end
  endfunction

  // Line unit and bit update: returning groups with random payloads, in order per unit
  function automatic void note_return(int unsigned unit, group_t group);
    int unsigned c;
    c = 32'(group.context_id);
    phase_back[c]++;
    if (phase_back[c] == steps_of(phase_fields[c].code) && phase_sent[c] == phase_back[c]) begin
      dones[unit].push_back('{due: cycle + 1, context_id: group.context_id});
    end
  endfunction

  function automatic void drive_returns();
    return_t item;
    int unsigned base;
    int unsigned c;
    line_msg.valid = 1'b0;
    line_msg.group = group_t'({$urandom(), $urandom()});
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      line_msg.msg[lane] = line_msg_t'($urandom());
    end
    vnu_llr.valid = 1'b0;
    vnu_llr.group = group_t'({$urandom(), $urandom()});
    vnu_llr.meta  = word_meta_t'($urandom());
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      vnu_llr.llr[lane] = llr_t'($urandom());
    end
    vnu_llr.hard = LANE_COUNT'($urandom());
    vnu_llr.parity = LANE_COUNT'($urandom());
    line_msg.parity = LANE_COUNT'($urandom());

    if (returns[LINE_UNIT].size() > 0 && returns[LINE_UNIT][0].due <= cycle) begin
      item = returns[LINE_UNIT].pop_front();
      base = 32'(item.group.group_base);
      c = 32'(item.group.context_id);
      line_msg.valid = 1'b1;
      line_msg.group = item.group;
      for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
        line_msg.parity[lane] = producer_parity(^line_msg.msg[lane]);
        if (item.group.lane_valid[lane]) begin
          msg_model[c][base+lane] = line_msg.msg[lane];
          write_parity(STORE_MSG, c, base + lane, line_msg.parity[lane]);
        end
      end
      note_return(LINE_UNIT, item.group);
    end

    if (returns[BIT_UNIT].size() > 0 && returns[BIT_UNIT][0].due <= cycle) begin
      item = returns[BIT_UNIT].pop_front();
      base = 32'(item.group.group_base);
      c = 32'(item.group.context_id);
      vnu_llr.valid = 1'b1;
      vnu_llr.group = item.group;
      vnu_llr.meta = '{
          job: item.group.job,
          attempt: item.group.attempt,
          code: item.group.code,
          shortening: item.group.shortening
      };
      for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
        vnu_llr.parity[lane] = producer_parity(^vnu_llr.llr[lane]);
        if (item.group.lane_valid[lane]) begin
          llr_model[c][base+lane] = vnu_llr.llr[lane];
          write_parity(STORE_LLR, c, base + lane, vnu_llr.parity[lane]);
        end
      end
      note_return(BIT_UNIT, item.group);
    end
  endfunction

  // Launcher of one unit. It may start in any cycle in which the unit takes a start, including
  // the cycle of the last group of the phase before, on a context whose previous phase is done.
  function automatic void drive_phase(int unsigned unit);
    bit          can_start;
    int          choices      [$];
    int          free_contexts[$];
    int unsigned c;
    group_t      fields;
    bit          from_channel;
    bit          follows;
    if (unit == LINE_UNIT) begin
      can_start = (!line_phase.issuing && !issue_open[unit]) || line_phase.issue_last;
      follows   = line_phase.issue_last;
    end else begin
      can_start = (!bit_phase.issuing && !issue_open[unit]) || bit_phase.issue_last;
      follows   = bit_phase.issue_last;
    end
    if (!can_start) return;
    if (start_gap[unit] > 0) begin
      start_gap[unit]--;
      return;
    end

    for (int unsigned ctx = 0; ctx < contexts_allowed; ctx++) begin
      if (busy[ctx] || !bound[ctx]) continue;
      if ((unit == BIT_UNIT) == next_is_bit[ctx]) choices.push_back(ctx);
    end
    if (unit == LINE_UNIT && chan_ready) begin
      for (int unsigned ctx = 0; ctx < contexts_allowed; ctx++) begin
        if (!bound[ctx] && !busy[ctx]) free_contexts.push_back(ctx);
      end
      if (free_contexts.size() > 0) begin
        choices.push_back(CONTEXT_COUNT + free_contexts[$urandom_range(0, free_contexts.size()-1)]);
      end
    end
    if (choices.size() == 0) return;
    c = choices[$urandom_range(0, choices.size()-1)];
    from_channel = c >= CONTEXT_COUNT;
    if (from_channel) begin
      c -= CONTEXT_COUNT;
      bound[c] = 1'b1;
      context_job[c] = chan_job;
      iterations_left[c] = chan_job.iterations;
      next_is_bit[c] = 1'b0;
      chan_ready = 1'b0;
      chan_reading = 1'b1;
    end

    fields = '0;
    fields.context_id = CONTEXT_WIDTH'(c);
    fields.job = context_job[c].job;
    fields.attempt = ATTEMPT_WIDTH'($urandom());
    fields.code = context_job[c].code;
    fields.from_channel = from_channel;
    fields.shortening = context_job[c].shortening;
    fields.algorithm = algorithm_e'($urandom_range(0, 1));
    fields.tau8 = SCALE_WIDTH'($urandom());
    fields.lambda8 = SCALE_WIDTH'($urandom());

    if (follows) begin
      back_to_back[unit]++;
      if (fields.context_id != issue_fields[unit].context_id &&
          fields.code != issue_fields[unit].code) begin
        back_to_back_mixed[unit]++;
      end
      if (fields.algorithm != issue_fields[unit].algorithm) back_to_back_algorithm[unit]++;
    end
    if (unit == LINE_UNIT) begin
      if (from_channel) first_line_phases[fields.code][c]++;
      else later_line_phases[fields.code][c]++;
    end else begin
      bit_phases[fields.code][c]++;
    end
    for (int unsigned ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin
      if (busy[ctx] && busy_unit[ctx] != unit) begin
        both_units++;
        break;
      end
    end

    busy[c] = 1'b1;
    busy_unit[c] = unit;
    phase_fields[c] = fields;
    phase_sent[c] = 0;
    phase_back[c] = 0;
    phase_start[c] = cycle;
    start_now[unit] = 1'b1;
    start_fields[unit] = fields;
    phases_run++;

    // Each phase draws its unit's latency, kept in order behind the groups still on their way
    if (measure) begin
      latency[unit] = MAX_LATENCY;
      jitter[unit]  = 1'b0;
    end else begin
      latency[unit] = $urandom_range(1, MAX_LATENCY);
      jitter[unit]  = $urandom_range(0, 3) == 0;
    end
    latency_seen[latency[unit]]++;
    if (jitter[unit]) jitter_phases++;
    start_gap[unit] = start_gaps ? $urandom_range(0, MAX_START_GAP) : 0;

    if (unit == LINE_UNIT) begin
      line_phase.start = 1'b1;
      line_phase.context_id = fields.context_id;
      line_phase.job = fields.job;
      line_phase.attempt = fields.attempt;
      line_phase.from_channel = fields.from_channel;
      line_phase.code = fields.code;
      line_phase.shortening = fields.shortening;
      line_phase.algorithm = fields.algorithm;
      line_phase.tau8 = fields.tau8;
      line_phase.lambda8 = fields.lambda8;
    end else begin
      bit_phase.start = 1'b1;
      bit_phase.context_id = fields.context_id;
      bit_phase.job = fields.job;
      bit_phase.attempt = fields.attempt;
      bit_phase.from_channel = fields.from_channel;
      bit_phase.code = fields.code;
      bit_phase.shortening = fields.shortening;
      bit_phase.algorithm = fields.algorithm;
      bit_phase.tau8 = fields.tau8;
      bit_phase.lambda8 = fields.lambda8;
    end
  endfunction

  // Fields outside the start cycle carry noise, since they are valid in the start cycle only
  function automatic void idle_phases();
    line_phase.start = 1'b0;
    line_phase.context_id = CONTEXT_WIDTH'($urandom());
    line_phase.job = JOB_INDEX_WIDTH'($urandom());
    line_phase.attempt = ATTEMPT_WIDTH'($urandom());
    line_phase.from_channel = 1'($urandom());
    line_phase.code = code_e'($urandom_range(0, CODE_COUNT - 1));
    line_phase.shortening = POS_WIDTH'($urandom());
    line_phase.algorithm = algorithm_e'($urandom_range(0, 1));
    line_phase.tau8 = SCALE_WIDTH'($urandom());
    line_phase.lambda8 = SCALE_WIDTH'($urandom());
    bit_phase.start = 1'b0;
    bit_phase.context_id = CONTEXT_WIDTH'($urandom());
    bit_phase.job = JOB_INDEX_WIDTH'($urandom());
    bit_phase.attempt = ATTEMPT_WIDTH'($urandom());
    bit_phase.from_channel = 1'($urandom());
    bit_phase.code = code_e'($urandom_range(0, CODE_COUNT - 1));
    bit_phase.shortening = POS_WIDTH'($urandom());
    bit_phase.algorithm = algorithm_e'($urandom_range(0, 1));
    bit_phase.tau8 = SCALE_WIDTH'($urandom());
    bit_phase.lambda8 = SCALE_WIDTH'($urandom());
  endfunction

  // Injector: a pulse now and then on a random store, context and mode. Indices stay below the
  // ring's code length, except for one at-once pulse in eight, which lands on an idle slot or none.
  bit                              replace_next;
  store_e                          replace_store;
  int unsigned                     replace_context;
  logic        [CONTEXT_WIDTH-1:0] replace_field;
  int unsigned                     replacements;

  function automatic void drive_inject();
    store_e store;
    int unsigned context_id;
    int unsigned n;
    if (replace_next) begin
      // A second next-write pulse to the same ring replaces the one just sent
      replace_next = 1'b0;
      n = code_n(ring_code[replace_store][replace_context]);
      inject.valid = 1'b1;
      inject.at_once = 1'b0;
      inject.context_id = replace_field;
      inject.store = replace_store;
      inject.index = POS_WIDTH
          '((waiting_position[replace_store][replace_context] + $urandom_range(1, n - 1)) % n);
      injections[replace_store][replace_context][1]++;
      waiting[replace_store][replace_context] = 1'b1;
      waiting_position[replace_store][replace_context] = 32'(inject.index);
      replacements++;
      return;
    end
    inject.valid = 1'b0;
    inject.at_once = 1'($urandom());
    inject.context_id = CONTEXT_WIDTH'($urandom_range(0, CONTEXT_COUNT - 1));
    inject.store = store_e'($urandom_range(0, STORE_COUNT - 1));
    inject.index = POS_WIDTH'($urandom());
    if (!injecting || $urandom_range(0, INJECT_PERIOD - 1) != 0) return;

    // The channel ring takes any context field
    store = inject.store;
    if (store == STORE_CHAN) inject.context_id = CONTEXT_WIDTH'($urandom());
    context_id = ring_context(store, 32'(inject.context_id));
    n = code_n(ring_code[store][context_id]);
    inject.valid = 1'b1;
    if (inject.at_once && $urandom_range(0, 7) == 0) begin
      inject.index = POS_WIDTH'($urandom_range(0, MAX_N - 1));
    end else begin
      inject.index = POS_WIDTH'($urandom_range(0, n - 1));
    end
    injections[store][context_id][inject.at_once?0 : 1]++;
    if (!inject.at_once) begin
      waiting[store][context_id] = 1'b1;
      waiting_position[store][context_id] = 32'(inject.index);
      replace_next = $urandom_range(0, 3) == 0;
      replace_store = store;
      replace_context = context_id;
      replace_field = store == STORE_CHAN ? CONTEXT_WIDTH'($urandom()) : inject.context_id;
    end
  endfunction

  function automatic bit work_left();
    bit left;
    left = loading || chan_ready || pending.size() > 0;
    for (int unsigned unit = 0; unit < UNIT_COUNT; unit++) begin
      left |= issue_open[unit] || start_now[unit] || returns[unit].size() > 0 ||
          dones[unit].size() > 0;
    end
    for (int unsigned c = 0; c < CONTEXT_COUNT; c++) begin
      left |= bound[c] || busy[c];
    end
    return left;
  endfunction

  // One run of jobs over the first `contexts` contexts
  task automatic run(string name, code_e job_codes[$], int unsigned contexts, bit gaps,
                     bit measured);
    job_t job;
    longint unsigned started;
    longint unsigned issued_before[UNIT_COUNT];
    foreach (job_codes[index]) begin
      job.code = job_codes[index];
      job.iterations = measured ? 2 : $urandom_range(1, 3);
      job.job = JOB_INDEX_WIDTH'($urandom());
      job.shortening = POS_WIDTH'($urandom_range(0, code_k(job.code) - 1));
      pending.push_back(job);
    end
    load_gaps = gaps;
    start_gaps = gaps;
    measure = measured;
    contexts_allowed = contexts;
    started = cycle;
    issued_before = issue_cycles;
    while (work_left()) begin
      @(posedge clk);
      #1;
      idle_phases();
      drive_phase(LINE_UNIT);
      drive_phase(BIT_UNIT);
      drive_load();
      drive_returns();
      drive_inject();
      if (cycle > CYCLE_LIMIT) begin
        fail("watchdog: the run did not finish");
        break;
      end
    end
    while (inject.valid) begin
      @(posedge clk);
      #1;
      if (replace_next) drive_inject();
      else inject.valid = 1'b0;
    end
    $display("run %s: %0d phases by cycle %0d, %0d cycles, line unit issuing %0d, bit unit %0d",
             name, phases_run, cycle, cycle - started,
             issue_cycles[LINE_UNIT] - issued_before[LINE_UNIT],
             issue_cycles[BIT_UNIT] - issued_before[BIT_UNIT]);
  endtask

  function automatic code_e random_code();
    return code_e'($urandom_range(0, CODE_COUNT - 1));
  endfunction

  code_e codes[$];

  // Every code several times, shuffled
  function automatic void every_code(int unsigned copies);
    codes.delete();
    for (int unsigned code = 0; code < CODE_COUNT; code++) begin
      repeat (copies) codes.push_back(code_e'(code));
    end
    codes.shuffle();
  endfunction

  function automatic void random_codes(int unsigned count);
    codes.delete();
    repeat (count) codes.push_back(random_code());
  endfunction

  // A next-write injection waits on every ring, then a reset, with one more pulse in its first
  // cycle, must drop them all: the jobs that follow write every position below 63
  task automatic reset_with_waiting();
    logic held_parity;
    for (int unsigned store = 0; store < STORE_COUNT; store++) begin
      for (int unsigned c = 0; c < CONTEXT_COUNT; c++) begin
        if (store == STORE_CHAN && c > 0) continue;
        @(posedge clk);
        #1;
        inject.valid = 1'b1;
        inject.at_once = 1'b0;
        inject.context_id = CONTEXT_WIDTH'(c);
        inject.store = store_e'(store);
        inject.index = POS_WIDTH'($urandom_range(0, code_n(CODE_63_45) - 1));
      end
    end
    @(posedge clk);
    #1;
    inject.context_id = '0;
    inject.store = STORE_MSG;
    inject.index = '0;
    rst_n = 1'b0;

    // An at-once pulse in a reset cycle leaves the slot alone. Slot 20 of a ring at rest holds
    // position 5, which every code has written.
    @(posedge clk);
    #1;
    inject.at_once = 1'b1;
    inject.store = STORE_CHAN;
    inject.index = POS_WIDTH'(20);
    held_parity = u_dut.u_chan_ring.parity[20];
    @(posedge clk);
    #1;
    inject.valid = 1'b0;
    checks++;
    if (u_dut.u_chan_ring.parity[20] !== held_parity) begin
      fail("an at-once injection in a reset cycle changed the slot");
    end
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    foreach (waiting[store, c]) waiting[store][c] = 1'b0;
    every_code(4);
    run("after reset with waiting injections", codes, CONTEXT_COUNT, 1'b1, 1'b0);
  endtask

  initial begin
    int unsigned total_failures;
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    checks = 0;
    phases_run = 0;
    groups_checked = 0;
    loading = 1'b0;
    chan_ready = 1'b0;
    chan_reading = 1'b0;
    foreach (issue_open[unit]) begin
      issue_open[unit] = 1'b0;
      start_now[unit] = 1'b0;
      start_gap[unit] = 0;
      issue_fields[unit] = '0;
      issue_cycles[unit] = 0;
    end
    foreach (busy[c]) begin
      busy[c] = 1'b0;
      bound[c] = 1'b0;
      next_is_bit[c] = 1'b0;
    end
    foreach (flipped_by[store, c, position]) flipped_by[store][c][position] = NOT_FLIPPED;
    foreach (ring_moves[store, c]) begin
      ring_moves[store][c] = 0;
      ring_code[store][c] = CODE_63_45;
      waiting[store][c] = 1'b0;
    end
    injecting = 1'b0;
    odd_producers = 1'b0;
    odd_reads = 0;
    replace_next = 1'b0;
    replacements = 0;
    inject.valid = 1'b0;
    inject.at_once = 1'b0;
    inject.context_id = '0;
    inject.store = STORE_CHAN;
    inject.index = '0;
    idle_phases();
    load_chan.valid = 1'b0;
    line_msg.valid  = 1'b0;
    vnu_llr.valid   = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // Each code alone, two jobs at a time with gaps
    for (int unsigned code = 0; code < CODE_COUNT; code++) begin
      codes.delete();
      repeat (2) codes.push_back(code_e'(code));
      run($sformatf("lone code %0d", code), codes, CONTEXT_COUNT, 1'b1, 1'b0);
    end

    // Three contexts with mixed codes, with and without gaps. The first pass hands in random
    // parity bits, which the taps must show as written.
    for (int unsigned pass = 0; pass < 3; pass++) begin
      random_codes(30);
      odd_producers = pass == 0;
      run($sformatf("mixed %0d", pass), codes, CONTEXT_COUNT, pass == 0, 1'b0);
    end
    odd_producers = 1'b0;

    // Back to back on both units with every code, then with two contexts only
    every_code(8);
    run("back to back", codes, CONTEXT_COUNT, 1'b0, 1'b0);
    every_code(4);
    run("two contexts", codes, 2, 1'b0, 1'b0);

    // Injections of both modes into every ring, the producers' parity even
    injecting = 1'b1;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      every_code(6);
      run($sformatf("injection %0d", pass), codes, CONTEXT_COUNT, pass == 0, 1'b0);
    end
    injecting = 1'b0;

    // Phase length with the longest latency, one job alone
    for (int unsigned code = 0; code < CODE_COUNT; code++) begin
      codes.delete();
      codes.push_back(code_e'(code));
      run($sformatf("phase length code %0d", code), codes, CONTEXT_COUNT, 1'b0, 1'b1);
      $display("PHASE LENGTH code (%0d,%0d): %0d cycles from start to done with latency %0d",
               code_n(code_e'(code)), code_k(code_e'(code)), phase_length[code], MAX_LATENCY);
    end

    reset_with_waiting();

    repeat (4) @(posedge clk);
    for (int unsigned store = 0; store < STORE_COUNT; store++) begin
      for (int unsigned c = 0; c < CONTEXT_COUNT; c++) begin
        if (store == STORE_CHAN && c > 0) continue;
        $display(
            "store %0d context %0d: injections at once %0d (%0d moving), next write %0d; inverted reads %0d, %0d",
            store, c, injections[store][c][0], moving_flips[store][c], injections[store][c][1],
            inverted_reads[store][c][0], inverted_reads[store][c][1]);
        if (inverted_reads[store][c][0] == 0 || inverted_reads[store][c][1] == 0 ||
            moving_flips[store][c] == 0) begin
          fail($sformatf("store %0d context %0d: an injection mode was never read back", store, c));
        end
      end
    end
    $display("odd words written by producers and read back: %0d, injections replaced: %0d",
             odd_reads, replacements);
    if (replacements == 0) fail("no waiting injection was replaced");
    if (odd_reads == 0) fail("no odd producer word was read back");
    for (int unsigned code = 0; code < CODE_COUNT; code++) begin
      for (int unsigned c = 0; c < CONTEXT_COUNT; c++) begin
        if (first_line_phases[code][c] == 0 || later_line_phases[code][c] == 0 ||
            bit_phases[code][c] == 0) begin
          fail($sformatf("code %0d context %0d missed a kind of phase", code, c));
        end
      end
    end
    for (int unsigned latency = 1; latency <= MAX_LATENCY; latency++) begin
      if (latency_seen[latency] == 0) fail($sformatf("latency %0d never used", latency));
    end
    for (int unsigned unit = 0; unit < UNIT_COUNT; unit++) begin
      $display(
          "unit %0d: back-to-back starts %0d (%0d on another context and code, %0d with the other algorithm), issuing while draining %0d cycles, three phases in flight %0d cycles",
          unit, back_to_back[unit], back_to_back_mixed[unit], back_to_back_algorithm[unit],
          issue_draining[unit], three_in_flight[unit]);
      if (back_to_back_mixed[unit] == 0 || issue_draining[unit] == 0) begin
        fail($sformatf("unit %0d never ran back to back while a phase drained", unit));
      end
      if (back_to_back_algorithm[unit] == 0) begin
        fail($sformatf("unit %0d never started a phase of the other algorithm back to back", unit));
      end
    end
    $display("cycles with three contexts busy %0d, starts beside the other unit %0d", three_busy,
             both_units);
    $display("load groups during phases %0d, after a gap %0d, jittered phases %0d",
             loads_in_phases, load_gaps_seen, jitter_phases);
    if (three_busy == 0 || both_units == 0 || jitter_phases == 0 || loads_in_phases == 0 ||
        load_gaps_seen == 0) begin
      fail("a kind of phase or load was never run");
    end
    total_failures = errors + u_dut.u_chk.failures;
    if (total_failures == 0 && groups_checked > 0) begin
      $display("TEST PASSED rings phases=%0d groups=%0d checks=%0d", phases_run, groups_checked,
               checks);
    end else begin
      $error("TEST FAILED rings: %0d errors, %0d checker failures, %0d groups checked", errors,
             u_dut.u_chk.failures, groups_checked);
    end
    $finish;
  end

endmodule

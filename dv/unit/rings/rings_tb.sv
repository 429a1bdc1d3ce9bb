// Unit testbench of the working-state rings and their controller
module rings_tb;
  import acf_pkg::*;
  import acf_code_tables_pkg::*;

  localparam int unsigned MAX_LATENCY = 8;
  localparam int unsigned JITTER = 2;
  localparam int unsigned MAX_LOAD_GAP = 3;
  localparam int unsigned MAX_START_GAP = 3;
  localparam longint unsigned CYCLE_LIMIT = 400_000;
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
    code_e                      code;
    int unsigned                iterations;
    logic [JOB_INDEX_WIDTH-1:0] job;
  } job_t;

  logic clk;
  logic rst_n;

  acf_phase_if phase ();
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
      .phase        (phase.ring),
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

  // Ring contents in logical order, one array per ring
  chan_llr_t       chan_model       [CONTEXT_COUNT] [        MAX_N];
  llr_t            llr_model        [CONTEXT_COUNT] [        MAX_N];
  line_msg_t       msg_model        [CONTEXT_COUNT] [        MAX_N];

  // Stored parity per store and position, and the injection mode that last inverted it
  bit              parity_model     [  STORE_COUNT] [CONTEXT_COUNT] [MAX_N];
  int              flipped_by       [  STORE_COUNT] [CONTEXT_COUNT] [MAX_N];

  // Physical state of each ring: moves made in the current turn and the code of the last move
  int unsigned     ring_moves       [  STORE_COUNT] [CONTEXT_COUNT];
  code_e           ring_code        [  STORE_COUNT] [CONTEXT_COUNT];

  // Next-write injections waiting, as the bench expects them
  bit              waiting          [  STORE_COUNT] [CONTEXT_COUNT];
  int unsigned     waiting_position [  STORE_COUNT] [CONTEXT_COUNT];

  // Injection stimulus and what the taps showed of it
  bit              injecting;
  bit              odd_producers;
  int unsigned     injections       [  STORE_COUNT] [CONTEXT_COUNT] [    2];
  int unsigned     moving_flips     [  STORE_COUNT] [CONTEXT_COUNT];
  int unsigned     inverted_reads   [  STORE_COUNT] [CONTEXT_COUNT] [    2];
  int unsigned     odd_reads;

  // Scoreboard
  longint unsigned cycle;
  int unsigned     errors;
  longint unsigned checks;
  int unsigned     slots_run;
  int unsigned     groups_checked;

  // Slot in progress
  bit              slot_open;
  longint unsigned slot_start;
  int unsigned     line_issued;
  int unsigned     bit_issued;
  int unsigned     line_returned;
  int unsigned     bit_returned;
  longint unsigned last_return;
  longint unsigned last_done;
  longint unsigned line_last_issue;
  longint unsigned bit_last_issue;
  int unsigned     line_latency;
  int unsigned     bit_latency;
  bit              jitter;
  return_t         line_queue       [            $];
  return_t         bit_queue        [            $];

  // Cases covered, each of which must be seen at least once
  int unsigned     first_line_phases[   CODE_COUNT] [CONTEXT_COUNT];
  int unsigned     later_line_phases[   CODE_COUNT] [CONTEXT_COUNT];
  int unsigned     bit_phases       [   CODE_COUNT] [CONTEXT_COUNT];
  int unsigned     both_slots;
  int unsigned     line_slots;
  int unsigned     bit_slots;
  int unsigned     jitter_slots;
  int unsigned     latency_seen     [MAX_LATENCY+1];
  int unsigned     loads_in_slots;
  int unsigned     load_gaps_seen;

  // Slot lengths with the longest latency and no gap, per code
  longint unsigned slot_length      [   CODE_COUNT];
  int unsigned     start_gap;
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

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // Group fields the controller must issue for a step
  function automatic void check_group(
      string name, group_t group, logic [CONTEXT_WIDTH-1:0] context_id,
      logic [JOB_INDEX_WIDTH-1:0] job, logic [ATTEMPT_WIDTH-1:0] attempt, code_e code,
      int unsigned step);
    int unsigned steps;
    steps = steps_of(code);
    checks++;
    if (group.context_id != context_id || group.job != job || group.attempt != attempt ||
        32'(group.step) != step || group.first != (step == 0) ||
        group.last != (step == steps - 1) || 32'(group.group_base) != base_of(
            code, step
        ) || group.lane_valid != (step == 0 ? 16'h7FFF : 16'hFFFF)) begin
      fail($sformatf("%s group of step %0d has fields %p", name, step, group));
    end
  endfunction

  // Line group: lane l reads position g + l + b_k of the source ring
  function automatic void check_line_taps();
    int unsigned                     step;
    int unsigned                     base;
    int unsigned                     position;
    logic        [CONTEXT_WIDTH-1:0] context_id;
    code_e                           code;
    llr_t                            expected;
    bit                              expected_parity;
    store_e                          store;
    step = line_issued;
    context_id = phase.line_context;
    code = phase.line_code;
    base = base_of(code, step);
    store = phase.line_first ? STORE_CHAN : STORE_LLR;
    check_group("line", line_taps.group, context_id, phase.line_job, phase.line_attempt, code,
                step);
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      for (int unsigned k = 0; k < MAX_Q; k++) begin
        if (k < code_q(code)) begin
          position = modulo(int'(base + lane + point(code, k)), code);
          expected = phase.line_first ? widen(chan_model[context_id][position]) :
              llr_model[context_id][position];
          expected_parity = parity_model[store][context_id][position];
          note_parity_read(store, context_id, position, ^expected ^ expected_parity);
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
  function automatic void check_bit_taps();
    int unsigned                     step;
    int unsigned                     base;
    int unsigned                     position;
    logic        [CONTEXT_WIDTH-1:0] context_id;
    code_e                           code;
    line_msg_t                       expected;
    bit                              expected_parity;
    step = bit_issued;
    context_id = phase.bit_context;
    code = phase.bit_code;
    base = base_of(code, step);
    check_group("bit", bit_taps.group, context_id, phase.bit_job, phase.bit_attempt, code, step);
    checks++;
    if (chan_rd_en !== 1'b1 || chan_rd_addr !== {phase.bit_job, STEP_INDEX_WIDTH'(step)} ||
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

  function automatic longint unsigned return_due(ref return_t queue[$], longint unsigned issued,
                                                 int unsigned latency);
    longint unsigned due;
    due = issued + 64'(latency) + 64'(jitter ? $urandom_range(0, JITTER) : 0);
    if (queue.size() > 0 && due <= queue[$].due) begin
      due = queue[$].due + 1;
    end
    return due;
  endfunction

  // An odd word at a tap is either an injection the bench made or a producer's odd parity
  function automatic void note_parity_read(store_e store, logic [CONTEXT_WIDTH-1:0] context_id,
                                           int unsigned position, bit odd);
    int mode;
    mode = flipped_by[store][context_id][position];
    if (!odd) return;
    if (mode == NOT_FLIPPED) odd_reads++;
    else inverted_reads[store][context_id][mode]++;
  endfunction

  // Parity a producer hands in with its word: even, or random in the runs that test odd words
  function automatic bit producer_parity(bit even);
    return odd_producers ? 1'($urandom()) : even;
  endfunction

  // A write of one position by its producer, with the waiting injection applied
  function automatic void write_parity(store_e store, logic [CONTEXT_WIDTH-1:0] context_id,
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
    if (move) begin
      ring_code[store][context_id]  = code;
      ring_moves[store][context_id] = last ? 0 : ring_moves[store][context_id] + 1;
    end
    moves = ring_moves[store][context_id];
    n = code_n(ring_code[store][context_id]);
    if (!(rst_n && inject.valid && inject.at_once && inject.store == store &&
          32'(inject.context_id) == context_id)) begin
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

  function automatic void ring_edges();
    for (int unsigned c = 0; c < CONTEXT_COUNT; c++) begin
      bit load_here;
      bit line_here;
      bit line_back_here;
      bit bit_here;
      bit bit_back_here;
      load_here = load_chan.valid && 32'(load_chan.group.context_id) == c;
      line_here = line_taps.valid && 32'(phase.line_context) == c;
      bit_here = bit_taps.valid && 32'(phase.bit_context) == c;
      line_back_here = line_msg.valid && 32'(line_msg.group.context_id) == c;
      bit_back_here = vnu_llr.valid && 32'(vnu_llr.group.context_id) == c;
      ring_edge(STORE_CHAN, c, load_here || (line_here && phase.line_first),
                load_here ? load_chan.group.last : line_taps.group.last,
                load_here ? load_chan.meta.code : phase.line_code);
      ring_edge(STORE_LLR, c, bit_back_here || (line_here && !phase.line_first),
                bit_back_here ? vnu_llr.group.last : line_taps.group.last,
                bit_back_here ? phase.bit_code : phase.line_code);
      ring_edge(STORE_MSG, c, line_back_here || bit_here,
                line_back_here ? line_msg.group.last : bit_taps.group.last,
                line_back_here ? phase.line_code : phase.bit_code);
    end
  endfunction

  // Monitor: outputs of the cycle that ends at this edge
  always @(posedge clk) begin : monitor
    return_t item;
    if (rst_n) begin
      if (line_taps.valid) begin
        if (!slot_open || !phase.line_active || line_issued >= steps_of(phase.line_code)) begin
          fail("line group outside a line phase");
        end else begin
          if (line_issued == 0 ? cycle > slot_start + 1 : cycle != line_last_issue + 1) begin
            fail($sformatf("line step %0d issued late", line_issued));
          end
          check_line_taps();
          item.due   = return_due(line_queue, cycle, line_latency);
          item.group = line_taps.group;
          line_queue.push_back(item);
          line_last_issue = cycle;
          line_issued++;
          groups_checked++;
        end
      end

      if (bit_taps.valid) begin
        if (!slot_open || !phase.bit_active || bit_issued >= steps_of(phase.bit_code)) begin
          fail("bit group outside a bit phase");
        end else begin
          if (bit_issued == 0 ? cycle > slot_start + 1 : cycle != bit_last_issue + 1) begin
            fail($sformatf("bit step %0d issued late", bit_issued));
          end
          check_bit_taps();
          item.due   = return_due(bit_queue, cycle, bit_latency);
          item.group = bit_taps.group;
          bit_queue.push_back(item);
          bit_last_issue = cycle;
          bit_issued++;
          groups_checked++;
        end
      end else if (chan_rd_en) begin
        fail("channel read without a bit group");
      end

      if (phase.done) begin
        checks++;
        if (!slot_open || cycle == slot_start) begin
          fail("done outside a slot");
        end else if ((phase.line_active && line_returned != steps_of(
                phase.line_code
            )) || (phase.bit_active && bit_returned != steps_of(
                phase.bit_code
            ))) begin
          fail($sformatf("done with %0d line and %0d bit groups back", line_returned, bit_returned
               ));
        end else if (cycle != last_return + 1) begin
          fail($sformatf("done %0d cycles after the last group came back", cycle - last_return));
        end
        slot_open = 1'b0;
        last_done = cycle;
      end

      ring_edges();
    end
    cycle++;
  end

  // Loader: one stream at a time, with gaps
  job_t                                  jobs           [CONTEXT_COUNT] [$];
  bit                                    chan_ready     [CONTEXT_COUNT];
  code_e                                 chan_code      [CONTEXT_COUNT];
  logic            [JOB_INDEX_WIDTH-1:0] chan_job       [CONTEXT_COUNT];
  int unsigned                           chan_iterations[CONTEXT_COUNT];
  bit                                    loading;
  logic            [  CONTEXT_WIDTH-1:0] load_context;
  job_t                                  load_job;
  int unsigned                           load_step;
  int unsigned                           load_wait;
  longint unsigned                       load_last;
  bit                                    load_gaps;

  // Jobs in the contexts
  bit                                    running        [CONTEXT_COUNT];
  bit                                    next_bit       [CONTEXT_COUNT];
  code_e                                 run_code       [CONTEXT_COUNT];
  logic            [JOB_INDEX_WIDTH-1:0] run_job        [CONTEXT_COUNT];
  int unsigned                           iterations_left[CONTEXT_COUNT];

  function automatic bit reads_chan_ring(int unsigned context_id);
    return slot_open && phase.line_active && phase.line_first && 32'(phase.line_context) == context_id;
  endfunction

  function automatic void drive_load();
    group_t group;
    int unsigned base;
    load_chan.valid = 1'b0;
    load_chan.group = group_t'($urandom());
    load_chan.meta  = word_meta_t'($urandom());
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      load_chan.llr[lane] = chan_llr_t'($urandom());
    end
    load_chan.read0  = LANE_COUNT'($urandom());
    load_chan.parity = LANE_COUNT'($urandom());
    if (!loading) begin
      for (int unsigned c = 0; c < CONTEXT_COUNT; c++) begin
        if (!loading && jobs[c].size() > 0 && !chan_ready[c] && !reads_chan_ring(c)) begin
          loading = 1'b1;
          load_context = CONTEXT_WIDTH'(c);
          load_job = jobs[c].pop_front();
          load_step = 0;
          load_wait = load_gaps ? $urandom_range(0, MAX_LOAD_GAP) : 0;
        end
      end
    end
    if (!loading) return;
    if (load_wait > 0) begin
      load_wait--;
      return;
    end
    base = base_of(load_job.code, load_step);
    group.context_id = load_context;
    group.step = STEP_INDEX_WIDTH'(load_step);
    group.first = load_step == 0;
    group.last = load_step == steps_of(load_job.code) - 1;
    group.group_base = POS_WIDTH'(base);
    group.lane_valid = load_step == 0 ? 16'h7FFF : 16'hFFFF;
    load_chan.valid = 1'b1;
    load_chan.group = group;
    if (slot_open) loads_in_slots++;
    if (load_step > 0 && cycle > load_last + 1) load_gaps_seen++;
    load_last = cycle;
    load_chan.meta.code = load_job.code;
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      load_chan.parity[lane] = producer_parity(^load_chan.llr[lane]);
      if (group.lane_valid[lane]) begin
        chan_model[load_context][base+lane] = load_chan.llr[lane];
        write_parity(STORE_CHAN, load_context, base + lane, load_chan.parity[lane]);
      end
    end
    if (group.last) begin
      loading = 1'b0;
      chan_ready[load_context] = 1'b1;
      chan_code[load_context] = load_job.code;
      chan_job[load_context] = load_job.job;
      chan_iterations[load_context] = load_job.iterations;
    end else begin
      load_step++;
      load_wait = load_gaps ? $urandom_range(0, MAX_LOAD_GAP) : 0;
    end
  endfunction

  // Line unit and bit update: returning groups, random payloads
  function automatic void drive_returns();
    return_t item;
    line_msg_t msg;
    int unsigned base;
    line_msg.valid = 1'b0;
    line_msg.group = group_t'($urandom());
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      line_msg.msg[lane] = line_msg_t'($urandom());
    end
    vnu_llr.valid = 1'b0;
    vnu_llr.group = group_t'($urandom());
    vnu_llr.meta  = word_meta_t'($urandom());
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      vnu_llr.llr[lane] = llr_t'($urandom());
    end
    vnu_llr.hard = LANE_COUNT'($urandom());
    vnu_llr.parity = LANE_COUNT'($urandom());
    line_msg.parity = LANE_COUNT'($urandom());

    if (line_queue.size() > 0 && line_queue[0].due <= cycle) begin
      item = line_queue.pop_front();
      base = 32'(item.group.group_base);
      line_msg.valid = 1'b1;
      line_msg.group = item.group;
      for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
        line_msg.parity[lane] = producer_parity(^line_msg.msg[lane]);
        if (item.group.lane_valid[lane]) begin
          msg_model[item.group.context_id][base+lane] = line_msg.msg[lane];
          write_parity(STORE_MSG, item.group.context_id, base + lane, line_msg.parity[lane]);
        end
      end
      line_returned++;
      last_return = cycle;
    end

    if (bit_queue.size() > 0 && bit_queue[0].due <= cycle) begin
      item = bit_queue.pop_front();
      base = 32'(item.group.group_base);
      vnu_llr.valid = 1'b1;
      vnu_llr.group = item.group;
      for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
        vnu_llr.parity[lane] = producer_parity(^vnu_llr.llr[lane]);
        if (item.group.lane_valid[lane]) begin
          llr_model[item.group.context_id][base+lane] = vnu_llr.llr[lane];
          write_parity(STORE_LLR, item.group.context_id, base + lane, vnu_llr.parity[lane]);
        end
      end
      bit_returned++;
      last_return = cycle;
    end
  endfunction

  // Scheduler: finish the slot that just closed, then maybe start the next
  bit slot_pending;

  function automatic void close_slot();
    int unsigned c;
    if (phase.line_active) begin
      c = 32'(phase.line_context);
      if (phase.line_first) begin
        chan_ready[c] = 1'b0;
        running[c] = 1'b1;
        run_code[c] = chan_code[c];
        run_job[c] = chan_job[c];
        iterations_left[c] = chan_iterations[c];
      end
      next_bit[c] = 1'b1;
    end
    if (phase.bit_active) begin
      c = 32'(phase.bit_context);
      next_bit[c] = 1'b0;
      iterations_left[c]--;
      if (iterations_left[c] == 0) begin
        running[c] = 1'b0;
      end
    end
    if (measure && phase.line_active != phase.bit_active) begin
      slot_length[phase.line_active?phase.line_code : phase.bit_code] = cycle - slot_start;
    end
    slot_pending = 1'b0;
  endfunction

  function automatic void drive_phase();
    int line_context;
    int bit_context;
    int choices[$];
    phase.start = 1'b0;
    if (slot_pending && !slot_open) begin
      close_slot();
      start_gap = measure ? 0 : $urandom_range(0, MAX_START_GAP);
    end
    if (slot_pending || slot_open) return;
    if (start_gap > 0) begin
      start_gap--;
      return;
    end

    line_context = -1;
    bit_context  = -1;
    choices.delete();
    for (int c = 0; c < CONTEXT_COUNT; c++) begin
      if ((running[c] && !next_bit[c]) || (!running[c] && chan_ready[c])) choices.push_back(c);
    end
    if (choices.size() > 0) line_context = choices[$urandom_range(0, choices.size()-1)];
    choices.delete();
    for (int c = 0; c < CONTEXT_COUNT; c++) begin
      if (running[c] && next_bit[c]) choices.push_back(c);
    end
    if (choices.size() > 0) bit_context = choices[$urandom_range(0, choices.size()-1)];
    if (line_context >= 0 && bit_context >= 0 && $urandom_range(0, 7) == 0) begin
      if ($urandom_range(0, 1) == 0) line_context = -1;
      else bit_context = -1;
    end
    if (line_context < 0 && bit_context < 0) return;

    phase.start = 1'b1;
    phase.line_active = line_context >= 0;
    phase.bit_active = bit_context >= 0;
    phase.line_tau8 = SCALE_WIDTH'($urandom());
    phase.bit_tau8 = SCALE_WIDTH'($urandom());
    phase.bit_lambda8 = SCALE_WIDTH'($urandom());
    phase.bit_shortening = POS_WIDTH'($urandom());
    phase.line_job = JOB_INDEX_WIDTH'($urandom());
    phase.line_attempt = ATTEMPT_WIDTH'($urandom());
    phase.bit_attempt = ATTEMPT_WIDTH'($urandom());
    if (line_context >= 0) begin
      phase.line_context = CONTEXT_WIDTH'(line_context);
      phase.line_first = !running[line_context];
      phase.line_code = running[line_context] ? run_code[line_context] : chan_code[line_context];
    end else begin
      phase.line_context = CONTEXT_WIDTH'($urandom());
      phase.line_first = 1'($urandom());
      phase.line_code = code_e'($urandom_range(0, CODE_COUNT - 1));
    end
    if (bit_context >= 0) begin
      phase.bit_context = CONTEXT_WIDTH'(bit_context);
      phase.bit_job = run_job[bit_context];
      phase.bit_code = run_code[bit_context];
    end else begin
      phase.bit_context = phase.line_context + 1'b1;
      phase.bit_job = JOB_INDEX_WIDTH'($urandom());
      phase.bit_code = code_e'($urandom_range(0, CODE_COUNT - 1));
    end

    if (measure) begin
      line_latency = MAX_LATENCY;
      bit_latency = MAX_LATENCY;
      jitter = 1'b0;
    end else begin
      line_latency = $urandom_range(1, MAX_LATENCY);
      bit_latency = $urandom_range(1, MAX_LATENCY);
      jitter = $urandom_range(0, 3) == 0;
    end
    if (line_context >= 0 && bit_context >= 0) both_slots++;
    else if (line_context >= 0) line_slots++;
    else bit_slots++;
    if (line_context >= 0) begin
      if (phase.line_first) first_line_phases[phase.line_code][line_context]++;
      else later_line_phases[phase.line_code][line_context]++;
      latency_seen[line_latency]++;
    end
    if (bit_context >= 0) begin
      bit_phases[phase.bit_code][bit_context]++;
      latency_seen[bit_latency]++;
    end
    if (jitter) jitter_slots++;
    slot_open = 1'b1;
    slot_pending = 1'b1;
    slot_start = cycle;
    line_issued = 0;
    bit_issued = 0;
    line_returned = 0;
    bit_returned = 0;
    slots_run++;
  endfunction

  // Injector: a pulse now and then on a random store, context and mode. Indices stay below the
  // ring's code length, except for one at-once pulse in eight, which lands on an idle slot or none.
  bit          replace_next;
  store_e      replace_store;
  int unsigned replace_context;
  int unsigned replacements;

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
      inject.context_id = CONTEXT_WIDTH'(replace_context);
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
    inject.context_id = CONTEXT_WIDTH'($urandom());
    inject.store = store_e'($urandom_range(0, STORE_COUNT - 1));
    inject.index = POS_WIDTH'($urandom());
    if (!injecting || $urandom_range(0, INJECT_PERIOD - 1) != 0) return;
    store = inject.store;
    context_id = 32'(inject.context_id);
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
    end
  endfunction

  function automatic bit work_left();
    bit left;
    left = loading || slot_open || slot_pending;
    for (int unsigned c = 0; c < CONTEXT_COUNT; c++) begin
      left |= jobs[c].size() > 0 || chan_ready[c] || running[c];
    end
    return left;
  endfunction

  // One run of jobs; contexts with no codes stay idle
  task automatic run(string name, code_e job_codes[CONTEXT_COUNT][$], bit gaps, bit measured);
    job_t job;
    longint unsigned started;
    foreach (job_codes[c, index]) begin
      job.code = job_codes[c][index];
      job.iterations = measured ? 2 : $urandom_range(1, 3);
      job.job = JOB_INDEX_WIDTH'($urandom());
      jobs[c].push_back(job);
    end
    load_gaps = gaps;
    measure   = measured;
    started   = cycle;
    while (work_left()) begin
      @(posedge clk);
      #1;
      drive_phase();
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
    $display("run %s: %0d slots by cycle %0d, %0d cycles", name, slots_run, cycle, cycle - started);
  endtask

  function automatic code_e random_code();
    return code_e'($urandom_range(0, CODE_COUNT - 1));
  endfunction

  code_e codes[CONTEXT_COUNT][$];

  // Every code in each context, twice
  function automatic void every_code();
    foreach (codes[i]) begin
      codes[i].delete();
      for (int unsigned code = 0; code < CODE_COUNT; code++) begin
        repeat (2) codes[i].push_back(code_e'(code));
      end
      codes[i].shuffle();
    end
  endfunction

  // A next-write injection waits on every ring, then a reset, with one more pulse in its first
  // cycle, must drop them all: the jobs that follow write every position below 63
  task automatic reset_with_waiting();
    logic held_parity;
    for (int unsigned store = 0; store < STORE_COUNT; store++) begin
      for (int unsigned c = 0; c < CONTEXT_COUNT; c++) begin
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
    held_parity = u_dut.g_context[0].u_chan_ring.parity[20];
    @(posedge clk);
    #1;
    inject.valid = 1'b0;
    checks++;
    if (u_dut.g_context[0].u_chan_ring.parity[20] !== held_parity) begin
      fail("an at-once injection in a reset cycle changed the slot");
    end
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    foreach (waiting[store, c]) waiting[store][c] = 1'b0;
    every_code();
    run("after reset with waiting injections", codes, 1'b1, 1'b0);
  endtask

  initial begin
    int unsigned total_failures;
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    checks = 0;
    slots_run = 0;
    groups_checked = 0;
    slot_open = 1'b0;
    slot_pending = 1'b0;
    loading = 1'b0;
    start_gap = 0;
    last_return = 0;
    foreach (chan_ready[c]) begin
      chan_ready[c] = 1'b0;
      running[c] = 1'b0;
      next_bit[c] = 1'b0;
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
    phase.line_job = '0;
    phase.line_attempt = '0;
    phase.bit_attempt = '0;
    phase.start = 1'b0;
    phase.line_active = 1'b0;
    phase.bit_active = 1'b0;
    phase.line_context = '0;
    phase.line_first = 1'b0;
    phase.line_code = CODE_63_45;
    phase.bit_context = '0;
    phase.bit_job = '0;
    phase.bit_code = CODE_63_45;
    phase.line_tau8 = '0;
    phase.bit_tau8 = '0;
    phase.bit_lambda8 = '0;
    phase.bit_shortening = '0;
    load_chan.valid = 1'b0;
    line_msg.valid = 1'b0;
    vnu_llr.valid = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // Each code alone in one context, then in the other
    for (int unsigned code = 0; code < CODE_COUNT; code++) begin
      for (int unsigned c = 0; c < CONTEXT_COUNT; c++) begin
        foreach (codes[i]) codes[i].delete();
        repeat (2) codes[c].push_back(code_e'(code));
        run($sformatf("lone context %0d code %0d", c, code), codes, 1'b1, 1'b0);
      end
    end

    // Two contexts with mixed codes, loads with and without gaps. The first pass hands in random
    // parity bits, which the taps must show as written.
    for (int unsigned pass = 0; pass < 2; pass++) begin
      foreach (codes[i]) begin
        codes[i].delete();
        repeat (10) codes[i].push_back(random_code());
      end
      odd_producers = pass == 0;
      run($sformatf("mixed %0d", pass), codes, pass == 0, 1'b0);
    end
    odd_producers = 1'b0;

    // Injections of both modes into every ring, the producers' parity even
    injecting = 1'b1;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      every_code();
      run($sformatf("injection %0d", pass), codes, pass == 0, 1'b0);
    end
    injecting = 1'b0;

    // Slot length with the longest latency and back-to-back slots
    for (int unsigned code = 0; code < CODE_COUNT; code++) begin
      foreach (codes[i]) codes[i].delete();
      codes[0].push_back(code_e'(code));
      run($sformatf("slot length code %0d", code), codes, 1'b0, 1'b1);
      $display("SLOT LENGTH code (%0d,%0d): %0d cycles with latency %0d", code_n(code_e'(code)),
               code_k(code_e'(code)), slot_length[code], MAX_LATENCY);
    end

    reset_with_waiting();

    repeat (4) @(posedge clk);
    for (int unsigned store = 0; store < STORE_COUNT; store++) begin
      for (int unsigned c = 0; c < CONTEXT_COUNT; c++) begin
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
    if (both_slots == 0 || line_slots == 0 || bit_slots == 0 || jitter_slots == 0 ||
        loads_in_slots == 0 || load_gaps_seen == 0) begin
      fail("a kind of slot or load was never run");
    end
    $display("slots with both phases %0d, line only %0d, bit only %0d, jittered %0d", both_slots,
             line_slots, bit_slots, jitter_slots);
    $display("load groups during slots %0d, after a gap %0d", loads_in_slots, load_gaps_seen);
    total_failures = errors + u_dut.u_chk.failures;
    if (total_failures == 0 && groups_checked > 0) begin
      $display("TEST PASSED rings slots=%0d groups=%0d checks=%0d", slots_run, groups_checked,
               checks);
    end else begin
      $error("TEST FAILED rings: %0d errors, %0d checker failures, %0d groups checked", errors,
             u_dut.u_chk.failures, groups_checked);
    end
    $finish;
  end

endmodule

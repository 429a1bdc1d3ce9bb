// Unit testbench of the line unit behind the ring controller, against the reference model's line
// phase

module line_tb;
  import acf_pkg::*;
  import acf_code_tables_pkg::*;

  localparam int unsigned MAX_CASES = 128;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned RUN_TIMEOUT = 100_000;
  localparam int unsigned LOAD_GAP_ODDS = 4;
  localparam int unsigned LOAD_SETTLE = 2;
  localparam int unsigned CORRUPT_ODDS = 3;
  localparam int unsigned PARITY_LATENCY = 3;

  typedef enum logic {
    UNIT_LINE = 1'b0,
    UNIT_BIT  = 1'b1
  } unit_e;

  typedef struct {
    group_t          group;
    int              index;
    longint unsigned due;
  } bit_return_t;

  logic clk;
  logic rst_n;

  acf_phase_if line_phase ();
  acf_phase_if bit_phase ();
  acf_chan_if load_chan ();
  acf_tap_if line_taps ();
  acf_tap_if unit_taps ();
  acf_msg_if line_msg ();
  acf_msg_tap_if bit_taps ();
  acf_llr_if vnu_llr ();
  acf_inject_if inject ();
  acf_parity_if line_parity ();

  logic                         chan_rd_en;
  logic   [CHAN_ADDR_WIDTH-1:0] chan_rd_addr;
  group_t                       chan_rd_group;

  acf_mem_rings u_rings (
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

  always_comb begin
    unit_taps.valid = line_taps.valid;
    unit_taps.group = line_taps.group;
    unit_taps.taps = line_taps.taps;
    unit_taps.parity = line_taps.parity;
  end

  acf_line dut (
      .clk   (clk),
      .rst_n (rst_n),
      .taps  (unit_taps.lanes),
      .msg   (line_msg.source),
      .parity(line_parity.source)
  );

  // Vectors
  int unsigned                       case_count;
  string                             case_kind      [MAX_CASES];
  code_e                             case_code      [MAX_CASES];
  logic            [SCALE_WIDTH-1:0] case_tau8      [MAX_CASES];
  logic                              case_first     [MAX_CASES];
  logic            [  POS_WIDTH-1:0] case_shortening[MAX_CASES];
  algorithm_e                        case_algorithm [MAX_CASES];
  int                                case_value     [MAX_CASES]        [    MAX_N];
  line_msg_t                         case_expect    [MAX_CASES]        [    MAX_N];

  // Parity corruption: the point written with a wrong parity bit, or -1, and the line groups
  // whose taps read it
  int                                case_corrupt   [MAX_CASES];
  bit                                case_flagged   [MAX_CASES]        [MAX_STEPS];
  int unsigned                       reports_due;
  int unsigned                       reports_seen;
  int unsigned                       corrupt_cases;

  // Phases of each stream in start order, by case, and the case and step of every line tap group
  // by the cycle of its taps
  int                                line_tap_queue [        $];
  int                                line_msg_queue [        $];
  int                                bit_tap_queue  [        $];
  int unsigned                       line_tap_step;
  int unsigned                       line_groups;
  int unsigned                       bit_groups;
  int unsigned                       bit_returns    [MAX_CASES];
  int unsigned                       vnu_latency;
  bit_return_t                       bit_queue      [        $];
  int                                tap_case       [longint unsigned];
  int                                tap_step       [longint unsigned];

  // Results
  longint unsigned                   cycle;
  int unsigned                       errors;
  int unsigned                       checks;
  int unsigned                       lines_due;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Counted on the falling edge, so that every block on the rising edge reads the same value
  always @(negedge clk) cycle++;

  function automatic void fail(string what);
    errors++;
    $error("%s", what);
  endfunction

  function automatic logic [CONTEXT_WIDTH-1:0] context_of(int index);
    return CONTEXT_WIDTH'(index % CONTEXT_COUNT);
  endfunction

  function automatic void load_vectors(string path);
    int fd;
    int code;
    int first;
    int shortening;
    int tau8;
    int algorithm;
    int n;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    if ($fscanf(fd, "%d", case_count) != 1 || case_count == 0 || case_count > MAX_CASES) begin
      $fatal(1, "bad case count in %s", path);
    end
    for (int unsigned c = 0; c < case_count; c++) begin
      if ($fscanf(
              fd, "%s %d %d %d %d %d", case_kind[c], code, tau8, first, shortening, algorithm
          ) != 6) begin
        $fatal(1, "bad header of case %0d in %s", c, path);
      end
      case_algorithm[c] = algorithm_e'(algorithm);
      case_code[c] = code_e'(code);
      case_tau8[c] = SCALE_WIDTH'(tau8);
      case_first[c] = first != 0;
      case_shortening[c] = POS_WIDTH'(shortening);
      n = int'(code_n(case_code[c]));
      for (int p = 0; p < n; p++) begin
        if ($fscanf(fd, "%d", case_value[c][p]) != 1) begin
          $fatal(1, "case %0d of %s is cut short", c, path);
        end
      end
      for (int u = 0; u < n; u++) begin
        if ($fscanf(fd, "%h", case_expect[c][u]) != 1) begin
          $fatal(1, "case %0d of %s is cut short", c, path);
        end
      end
      lines_due += unsigned'(n);
      plan_corruption(c);
    end
    $fclose(fd);
  endfunction

  function automatic int unsigned base_of(code_e code, int unsigned k);
    case (code)
      CODE_63_45:   return BASE_LINE_63[k];
      CODE_255_191: return BASE_LINE_255[k];
      default:      return BASE_LINE_1023[k];
    endcase
  endfunction

  // Line u reads point (u + b_k) mod n, and line u returns in the group of step (n - u) / 16
  function automatic void plan_corruption(int c);
    int n;
    int line;
    n = int'(code_n(case_code[c]));
    for (int step = 0; step < MAX_STEPS; step++) case_flagged[c][step] = 1'b0;
    case_corrupt[c] = -1;
    if (c != 0 && $urandom_range(0, CORRUPT_ODDS - 1) != 0) return;
    case_corrupt[c] = $urandom_range(0, n - 1);
    corrupt_cases++;
    for (int unsigned k = 0; k < code_q(case_code[c]); k++) begin
      line = (case_corrupt[c] - int'(base_of(case_code[c], k)) + n) % n;
      case_flagged[c][(n-line)/LANE_COUNT] = 1'b1;
    end
    for (int step = 0; step < MAX_STEPS; step++) reports_due += case_flagged[c][step];
  endfunction

  function automatic logic [JOB_INDEX_WIDTH-1:0] job_of(int index);
    return JOB_INDEX_WIDTH'(index);
  endfunction

  function automatic logic [ATTEMPT_WIDTH-1:0] attempt_of(int index);
    return ATTEMPT_WIDTH'(index / 4);
  endfunction

  // Parity bit the producer writes for position p of case c
  function automatic logic stored_parity(int c, int position, logic [LLR_WIDTH-1:0] value);
    return ^value ^ (position == case_corrupt[c]);
  endfunction

  // Groups of a unit's phase carry the case's fields. Loader groups carry the code and the
  // shortening, and zero in the other phase fields.
  function automatic group_t expected_group(code_e code, int index, int unsigned step, bit load);
    group_t group;
    group = '0;
    group.job = job_of(index);
    group.attempt = attempt_of(index);
    group.code = code;
    group.shortening = case_shortening[index];
    if (!load) begin
      group.context_id = context_of(index);
      group.from_channel = case_first[index];
      group.algorithm = case_algorithm[index];
      group.tau8 = case_tau8[index];
      group.lambda8 = SCALE_WIDTH'(SCALE_ONE);
    end
    group.step = STEP_INDEX_WIDTH'(step);
    group.first = step == 0;
    group.last = step == int'(code_steps(code)) - 1;
    group.group_base = step_base(code, STEP_INDEX_WIDTH'(step));
    group.lane_valid = step_lanes(STEP_INDEX_WIDTH'(step));
    return group;
  endfunction

  // Channel ring load, as the loader sends it
  task automatic load_channel(int index);
    code_e code;
    group_t group;
    word_meta_t meta;
    int position;
    code = case_code[index];
    meta.job = job_of(index);
    meta.attempt = attempt_of(index);
    meta.code = code;
    meta.shortening = case_shortening[index];
    for (int unsigned step = 0; step < code_steps(code); step++) begin
      if ($urandom_range(0, LOAD_GAP_ODDS - 1) == 0) begin
        load_chan.valid = 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
        #1;
      end
      group = expected_group(code, index, step, 1'b1);
      load_chan.valid = 1'b1;
      load_chan.group = group;
      load_chan.meta = meta;
      for (int lane = 0; lane < LANE_COUNT; lane++) begin
        position = int'(group.group_base) + lane;
        if (group.lane_valid[lane]) begin
          load_chan.llr[lane]    = CHAN_LLR_WIDTH'(case_value[index][position]);
          load_chan.read0[lane]  = case_value[index][position] < 0;
          load_chan.parity[lane] = stored_parity(
              index, position, LLR_WIDTH'(load_chan.llr[lane])
          );
        end else begin
          load_chan.llr[lane]    = '0;
          load_chan.read0[lane]  = 1'b0;
          load_chan.parity[lane] = 1'b0;
        end
      end
      @(posedge clk);
      #1;
    end
    load_chan.valid = 1'b0;
  endtask

  // Each context takes the cases c with c mod 3 equal to its number, in order. A working word is
  // written into the context's LLR ring by a bit phase, in which the testbench answers every bit
  // group with the word's LLRs as acf_vnu would, and then read by a line phase. A channel word is
  // loaded into the shared channel ring once the ring is free, in case order, and read by a line
  // phase from the channel ring, after which the ring is free again.
  int              context_next    [CONTEXT_COUNT];
  bit              context_busy    [CONTEXT_COUNT];
  bit              context_written [CONTEXT_COUNT];
  int              loaded_case;
  longint unsigned loaded_from;
  bit              chan_ring_busy;
  int              cases_read;
  int              early_starts    [            2];
  int              back_to_back    [            2];
  int              last_context    [            2];
  int              switches        [            2];
  algorithm_e      last_algorithm;
  logic            line_valid_seen;
  logic            bit_valid_seen;

  function automatic int case_of(int ctx);
    return context_next[ctx] < int'(case_count) ? context_next[ctx] : -1;
  endfunction

  // The oldest case whose word is in place, from the state at the start of the cycle and the
  // cycle's done pulses
  function automatic int line_candidate();
    int chosen = -1;
    for (int ctx = 0; ctx < int'(CONTEXT_COUNT); ctx++) begin
      int index = case_of(ctx);
      if (index >= 0 && !context_busy[ctx] && (case_first[index] ?
          loaded_case == index && cycle >= loaded_from : context_written[ctx]) &&
          (chosen < 0 || index < chosen)) begin
        chosen = index;
      end
    end
    return chosen;
  endfunction

  function automatic int bit_candidate();
    int chosen = -1;
    for (int ctx = 0; ctx < int'(CONTEXT_COUNT); ctx++) begin
      int index = case_of(ctx);
      if (index >= 0 && !context_busy[ctx] && !case_first[index] && !context_written[ctx] &&
          (chosen < 0 || index < chosen)) begin
        chosen = index;
      end
    end
    return chosen;
  endfunction

  // Phase fields carry noise outside the start cycle
  function automatic void scramble();
    line_phase.start <= 1'b0;
    line_phase.context_id <= CONTEXT_WIDTH'($urandom);
    line_phase.job <= JOB_INDEX_WIDTH'($urandom);
    line_phase.attempt <= ATTEMPT_WIDTH'($urandom);
    line_phase.from_channel <= 1'($urandom);
    line_phase.code <= code_e'($urandom_range(2));
    line_phase.shortening <= POS_WIDTH'($urandom);
    line_phase.algorithm <= algorithm_e'($urandom_range(1));
    line_phase.tau8 <= SCALE_WIDTH'($urandom);
    line_phase.lambda8 <= SCALE_WIDTH'($urandom);
    bit_phase.start <= 1'b0;
    bit_phase.context_id <= CONTEXT_WIDTH'($urandom);
    bit_phase.job <= JOB_INDEX_WIDTH'($urandom);
    bit_phase.attempt <= ATTEMPT_WIDTH'($urandom);
    bit_phase.from_channel <= 1'($urandom);
    bit_phase.code <= code_e'($urandom_range(2));
    bit_phase.shortening <= POS_WIDTH'($urandom);
    bit_phase.algorithm <= algorithm_e'($urandom_range(1));
    bit_phase.tau8 <= SCALE_WIDTH'($urandom);
    bit_phase.lambda8 <= SCALE_WIDTH'($urandom);
  endfunction

  // Launchers: a unit takes a start when nothing issues, in the cycle of its last group, or, every
  // other time, at the group before, so that phases follow each other both with no idle cycle and
  // with one
  always @(posedge clk) begin
    if (!rst_n) begin
      scramble();
    end else begin
      bit line_early;
      bit bit_early;
      bit line_can;
      bit bit_can;
      int line_index;
      int bit_index;
      if (line_phase.done) line_done(int'(line_phase.done_context));
      if (bit_phase.done) bit_done(int'(bit_phase.done_context));
      line_early = line_phase.issue_next_last && $urandom_range(1) == 1;
      bit_early = bit_phase.issue_next_last && $urandom_range(1) == 1;
      line_can = !line_phase.start && (line_phase.issue_last || !line_phase.issuing || line_early);
      bit_can = !bit_phase.start && (bit_phase.issue_last || !bit_phase.issuing || bit_early);
      line_index = line_candidate();
      bit_index = bit_candidate();
      scramble();
      if (line_can && line_index >= 0) begin
        context_busy[context_of(line_index)] = 1'b1;
        line_tap_queue.push_back(line_index);
        line_msg_queue.push_back(line_index);
        early_starts[UNIT_LINE] += line_early;
        line_phase.start <= 1'b1;
        line_phase.context_id <= context_of(line_index);
        line_phase.job <= job_of(line_index);
        line_phase.attempt <= attempt_of(line_index);
        line_phase.from_channel <= case_first[line_index];
        line_phase.code <= case_code[line_index];
        line_phase.shortening <= case_shortening[line_index];
        line_phase.algorithm <= case_algorithm[line_index];
        line_phase.tau8 <= case_tau8[line_index];
        line_phase.lambda8 <= SCALE_WIDTH'(SCALE_ONE);
      end
      if (bit_can && bit_index >= 0) begin
        context_busy[context_of(bit_index)] = 1'b1;
        bit_tap_queue.push_back(bit_index);
        early_starts[UNIT_BIT] += bit_early;
        bit_phase.start <= 1'b1;
        bit_phase.context_id <= context_of(bit_index);
        bit_phase.job <= job_of(bit_index);
        bit_phase.attempt <= attempt_of(bit_index);
        bit_phase.from_channel <= 1'b0;
        bit_phase.code <= case_code[bit_index];
        bit_phase.shortening <= case_shortening[bit_index];
        bit_phase.algorithm <= case_algorithm[bit_index];
        bit_phase.tau8 <= case_tau8[bit_index];
        bit_phase.lambda8 <= SCALE_WIDTH'(SCALE_ONE);
      end
    end
  end

  function automatic void line_done(int ctx);
    int index = case_of(ctx);
    if (index < 0 || !context_busy[ctx]) begin
      fail($sformatf("line done on idle context %0d", ctx));
      return;
    end
    foreach (line_msg_queue[position]) begin
      if (line_msg_queue[position] == index) begin
        fail($sformatf("case %0d: line done before its last message group", index));
      end
    end
    if (case_first[index]) chan_ring_busy = 1'b0;
    context_busy[ctx] = 1'b0;
    context_written[ctx] = 1'b0;
    context_next[ctx] += CONTEXT_COUNT;
    cases_read++;
  endfunction

  function automatic void bit_done(int ctx);
    int index = case_of(ctx);
    if (index < 0 || !context_busy[ctx] || context_written[ctx]) begin
      fail($sformatf("bit done on context %0d with no bit phase", ctx));
      return;
    end
    if (bit_returns[index] != code_steps(case_code[index])) begin
      fail($sformatf(
           "case %0d (%s): bit done after %0d of %0d groups came back",
           index,
           case_kind[index],
           bit_returns[index],
           code_steps(
               case_code[index]
           )
           ));
    end
    context_busy[ctx] = 1'b0;
    context_written[ctx] = 1'b1;
  endfunction

  // Bit groups: record them, then answer each with the working LLRs of its case. The latency
  // changes only while no group waits.
  always @(posedge clk) begin
    if (rst_n && bit_taps.valid) begin
      if (bit_tap_queue.size() == 0) begin
        fail("bit group outside a bit phase");
      end else begin
        int index;
        index = bit_tap_queue[0];
        if (bit_taps.group != expected_group(case_code[index], index, bit_groups, 1'b0)) begin
          fail($sformatf("bit group %0d of case %0d is %p", bit_groups, index, bit_taps.group));
        end
        if (bit_queue.size() == 0 && $urandom_range(3) == 0) begin
          vnu_latency = $urandom_range(1, MAX_VNU_LATENCY);
        end
        bit_queue.push_back('{group: bit_taps.group, index: index, due: cycle + vnu_latency});
        if (bit_groups + 1 == code_steps(case_code[index])) begin
          void'(bit_tap_queue.pop_front());
          bit_groups = 0;
        end else begin
          bit_groups++;
        end
      end
    end
  end

  initial begin
    group_t     group;
    word_meta_t meta;
    int         position;
    int         index;
    vnu_llr.valid = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      vnu_llr.valid = 1'b0;
      if (bit_queue.size() != 0 && bit_queue[0].due <= cycle) begin
        index = bit_queue[0].index;
        group = bit_queue.pop_front().group;
        meta.job = job_of(index);
        meta.attempt = attempt_of(index);
        meta.code = case_code[index];
        meta.shortening = case_shortening[index];
        vnu_llr.valid = 1'b1;
        vnu_llr.group = group;
        vnu_llr.meta = meta;
        for (int lane = 0; lane < LANE_COUNT; lane++) begin
          position = int'(group.group_base) + lane;
          if (group.lane_valid[lane]) begin
            vnu_llr.llr[lane]    = LLR_WIDTH'(case_value[index][position]);
            vnu_llr.hard[lane]   = case_value[index][position] < 0;
            vnu_llr.parity[lane] = stored_parity(index, position, vnu_llr.llr[lane]);
          end else begin
            vnu_llr.llr[lane]    = '0;
            vnu_llr.hard[lane]   = 1'b0;
            vnu_llr.parity[lane] = 1'b0;
          end
        end
        bit_returns[index]++;
      end
    end
  end

  // Line taps: the case and step of every group by its cycle
  always @(posedge clk) begin
    int index;
    if (rst_n && line_taps.valid) begin
      if (line_tap_queue.size() == 0) begin
        fail("line tap group outside a line phase");
      end else begin
        index = line_tap_queue[0];
        if (line_taps.group != expected_group(case_code[index], index, line_tap_step, 1'b0)) begin
          fail($sformatf("case %0d: line tap group %0d is %p", index, line_tap_step, line_taps.group
               ));
        end
        tap_case[cycle] = index;
        tap_step[cycle] = line_tap_step;
        if (line_tap_step + 1 == code_steps(case_code[index])) begin
          void'(line_tap_queue.pop_front());
          line_tap_step = 0;
        end else begin
          line_tap_step++;
        end
      end
    end
    if (rst_n && line_taps.valid && bit_taps.valid &&
        line_taps.group.context_id == bit_taps.group.context_id) begin
      fail($sformatf("line and bit groups on context %0d at once", line_taps.group.context_id));
    end
  end

  // Phases with no idle cycle between their groups, counted per unit where the context changes
  always @(posedge clk) begin
    if (rst_n && line_taps.valid && line_taps.group.first && line_valid_seen) begin
      back_to_back[UNIT_LINE] += int'(line_taps.group.context_id) != last_context[UNIT_LINE];
    end
    if (rst_n && bit_taps.valid && bit_taps.group.first && bit_valid_seen) begin
      back_to_back[UNIT_BIT] += int'(bit_taps.group.context_id) != last_context[UNIT_BIT];
    end
    if (rst_n && unit_taps.valid && unit_taps.group.first && line_valid_seen &&
        unit_taps.group.algorithm != last_algorithm) begin
      switches[unit_taps.group.algorithm]++;
    end
    line_valid_seen <= rst_n && line_taps.valid;
    bit_valid_seen  <= rst_n && bit_taps.valid;
    if (unit_taps.valid) last_algorithm = unit_taps.group.algorithm;
    if (line_taps.valid) last_context[UNIT_LINE] = line_taps.group.context_id;
    if (bit_taps.valid) last_context[UNIT_BIT] = bit_taps.group.context_id;
  end

  // Line messages against the model
  always @(posedge clk) begin
    line_msg_t seen;
    line_msg_t wanted;
    int        line;
    int        line_case;
    if (rst_n && line_msg.valid) begin
      if (line_msg_queue.size() == 0) begin
        fail("line message outside a line phase");
      end else begin
        line_case = line_msg_queue[0];
        if (line_msg.group != expected_group(
                case_code[line_case], line_case, line_groups, 1'b0
            )) begin
          fail($sformatf("case %0d: line group %0d is %p", line_case, line_groups, line_msg.group));
        end
        for (int lane = 0; lane < LANE_COUNT; lane++) begin
          if (line_msg.parity[lane] !== ^line_msg.msg[lane]) begin
            fail($sformatf(
                 "case %0d: line group %0d lane %0d has parity %b for message %h",
                 line_case,
                 line_groups,
                 lane,
                 line_msg.parity[lane],
                 line_msg.msg[lane]
                 ));
          end
          if (line_msg.group.lane_valid[lane]) begin
            line   = int'(line_msg.group.group_base) + lane;
            seen   = line_msg.msg[lane];
            wanted = case_expect[line_case][line];
            checks++;
            if (seen !== wanted) begin
              fail($sformatf(
                   {
                     "case %0d (%s, code %0d, algorithm %0d, tau %0d): line %0d own %b phi %0d ",
                     "sign %b min1 %0d min2 %0d index %0d, model own %b phi %0d sign %b min1 %0d ",
                     "min2 %0d index %0d"
                   },
                   line_case,
                   case_kind[line_case],
                   case_code[line_case],
                   case_algorithm[line_case],
                   case_tau8[line_case],
                   line,
                   seen.own_sign,
                   seen.own_phi,
                   seen.sign,
                   seen.min1,
                   seen.min2,
                   seen.min_index,
                   wanted.own_sign,
                   wanted.own_phi,
                   wanted.sign,
                   wanted.min1,
                   wanted.min2,
                   wanted.min_index
                   ));
            end
          end
        end
        if (line_groups + 1 == code_steps(case_code[line_case])) begin
          void'(line_msg_queue.pop_front());
          line_groups = 0;
        end else begin
          line_groups++;
        end
      end
    end
  end

  // Tap parity reports: one for each group that reads the corrupted point, with that group's
  // fields, and none for any other group
  always @(posedge clk) begin
    int step;
    int line_case;
    if (rst_n && line_parity.valid) begin
      reports_seen++;
      if (!tap_case.exists(cycle - PARITY_LATENCY)) begin
        fail("line parity report with no line group three cycles earlier");
      end else begin
        line_case = tap_case[cycle-PARITY_LATENCY];
        step = tap_step[cycle-PARITY_LATENCY];
        if (!case_flagged[line_case][step]) begin
          fail($sformatf(
               "case %0d: parity report for step %0d, which reads no corrupted point",
               line_case,
               step
               ));
        end else if (line_parity.context_id != context_of(
                line_case
            ) || line_parity.job != job_of(
                line_case
            ) || line_parity.attempt != attempt_of(
                line_case
            ) || line_parity.bit_phase ||
                line_parity.store != (case_first[line_case] ? STORE_CHAN : STORE_LLR)) begin
          fail($sformatf(
               "case %0d: parity report context %0d job %0d attempt %0d store %0d bit %b",
               line_case,
               line_parity.context_id,
               line_parity.job,
               line_parity.attempt,
               line_parity.store,
               line_parity.bit_phase
               ));
        end else begin
          case_flagged[line_case][step] = 1'b0;
          checks++;
        end
      end
    end
  end

  // Loader: channel words in case order, each once the channel ring is free
  task automatic run_loads();
    for (int index = 0; index < int'(case_count); index++) begin
      if (case_first[index]) begin
        while (chan_ring_busy) begin
          @(posedge clk);
          #1;
        end
        chan_ring_busy = 1'b1;
        repeat ($urandom_range(0, 3)) @(posedge clk);
        #1;
        load_channel(index);
        loaded_case = index;
        loaded_from = cycle + LOAD_SETTLE;
      end
    end
  endtask

  task automatic idle_inputs();
    load_chan.valid   = 1'b0;
    inject.valid      = 1'b0;
    inject.at_once    = 1'b0;
    inject.context_id = '0;
    inject.store      = STORE_CHAN;
    inject.index      = '0;
  endtask

  initial begin
    string path;
    longint unsigned started;
    idle_inputs();
    for (int ctx = 0; ctx < int'(CONTEXT_COUNT); ctx++) begin
      context_next[ctx] = ctx;
      context_busy[ctx] = 1'b0;
      context_written[ctx] = 1'b0;
    end
    last_algorithm = ALGORITHM_MINSUM;
    for (int unit = 0; unit < 2; unit++) begin
      switches[unit] = 0;
      early_starts[unit] = 0;
      back_to_back[unit] = 0;
      last_context[unit] = 0;
    end
    loaded_case = -1;
    loaded_from = 0;
    chan_ring_busy = 1'b0;
    cases_read = 0;
    line_tap_step = 0;
    line_groups = 0;
    bit_groups = 0;
    vnu_latency = 1;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors file given");
    end
    load_vectors(path);
    for (int index = 0; index < int'(case_count); index++) bit_returns[index] = 0;

    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;

    started = cycle;
    fork
      run_loads();
    join_none
    while (cases_read < int'(case_count)) begin
      @(posedge clk);
      if (cycle > started + RUN_TIMEOUT) begin
        $fatal(1, "%0d of %0d words read after %0d cycles", cases_read, case_count, RUN_TIMEOUT);
      end
    end
    repeat (2 * MAX_LINE_LATENCY) @(posedge clk);

    if (dut.u_chk.failures != 0 || u_rings.u_chk.failures != 0) begin
      fail($sformatf(
           "checker failures: %0d in the line unit, %0d in the rings",
           dut.u_chk.failures,
           u_rings.u_chk.failures
           ));
    end
    if (checks != lines_due + reports_due || reports_seen != reports_due) begin
      fail($sformatf(
           "%0d checks, %0d expected; %0d parity reports, %0d expected",
           checks,
           lines_due + reports_due,
           reports_seen,
           reports_due
           ));
    end
    if (corrupt_cases == 0 || reports_due == 0) begin
      fail("no case had a corrupted point");
    end
    if (back_to_back[UNIT_LINE] == 0 || back_to_back[UNIT_BIT] == 0) begin
      fail($sformatf(
           "%0d line and %0d bit phases followed one of another context with no gap",
           back_to_back[UNIT_LINE],
           back_to_back[UNIT_BIT]
           ));
    end
    if (switches[ALGORITHM_TABLE] == 0 || switches[ALGORITHM_MINSUM] == 0) begin
      fail($sformatf(
           "%0d table and %0d min-sum line phases followed one of the other algorithm with no gap",
           switches[ALGORITHM_TABLE],
           switches[ALGORITHM_MINSUM]
           ));
    end
    $display("line_tb: %0d line and %0d bit phases right behind one of another context",
             back_to_back[UNIT_LINE], back_to_back[UNIT_BIT]);
    $display(
        "line_tb: %0d table and %0d min-sum line phases right behind one of the other algorithm",
        switches[ALGORITHM_TABLE], switches[ALGORITHM_MINSUM]);
    if (errors == 0) begin
      $display("TEST PASSED line checks=%0d parity_reports=%0d", checks, reports_seen);
    end else begin
      $error("TEST FAILED line errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

endmodule

// Unit testbench of the line unit behind the ring controller, against the reference model's line
// phase

module line_tb;
  import acf_pkg::*;
  import acf_code_tables_pkg::*;

  localparam int unsigned MAX_CASES = 64;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned SLOT_TIMEOUT = 4000;
  localparam int unsigned MAX_SLOT_GAP = 3;
  localparam int unsigned LOAD_GAP_ODDS = 4;
  localparam int unsigned CORRUPT_ODDS = 3;
  localparam int unsigned PARITY_LATENCY = 3;

  typedef struct {
    group_t          group;
    longint unsigned due;
  } bit_return_t;

  logic clk;
  logic rst_n;

  acf_phase_if phase ();
  acf_chan_if load_chan ();
  acf_tap_if line_taps ();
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

  acf_line dut (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(phase.lanes),
      .taps (line_taps.lanes),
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
  int                                case_value     [MAX_CASES] [    MAX_N];
  line_msg_t                         case_expect    [MAX_CASES] [    MAX_N];

  // Parity corruption: the point written with a wrong parity bit, or -1, and the line groups
  // whose taps read it
  int                                case_corrupt   [MAX_CASES];
  bit                                case_flagged   [MAX_CASES] [MAX_STEPS];
  int unsigned                       reports_due;
  int unsigned                       reports_seen;
  int unsigned                       corrupt_cases;
  longint unsigned                   tap_cycle      [MAX_STEPS];

  // Slot state seen by the monitors
  int                                line_case;
  int                                bit_case;
  int unsigned                       line_groups;
  int unsigned                       bit_groups;
  int unsigned                       bit_returns;
  int unsigned                       vnu_latency;
  bit_return_t                       bit_queue      [        $];

  // Results
  longint unsigned                   cycle;
  int unsigned                       errors;
  int unsigned                       checks;
  int unsigned                       lines_due;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle++;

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
    int n;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    if ($fscanf(fd, "%d", case_count) != 1 || case_count == 0 || case_count > MAX_CASES) begin
      $fatal(1, "bad case count in %s", path);
    end
    for (int unsigned c = 0; c < case_count; c++) begin
      if ($fscanf(fd, "%s %d %d %d %d", case_kind[c], code, tau8, first, shortening) != 5) begin
        $fatal(1, "bad header of case %0d in %s", c, path);
      end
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

  function automatic group_t expected_group(code_e code, int index, int unsigned step);
    group_t group;
    group.context_id = context_of(index);
    group.job = job_of(index);
    group.attempt = attempt_of(index);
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
      group = expected_group(code, index, step);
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

  // One phase slot: the line phase of one case and the bit phase that writes the next
  task automatic run_slot(int line_index, int bit_index);
    int unsigned waited;
    line_case = line_index;
    bit_case = bit_index;
    line_groups = 0;
    bit_groups = 0;
    bit_returns = 0;
    vnu_latency = $urandom_range(1, MAX_VNU_LATENCY);

    phase.start = 1'b1;
    phase.line_active = line_index >= 0;
    phase.bit_active = bit_index >= 0;
    if (line_index >= 0) begin
      phase.line_context = context_of(line_index);
      phase.line_job = job_of(line_index);
      phase.line_attempt = attempt_of(line_index);
      phase.line_first = case_first[line_index];
      phase.line_code = case_code[line_index];
      phase.line_tau8 = case_tau8[line_index];
    end
    if (bit_index >= 0) begin
      phase.bit_context = context_of(bit_index);
      phase.bit_job = job_of(bit_index);
      phase.bit_attempt = attempt_of(bit_index);
      phase.bit_code = case_code[bit_index];
      phase.bit_shortening = case_shortening[bit_index];
      phase.bit_tau8 = SCALE_WIDTH'(SCALE_ONE);
      phase.bit_lambda8 = SCALE_WIDTH'(SCALE_ONE);
    end
    @(posedge clk);
    #1;
    phase.start = 1'b0;

    waited = 0;
    while (!phase.done) begin
      @(posedge clk);
      #1;
      waited++;
      if (waited == SLOT_TIMEOUT) begin
        $fatal(1, "slot with line case %0d and bit case %0d did not finish in %0d cycles",
               line_index, bit_index, SLOT_TIMEOUT);
      end
    end

    // The next slot may start in the cycle after done
    @(posedge clk);
    #1;

    if (line_index >= 0 && line_groups != code_steps(case_code[line_index])) begin
      fail($sformatf(
           "case %0d (%s): %0d line groups came back, expected %0d",
           line_index,
           case_kind[line_index],
           line_groups,
           code_steps(
               case_code[line_index]
           )
           ));
    end
    if (bit_index >= 0 && bit_returns != code_steps(case_code[bit_index])) begin
      fail($sformatf(
           "case %0d (%s): %0d bit groups answered, expected %0d",
           bit_index,
           case_kind[bit_index],
           bit_returns,
           code_steps(
               case_code[bit_index]
           )
           ));
    end
    line_case = -1;
    bit_case  = -1;
  endtask

  // Bit groups: record them, then answer each with the working LLRs the next case wants
  always @(posedge clk) begin
    if (rst_n && bit_taps.valid) begin
      if (bit_case < 0) begin
        fail("bit group outside a bit phase");
      end else if (bit_taps.group != expected_group(
              case_code[bit_case], bit_case, bit_groups
          )) begin
        fail($sformatf("bit group %0d is %p", bit_groups, bit_taps.group));
      end
      bit_queue.push_back('{group: bit_taps.group, due: cycle + vnu_latency});
      bit_groups++;
    end
  end

  initial begin
    group_t     group;
    word_meta_t meta;
    int         position;
    vnu_llr.valid = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      vnu_llr.valid = 1'b0;
      if (bit_queue.size() != 0 && bit_queue[0].due <= cycle && bit_case >= 0) begin
        group = bit_queue.pop_front().group;
        meta.job = job_of(bit_case);
        meta.attempt = attempt_of(bit_case);
        meta.code = case_code[bit_case];
        meta.shortening = case_shortening[bit_case];
        vnu_llr.valid = 1'b1;
        vnu_llr.group = group;
        vnu_llr.meta = meta;
        for (int lane = 0; lane < LANE_COUNT; lane++) begin
          position = int'(group.group_base) + lane;
          if (group.lane_valid[lane]) begin
            vnu_llr.llr[lane]    = LLR_WIDTH'(case_value[bit_case][position]);
            vnu_llr.hard[lane]   = case_value[bit_case][position] < 0;
            vnu_llr.parity[lane] = stored_parity(bit_case, position, vnu_llr.llr[lane]);
          end else begin
            vnu_llr.llr[lane]    = '0;
            vnu_llr.hard[lane]   = 1'b0;
            vnu_llr.parity[lane] = 1'b0;
          end
        end
        bit_returns++;
      end
    end
  end

  // Line messages against the model
  always @(posedge clk) begin
    line_msg_t seen;
    line_msg_t wanted;
    int        line;
    if (rst_n && line_msg.valid) begin
      if (line_case < 0) begin
        fail("line message outside a line phase");
      end else begin
        if (line_msg.group != expected_group(case_code[line_case], line_case, line_groups)) begin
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
                     "case %0d (%s, code %0d, tau %0d): line %0d own %b sign %b min1 %0d min2 %0d ",
                     "index %0d, model own %b sign %b min1 %0d min2 %0d index %0d"
                   },
                   line_case,
                   case_kind[line_case],
                   case_code[line_case],
                   case_tau8[line_case],
                   line,
                   seen.own_sign,
                   seen.sign,
                   seen.min1,
                   seen.min2,
                   seen.min_index,
                   wanted.own_sign,
                   wanted.sign,
                   wanted.min1,
                   wanted.min2,
                   wanted.min_index
                   ));
            end
          end
        end
      end
      line_groups++;
    end
  end

  // Tap parity reports: one for each group that reads the corrupted point, with that group's
  // fields, and none for any other group
  always @(posedge clk) begin
    if (rst_n && line_taps.valid && line_case >= 0) begin
      tap_cycle[line_taps.group.step] = cycle;
    end
  end

  always @(posedge clk) begin
    int step;
    if (rst_n && line_parity.valid) begin
      reports_seen++;
      step = -1;
      for (int s = 0; s < MAX_STEPS; s++) begin
        if (tap_cycle[s] + PARITY_LATENCY == cycle) step = s;
      end
      if (line_case < 0) begin
        fail("line parity report outside a line phase");
      end else if (step < 0 || !case_flagged[line_case][step]) begin
        fail($sformatf(
             "case %0d: parity report for step %0d, which reads no corrupted point", line_case, step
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

  task automatic idle_inputs();
    phase.start          = 1'b0;
    phase.line_active    = 1'b0;
    phase.line_context   = '0;
    phase.line_job       = '0;
    phase.line_attempt   = '0;
    phase.line_first     = 1'b0;
    phase.line_code      = CODE_63_45;
    phase.line_tau8      = SCALE_WIDTH'(SCALE_ONE);
    phase.bit_active     = 1'b0;
    phase.bit_context    = '0;
    phase.bit_job        = '0;
    phase.bit_attempt    = '0;
    phase.bit_code       = CODE_63_45;
    phase.bit_shortening = '0;
    phase.bit_tau8       = SCALE_WIDTH'(SCALE_ONE);
    phase.bit_lambda8    = SCALE_WIDTH'(SCALE_ONE);
    load_chan.valid      = 1'b0;
    inject.valid         = 1'b0;
    inject.at_once       = 1'b0;
    inject.context_id    = '0;
    inject.store         = STORE_CHAN;
    inject.index         = '0;
  endtask

  // Case c is held in context c mod 2. Slot s runs the line phase of case s - 1 and the bit phase
  // that writes case s into the other context. A channel case needs no bit phase, and its channel
  // ring is loaded during that slot instead, beside the other context's line phase.
  initial begin
    string path;
    int    line_index;
    int    bit_index;
    line_case = -1;
    bit_case  = -1;
    idle_inputs();
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors file given");
    end
    load_vectors(path);

    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;

    for (int slot = 0; slot <= int'(case_count); slot++) begin
      line_index = slot - 1;
      bit_index  = slot < int'(case_count) && !case_first[slot] ? slot : -1;
      fork
        if (slot < int'(case_count) && case_first[slot]) begin
          load_channel(slot);
        end
        if (line_index >= 0 || bit_index >= 0) begin
          run_slot(line_index, bit_index);
        end
      join
      repeat ($urandom_range(0, MAX_SLOT_GAP)) @(posedge clk);
      #1;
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
    if (errors == 0) begin
      $display("TEST PASSED line checks=%0d parity_reports=%0d", checks, reports_seen);
    end else begin
      $error("TEST FAILED line errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

endmodule

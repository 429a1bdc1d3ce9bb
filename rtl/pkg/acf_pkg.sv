// Acanthus-FEC shared definitions
package acf_pkg;

  // Bus widths
  localparam int unsigned APB_ADDR_WIDTH = 12;
  localparam int unsigned WORD_WIDTH = 32;
  localparam int unsigned STRB_WIDTH = WORD_WIDTH / 8;
  localparam int unsigned TAG_WIDTH = 8;
  localparam int unsigned SLOT_COUNT = 8;
  localparam int unsigned SLOT_WIDTH = 3;
  localparam int unsigned BANK_COUNT = 2;
  localparam int unsigned READS_WIDTH = 2;
  localparam int unsigned OP_WIDTH = 2;
  localparam int unsigned PASS_COUNT = 3;
  localparam int unsigned PASS_WIDTH = 2;
  localparam int unsigned IN_USER_WIDTH = 1 + PASS_WIDTH + TAG_WIDTH;
  localparam int unsigned PROT_WIDTH = 3;
  localparam int unsigned OUT_USER_WIDTH = TAG_WIDTH;

  // Input TUSER fields
  localparam int unsigned IN_USER_TAG_LSB = 0;
  localparam int unsigned IN_USER_PASS_LSB = TAG_WIDTH;
  localparam int unsigned IN_USER_FIRST_BIT = TAG_WIDTH + PASS_WIDTH;

  // Job tracking
  localparam int unsigned PENDING_DEPTH = 16;
  localparam int unsigned PENDING_INDEX_WIDTH = 4;
  localparam int unsigned FLIGHT_COUNT = 4;
  localparam int unsigned JOB_INDEX_WIDTH = 2;
  localparam int unsigned LIVE_COUNT_WIDTH = 5;

  // Codes
  localparam int unsigned CODE_COUNT = 3;
  localparam int unsigned CODE_WIDTH = 2;
  localparam int unsigned MAX_N = 1023;
  localparam int unsigned MAX_K = 813;
  localparam int unsigned MAX_Q = 32;
  localparam int unsigned MAX_PARITY = 210;
  localparam int unsigned MAX_BUNDLES = 33;
  localparam int unsigned POS_WIDTH = 10;
  localparam int unsigned MAX_WORDS = 32;
  localparam int unsigned WORD_INDEX_WIDTH = 5;
  localparam int unsigned BIT_INDEX_WIDTH = 5;
  localparam int unsigned BIT_COUNT_WIDTH = 11;
  localparam int unsigned ITER_WIDTH = 4;
  localparam int unsigned MAX_ITERATIONS = 8;

  // State parity: attempts of a soft stage and restarts after a parity error
  localparam int unsigned ATTEMPT_WIDTH = 2;
  localparam int unsigned RESTART_WIDTH = 2;
  localparam logic [RESTART_WIDTH-1:0] RESTART_LIMIT_RESET = 2'd1;

  // Cycles after a phase's done by which every parity flag of its groups has reached job tracking
  localparam int unsigned PARITY_DRAIN = 4;

  // Contexts that first line phases may bind (CONTEXTS), 2 or 3
  localparam int unsigned CONTEXTS_WIDTH = 2;
  localparam logic [CONTEXTS_WIDTH-1:0] CONTEXTS_MIN = 2'd2;
  localparam logic [CONTEXTS_WIDTH-1:0] CONTEXTS_RESET = 2'd3;

  // Read-threshold tracking. The accumulator holds less than the largest limit in magnitude
  // between completions, and one job adds at most a whole wire length, so 12 signed bits hold
  // every sum.
  localparam int unsigned READ_OFFSET_WIDTH = 8;
  localparam int unsigned BOUND_WIDTH = READ_OFFSET_WIDTH - 1;
  localparam logic [BOUND_WIDTH-1:0] BOUND_RESET = '1;
  localparam int unsigned LIMIT_WIDTH = 10;
  localparam int unsigned LIMIT_FIELD_WIDTH = 16;
  localparam int unsigned ACCUMULATOR_WIDTH = 12;
  typedef logic signed [READ_OFFSET_WIDTH-1:0] offset_t;
  typedef logic signed [ACCUMULATOR_WIDTH-1:0] accumulator_t;

  typedef enum logic [CODE_WIDTH-1:0] {
    CODE_63_45    = 2'd0,
    CODE_255_191  = 2'd1,
    CODE_1023_813 = 2'd2
  } code_e;

  typedef enum logic [OP_WIDTH-1:0] {
    OP_DECODE = 2'd0,
    OP_ENCODE = 2'd1
  } op_e;

  // Completion status
  localparam int unsigned STATUS_WIDTH = 3;
  typedef enum logic [STATUS_WIDTH-1:0] {
    STATUS_OK            = 3'd0,
    STATUS_UNCORRECTABLE = 3'd1,
    STATUS_PROFILE_ERROR = 3'd2,
    STATUS_FRAMING_ERROR = 3'd3,
    STATUS_INVALID       = 3'd4,
    STATUS_ABORTED       = 3'd5,
    STATUS_STATE_ERROR   = 3'd6
  } status_e;

  // Decoding stage that ended a job
  localparam int unsigned STAGE_WIDTH = 2;
  typedef enum logic [STAGE_WIDTH-1:0] {
    STAGE_NONE  = 2'd0,
    STAGE_HARD  = 2'd1,
    STAGE_SOFT1 = 2'd2,
    STAGE_SOFT3 = 2'd3
  } stage_e;

  // Fixed-point widths of the iterative path, set by the model's fixed-point study
  localparam int unsigned CHAN_LLR_WIDTH = 5;
  localparam int unsigned LLR_FRAC_BITS = 2;
  localparam int unsigned LLR_WIDTH = 7;
  localparam int unsigned MSG_MAG_WIDTH = 6;
  localparam int unsigned BUNDLE_SUM_WIDTH = 12;
  localparam int unsigned SVN_WIDTH = 10;
  localparam int unsigned UPDATE_SUM_WIDTH = 13;
  localparam int unsigned SCALE_WIDTH = 4;
  localparam int unsigned LANE_COUNT = 16;
  localparam int unsigned CONTEXT_COUNT = 3;
  localparam int unsigned CONTEXT_WIDTH = 2;
  localparam logic signed [CHAN_LLR_WIDTH-1:0] CHAN_LLR_MAX = 5'sd15;
  localparam logic signed [LLR_WIDTH-1:0] LLR_MAX = 7'sd63;
  localparam logic [MSG_MAG_WIDTH-1:0] MSG_MAG_MAX = '1;

  // Decoding algorithm of the iterative path, the profile field ALGORITHM
  typedef enum logic {
    ALGORITHM_MINSUM = 1'b0,
    ALGORITHM_TABLE  = 1'b1
  } algorithm_e;

  // Table mode: phi-domain values of the forward table F, and their exact sums over a line's q
  // points. The tables themselves and their fractional bits are in acf_phi_tables_pkg.
  localparam int unsigned PHI_WIDTH = 6;
  localparam int unsigned PHI_SUM_WIDTH = PHI_WIDTH + $clog2(MAX_Q);
  localparam logic [PHI_WIDTH-1:0] PHI_MAX = '1;

  // Iterative path groups: a phase visits ceil(n / 16) groups of 16 positions in descending order,
  // the partial group first with its top lane masked
  localparam int unsigned MAX_STEPS = (MAX_N + 1) / LANE_COUNT;
  localparam int unsigned STEP_INDEX_WIDTH = 6;
  localparam int unsigned STEP_COUNT_WIDTH = STEP_INDEX_WIDTH + 1;
  localparam int unsigned LANE_INDEX_WIDTH = 4;
  localparam int unsigned PARTIAL_LANES = LANE_COUNT - 1;
  localparam int unsigned BUND_LATENCY = 2;
  localparam int unsigned MAX_LINE_LATENCY = 8;
  localparam int unsigned MAX_VNU_LATENCY = 6;

  // Channel LLR memory: one word per group, 16 LLRs and the 16 read 0 bits
  localparam int unsigned CHAN_WORD_WIDTH = LANE_COUNT * (CHAN_LLR_WIDTH + 1);
  localparam int unsigned CHAN_ADDR_WIDTH = JOB_INDEX_WIDTH + STEP_INDEX_WIDTH;

  // Message of one line, as kept in the line message ring. own_sign is the sign of the
  // working LLR of the point that shares the line's index (tap 0, since b_0 = 0), and own_phi is
  // F of its magnitude in table mode (0 in min-sum). In table mode min1 holds the magnitude of
  // the line value G(S) and min2 with min_index holds S, the line's sum of F.
  typedef struct packed {
    logic                       own_sign;
    logic [PHI_WIDTH-1:0]       own_phi;
    logic                       sign;
    logic [MSG_MAG_WIDTH-1:0]   min1;
    logic [MSG_MAG_WIDTH-1:0]   min2;
    logic [BIT_INDEX_WIDTH-1:0] min_index;
  } line_msg_t;

  localparam int unsigned LINE_MSG_WIDTH = $bits(line_msg_t);

  // One of a bit's q lines in the bit phase, as acf_bund hands it to acf_vnu. In table mode min1
  // and min2 carry the line's S instead (see svar_phi_sum), and at_minimum is 0.
  typedef struct packed {
    logic                        sign;
    logic [MSG_MAG_WIDTH-1:0]    min1;
    logic [MSG_MAG_WIDTH-1:0]    min2;
    logic                        at_minimum;
    logic signed [SVN_WIDTH-1:0] super_value;
  } svar_t;

  // S of a line in the table-mode fields of a message and of a super value
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [PHI_SUM_WIDTH-1:0] msg_phi_sum(line_msg_t msg);
    return {msg.min2, msg.min_index};
  endfunction

  function automatic logic [PHI_SUM_WIDTH-1:0] svar_phi_sum(svar_t line);
    return {line.min1[PHI_SUM_WIDTH-MSG_MAG_WIDTH-1:0], line.min2};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Stores of the iterative path's working state, each word with an even parity bit
  localparam int unsigned STORE_WIDTH = 2;
  typedef enum logic [STORE_WIDTH-1:0] {
    STORE_CHAN   = 2'd0,
    STORE_LLR    = 2'd1,
    STORE_MSG    = 2'd2,
    STORE_BUNDLE = 2'd3
  } store_e;

  // Position of a group in its phase, with the job and attempt it serves and the fields of its
  // phase. Phases of different contexts follow each other back to back through the units, so every
  // group carries its own code, shortening and scale factors. from_channel marks a line group of a
  // job's first line phase, which reads the shared channel ring instead of its context's LLR ring.
  typedef struct packed {
    logic [CONTEXT_WIDTH-1:0]    context_id;
    logic [JOB_INDEX_WIDTH-1:0]  job;
    logic [ATTEMPT_WIDTH-1:0]    attempt;
    code_e                       code;
    logic                        from_channel;
    logic [POS_WIDTH-1:0]        shortening;
    algorithm_e                  algorithm;
    logic [SCALE_WIDTH-1:0]      tau8;
    logic [SCALE_WIDTH-1:0]      lambda8;
    logic [STEP_INDEX_WIDTH-1:0] step;
    logic                        first;
    logic                        last;
    logic [POS_WIDTH-1:0]        group_base;
    logic [LANE_COUNT-1:0]       lane_valid;
  } group_t;

  // Profile layout: four 32-bit words per bank, each stored with a parity bit
  localparam int unsigned PROFILE_WORDS = 4;
  localparam int unsigned PROFILE_WORD_WIDTH = 2;
  localparam int unsigned MAP1_ENTRIES = 2;
  localparam int unsigned MAP3_ENTRIES = 8;
  localparam int unsigned MAP_ENTRIES_PER_WORD = 4;
  localparam int unsigned MAP_ENTRY_STRIDE = 8;
  localparam int unsigned PROFILE_CFG_WORD = 0;
  localparam int unsigned PROFILE_MAP1_WORD = 1;
  localparam int unsigned PROFILE_MAP3_WORD = 2;
  localparam int unsigned SCALE_ONE = 8;
  localparam logic [CHAN_LLR_WIDTH-1:0] CHAN_LLR_REFUSED = CHAN_LLR_WIDTH'(1 << (CHAN_LLR_WIDTH - 1));

  localparam int unsigned CFG_CODE_LSB = 0;
  localparam int unsigned CFG_SHORTEN_LSB = 4;
  localparam int unsigned CFG_KMAX_LSB = 16;
  localparam int unsigned CFG_TAU_LSB = 20;
  localparam int unsigned CFG_LAMBDA_LSB = 24;
  localparam int unsigned CFG_POLICY_LSB = 28;
  localparam int unsigned CFG_ALGORITHM_BIT = 31;
  localparam logic [WORD_WIDTH-1:0] CFG_WRITABLE_MASK = 32'hFFFF_3FF3;
  localparam logic [WORD_WIDTH-1:0] MAP_WRITABLE_MASK = 32'h1F1F_1F1F;
  localparam int unsigned MAP1_LIMIT_LSB = 16;

  localparam int unsigned POLICY_WIDTH = 3;
  localparam int unsigned POLICY_HARD = 0;
  localparam int unsigned POLICY_SOFT1 = 1;
  localparam int unsigned POLICY_SOFT3 = 2;

  typedef struct packed {
    algorithm_e              algorithm;
    logic [POLICY_WIDTH-1:0] policy;
    logic [SCALE_WIDTH-1:0]  lambda8;
    logic [SCALE_WIDTH-1:0]  tau8;
    logic [ITER_WIDTH-1:0]   kmax;
    logic [POS_WIDTH-1:0]    shortening;
    code_e                   code;
  } profile_cfg_t;

  typedef struct packed {
    profile_cfg_t                                cfg;
    logic [MAP1_ENTRIES-1:0][CHAN_LLR_WIDTH-1:0] map1;
    logic [MAP3_ENTRIES-1:0][CHAN_LLR_WIDTH-1:0] map3;
    logic [LIMIT_WIDTH-1:0]                      limit;
  } profile_t;

  // Reset contents of every profile bank and staging profile
  localparam logic [WORD_WIDTH-1:0] PROFILE_RESET_CFG = 32'h7445_0002;
  localparam logic [WORD_WIDTH-1:0] PROFILE_RESET_MAP1 = 32'h0000_1A06;
  localparam logic [WORD_WIDTH-1:0] PROFILE_RESET_MAP3_LO = 32'h1C04_040C;
  localparam logic [WORD_WIDTH-1:0] PROFILE_RESET_MAP3_HI = 32'h141C_1C04;

  // Register map (byte addresses)
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_STATUS = 12'h004;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ABORT = 12'h008;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_COMMIT = 12'h00C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_COMMIT_STATUS = 12'h010;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_PARITY_INJECT = 12'h014;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_DROP_COUNT = 12'h018;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_RESTART_LIMIT = 12'h01C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_STATE_INJECT = 12'h020;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CONTEXTS = 12'h024;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_TRACK_BOUND = 12'h028;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_LIVE_BASE = 12'h040;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_PROFILE_BASE = 12'h100;
  localparam int unsigned PROFILE_SLOT_STRIDE = 'h40;
  localparam int unsigned PROFILE_STAGING_OFFSET = 'h00;
  localparam int unsigned PROFILE_BANK0_OFFSET = 'h10;
  localparam int unsigned PROFILE_BANK1_OFFSET = 'h20;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_OUT_BASE = 12'h400;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_IRQ_STATUS = 12'h400;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_IRQ_ENABLE = 12'h404;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_STATE_ERROR_LAST = 12'h408;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_TRACK_OFFSET_BASE = 12'h440;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_TRACK_ACCUMULATOR_BASE = 12'h460;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_COUNTER_BASE = 12'h500;
  localparam int unsigned COUNTER_SLOT_STRIDE = 'h40;
  localparam int unsigned COUNTER_CORRECTED_OFFSET = 'h00;
  localparam int unsigned COUNTER_UNCORRECTABLE_OFFSET = 'h04;
  localparam int unsigned COUNTER_HISTOGRAM_OFFSET = 'h08;
  localparam int unsigned HISTOGRAM_BINS = MAX_ITERATIONS + 1;
  localparam int unsigned COUNTER_STATE_ERRORS_OFFSET = 'h2C;
  localparam int unsigned COUNTER_UP_OFFSET = 'h30;

  // STATE_INJECT fields
  localparam int unsigned INJECT_INDEX_LSB = 0;
  localparam int unsigned INJECT_STORE_LSB = 12;
  localparam int unsigned INJECT_CONTEXT_LSB = 16;
  localparam int unsigned INJECT_MODE_BIT = 20;
  localparam logic [WORD_WIDTH-1:0] INJECT_WRITABLE_MASK = 32'h0013_33FF;

  // STATE_ERROR_LAST fields
  localparam int unsigned ERROR_LAST_TAG_LSB = 0;
  localparam int unsigned ERROR_LAST_STORE_LSB = 12;
  localparam int unsigned ERROR_LAST_CONTEXT_LSB = 16;
  localparam int unsigned ERROR_LAST_BIT_PHASE_BIT = 20;
  localparam int unsigned ERROR_LAST_VALID_BIT = 31;
  localparam logic [WORD_WIDTH-1:0] BLOCK_ID = 32'h4143_4631;

  // Interrupt status bits
  localparam int unsigned IRQ_WIDTH = 7;
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_UNCORRECTABLE = 1;
  localparam int unsigned IRQ_ERROR = 2;
  localparam int unsigned IRQ_DROP = 3;
  localparam int unsigned IRQ_COMMIT = 4;
  localparam int unsigned IRQ_STATE = 5;
  localparam int unsigned IRQ_TRACK = 6;

  // Where a job's output data comes from
  typedef enum logic [2:0] {
    SOURCE_NONE         = 3'd0,
    SOURCE_HARD_STAGING = 3'd1,
    SOURCE_ENC_STAGING  = 3'd2,
    SOURCE_READ0        = 3'd3,
    SOURCE_SOFT_STAGING = 3'd4
  } source_e;

  // What the ingress does with the passes of a dispatched job
  typedef enum logic [1:0] {
    ROUTE_SINK = 2'd0,
    ROUTE_HARD = 2'd1,
    ROUTE_ENC  = 2'd2,
    ROUTE_SOFT = 2'd3
  } route_e;

  // Job fields that travel with a stream of words
  typedef struct packed {
    logic [JOB_INDEX_WIDTH-1:0] job;
    logic [ATTEMPT_WIDTH-1:0]   attempt;
    code_e                      code;
    logic [POS_WIDTH-1:0]       shortening;
  } word_meta_t;

  // Completion record handed from job tracking to the output unit
  typedef struct packed {
    logic [JOB_INDEX_WIDTH-1:0] job;
    logic                       bound;
    logic                       owner;
    logic [TAG_WIDTH-1:0]       tag;
    status_e                    status;
    logic                       retry;
    stage_e                     stage;
    logic [ITER_WIDTH-1:0]      iterations;
    logic [BIT_COUNT_WIDTH-1:0] corrected;
    logic [BIT_COUNT_WIDTH-1:0] up;
    logic [RESTART_WIDTH-1:0]   restarts;
    logic [SLOT_WIDTH-1:0]      slot;
    logic                       bank;
    logic [LIMIT_WIDTH-1:0]     limit;
    logic                       stale;
    source_e                    source;
    logic [BIT_COUNT_WIDTH-1:0] bit_count;
  } done_t;

  // A record as it stands after an offset write of its slot
  function automatic done_t stale_marked(done_t rec, logic [SLOT_COUNT-1:0] mark);
    done_t result;
    result = rec;
    result.stale = rec.stale || mark[rec.slot];
    return result;
  endfunction

  // SRAM regions: one per in-flight job, 32 words of 32 bits
  localparam int unsigned SRAM_DEPTH = 256;
  localparam int unsigned SRAM_ADDR_WIDTH = 8;
  localparam int unsigned REGION_ADDR_WIDTH = JOB_INDEX_WIDTH + WORD_INDEX_WIDTH;
  localparam int unsigned SRAM_READ_LATENCY = 2;

  // Code parameters
  function automatic int unsigned code_n(code_e code);
    case (code)
      CODE_63_45:   return 63;
      CODE_255_191: return 255;
      default:      return 1023;
    endcase
  endfunction

  function automatic int unsigned code_k(code_e code);
    case (code)
      CODE_63_45:   return 45;
      CODE_255_191: return 191;
      default:      return 813;
    endcase
  endfunction

  function automatic int unsigned code_q(code_e code);
    case (code)
      CODE_63_45:   return 8;
      CODE_255_191: return 16;
      default:      return 32;
    endcase
  endfunction

  function automatic int unsigned code_parity(code_e code);
    return code_n(code) - code_k(code);
  endfunction

  function automatic int unsigned code_j1(code_e code);
    return code_q(code) - 2;
  endfunction

  function automatic int unsigned code_bundles(code_e code);
    return code_q(code) + 1;
  endfunction

  // Groups of 16 positions in one phase, and the lowest position of group step
  function automatic logic [STEP_COUNT_WIDTH-1:0] code_steps(code_e code);
    return STEP_COUNT_WIDTH'((code_n(code) + 1) / LANE_COUNT);
  endfunction

  function automatic logic [POS_WIDTH-1:0] step_base(code_e code,
                                                     logic [STEP_INDEX_WIDTH-1:0] step);
    return POS_WIDTH'(code_n(code) - PARTIAL_LANES) - {step, LANE_INDEX_WIDTH'(0)};
  endfunction

  function automatic logic [LANE_COUNT-1:0] step_lanes(logic [STEP_INDEX_WIDTH-1:0] step);
    return step == '0 ? {1'b0, {PARTIAL_LANES{1'b1}}} : '1;
  endfunction

  // A group that follows the one before it in its phase, with the fields its step implies. The
  // context and base are checked by each stream's own rules.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic group_in_order(group_t group, logic [STEP_INDEX_WIDTH-1:0] expected,
                                          code_e code);
    return group.step == expected && group.first == (group.step == '0) &&
        group.last == (STEP_COUNT_WIDTH'(group.step) + 1'b1 == code_steps(code)) &&
        group.lane_valid == step_lanes(group.step);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Bits on the wire for one pass
  function automatic logic [BIT_COUNT_WIDTH-1:0] pass_bits(
      code_e code, logic [POS_WIDTH-1:0] shortening, op_e op);
    logic [BIT_COUNT_WIDTH-1:0] length;
    length = (op == OP_ENCODE) ? BIT_COUNT_WIDTH'(code_k(code)) : BIT_COUNT_WIDTH'(code_n(code));
    return length - BIT_COUNT_WIDTH'(shortening);
  endfunction

  // 32-bit beats for a given number of bits
  function automatic logic [WORD_INDEX_WIDTH:0] bits_to_words(logic [BIT_COUNT_WIDTH-1:0] bits);
    return (WORD_INDEX_WIDTH + 1)'((bits + BIT_COUNT_WIDTH'(WORD_WIDTH - 1)) >> BIT_INDEX_WIDTH);
  endfunction

  // Zero bits put ahead of a pass so that it ends on a word boundary
  function automatic logic [BIT_INDEX_WIDTH-1:0] pad_bits(logic [BIT_COUNT_WIDTH-1:0] bits);
    return BIT_INDEX_WIDTH'(-bits);
  endfunction

  // Profile word checks: a write whose word fails here is refused
  function automatic logic cfg_word_valid(logic [WORD_WIDTH-1:0] word);
    logic [ CODE_WIDTH-1:0] code;
    logic [  POS_WIDTH-1:0] shortening;
    logic [ ITER_WIDTH-1:0] kmax;
    logic [SCALE_WIDTH-1:0] tau8;
    logic [SCALE_WIDTH-1:0] lambda8;
    code = word[CFG_CODE_LSB+:CODE_WIDTH];
    shortening = word[CFG_SHORTEN_LSB+:POS_WIDTH];
    kmax = word[CFG_KMAX_LSB+:ITER_WIDTH];
    tau8 = word[CFG_TAU_LSB+:SCALE_WIDTH];
    lambda8 = word[CFG_LAMBDA_LSB+:SCALE_WIDTH];
    if ((word & ~CFG_WRITABLE_MASK) != '0) return 1'b0;
    if (code > CODE_WIDTH'(CODE_1023_813)) return 1'b0;
    if (32'(shortening) >= code_k(code_e'(code))) return 1'b0;
    if (kmax == '0 || kmax > ITER_WIDTH'(MAX_ITERATIONS)) return 1'b0;
    if (tau8 == '0 || tau8 > SCALE_WIDTH'(SCALE_ONE)) return 1'b0;
    if (lambda8 == '0 || lambda8 > SCALE_WIDTH'(SCALE_ONE)) return 1'b0;
    return 1'b1;
  endfunction

  // Map words hold 5-bit LLRs in -15..+15 at the low bits of each byte
  function automatic logic map_word_valid(logic [WORD_WIDTH-1:0] word, int unsigned entries);
    if ((word & ~MAP_WRITABLE_MASK) != '0) return 1'b0;
    for (int unsigned entry = 0; entry < MAP_ENTRIES_PER_WORD; entry++) begin
      if (entry >= entries && word[entry*MAP_ENTRY_STRIDE+:MAP_ENTRY_STRIDE] != '0) return 1'b0;
      if (word[entry*MAP_ENTRY_STRIDE+:CHAN_LLR_WIDTH] == CHAN_LLR_REFUSED) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The one-read map word also holds the tracking limit in its upper half
  function automatic logic map1_word_valid(logic [WORD_WIDTH-1:0] word);
    logic [LIMIT_FIELD_WIDTH-1:0] limit;
    limit = word[MAP1_LIMIT_LSB+:LIMIT_FIELD_WIDTH];
    if (32'(limit) >= (1 << LIMIT_WIDTH)) return 1'b0;
    return map_word_valid({LIMIT_FIELD_WIDTH'(0), word[MAP1_LIMIT_LSB-1:0]}, MAP1_ENTRIES);
  endfunction

  // Unpack the four profile words
  function automatic profile_t profile_unpack(logic [PROFILE_WORDS-1:0][WORD_WIDTH-1:0] words);
    profile_t profile;
    profile.cfg.code = code_e'(words[PROFILE_CFG_WORD][CFG_CODE_LSB+:CODE_WIDTH]);
    profile.cfg.shortening = words[PROFILE_CFG_WORD][CFG_SHORTEN_LSB+:POS_WIDTH];
    profile.cfg.kmax = words[PROFILE_CFG_WORD][CFG_KMAX_LSB+:ITER_WIDTH];
    profile.cfg.tau8 = words[PROFILE_CFG_WORD][CFG_TAU_LSB+:SCALE_WIDTH];
    profile.cfg.lambda8 = words[PROFILE_CFG_WORD][CFG_LAMBDA_LSB+:SCALE_WIDTH];
    profile.cfg.policy = words[PROFILE_CFG_WORD][CFG_POLICY_LSB+:POLICY_WIDTH];
    profile.cfg.algorithm = algorithm_e'(words[PROFILE_CFG_WORD][CFG_ALGORITHM_BIT]);
    for (int unsigned entry = 0; entry < MAP1_ENTRIES; entry++) begin
      profile.map1[entry] = words[PROFILE_MAP1_WORD][entry*MAP_ENTRY_STRIDE+:CHAN_LLR_WIDTH];
    end
    for (int unsigned entry = 0; entry < MAP3_ENTRIES; entry++) begin
      profile.map3[entry] = words[PROFILE_MAP3_WORD+entry/MAP_ENTRIES_PER_WORD]
          [(entry%MAP_ENTRIES_PER_WORD)*MAP_ENTRY_STRIDE+:CHAN_LLR_WIDTH];
    end
    profile.limit = words[PROFILE_MAP1_WORD][MAP1_LIMIT_LSB+:LIMIT_WIDTH];
    return profile;
  endfunction

endpackage

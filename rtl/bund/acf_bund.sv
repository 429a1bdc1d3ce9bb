// Bundle accumulator of the iterative path. In a line phase every returning line group adds its
// line values into the bundle ring of its context, and in a bit phase every bit group reads the q
// totals of each bit through fixed taps and subtracts each line's own value to give its super
// values. A bundle ring moves once per group like the position rings, so lane l of a line group
// always adds into slot l mod (q + 1) and the bit taps sit at (l - b_k) mod (q + 1). Groups of
// different contexts, codes and algorithms may follow each other in either stream, so the context,
// code and algorithm come from each group. Both algorithms keep the line value's magnitude in min1,
// so the totals and super values are formed alike, and in table mode a bit group hands on each
// line's S where min-sum hands on the minima. Every total carries an even parity bit, written by
// the accumulator and checked wherever a total or message tap is read, with the flags ORed in two
// registered stages beside the datapath.
module acf_bund
  import acf_pkg::*;
  import acf_bund_pkg::*;
(
    input logic clk,
    input logic rst_n,

    acf_msg_if.sink      msg,
    acf_msg_tap_if.lanes taps,
    acf_svar_if.source   svar,

    acf_inject_if.sink   inject,
    acf_parity_if.source acc_parity,
    acf_parity_if.source bit_parity
);

  localparam int unsigned SMALL_BUNDLES = code_bundles(CODE_63_45);

  // Code of the returning line group
  code_e line_code;

  assign line_code = msg.group.code;

  // Line values of the returning group
  line_value_t [ LANE_COUNT-1:0] lane_value;
  total_t      [MAX_BUNDLES-1:0] line_add;

  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_line_value
    assign lane_value[lane] = msg.group.lane_valid[lane] ? line_value(
        msg.msg[lane].sign, msg.msg[lane].min1
    ) : '0;
  end

  // Two lanes share a slot only for the smallest code, where q + 1 = 9
  always_comb begin
    line_add = '0;
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      if (line_code == CODE_63_45) begin
        line_add[lane%SMALL_BUNDLES] += total_t'(lane_value[lane]);
      end else begin
        line_add[lane] += total_t'(lane_value[lane]);
      end
    end
  end

  // Tap register. Every tap keeps its message but for own_sign and own_phi, which only tap 0 needs,
  // once per lane. We fold both into the stored parity bit on the way in, so the check after the
  // register still covers the whole message with the fields the register keeps.
  logic                                      tap_valid_q;
  group_t                                    tap_group_q;
  logic      [LANE_COUNT-1:0]                tap_own_sign_q;
  logic      [LANE_COUNT-1:0][PHI_WIDTH-1:0] tap_own_phi_q;
  line_tap_t [LANE_COUNT-1:0][    MAX_Q-1:0] tap_q;
  logic      [LANE_COUNT-1:0][    MAX_Q-1:0] tap_parity_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_valid_q <= 1'b0;
    end else begin
      tap_valid_q <= taps.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (taps.valid) begin
      tap_group_q <= taps.group;
      for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
        tap_own_sign_q[lane] <= taps.taps[lane][0].own_sign;
        tap_own_phi_q[lane]  <= taps.taps[lane][0].own_phi;
        for (int unsigned k = 0; k < MAX_Q; k++) begin
          tap_q[lane][k].sign <= taps.taps[lane][k].sign;
          tap_q[lane][k].min1 <= taps.taps[lane][k].min1;
          tap_q[lane][k].min2 <= taps.taps[lane][k].min2;
          tap_q[lane][k].min_index <= taps.taps[lane][k].min_index;
          tap_parity_q[lane][k] <= ^{
              taps.parity[lane][k], taps.taps[lane][k].own_sign, taps.taps[lane][k].own_phi
          };
        end
      end
    end
  end

  // Code and context of the bit group in the tap register. The context is kept one-hot, since it
  // selects among three rings for every super value.
  code_e                     bit_code;
  logic  [CONTEXT_COUNT-1:0] bit_select_q;

  assign bit_code = tap_group_q.code;

  always_ff @(posedge clk) begin
    if (taps.valid) begin
      for (int unsigned ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin
        bit_select_q[ctx] <= taps.group.context_id == CONTEXT_WIDTH'(ctx);
      end
    end
  end

  // Bundle rings. A bit group moves its ring in the cycle after its taps arrive, when the tap
  // register holds it, so that the totals line up with the registered taps. A context's line and
  // bit groups never meet here, because its next phase starts only after its last one is done,
  // and each ring adds, moves and writes back in one cycle, so no group reads a total that an
  // earlier group has not yet written.
  total_t [CONTEXT_COUNT-1:0][MAX_BUNDLES-1:0] totals;
  logic [CONTEXT_COUNT-1:0][MAX_BUNDLES-1:0] total_parity;

  // Pre-move slot of bundle b in the returning line group, tracked by a counter of the group's
  // offset mod (q + 1). Line groups return in phase order, and each phase's first group restarts
  // the count with its own code, so one counter serves every context.
  logic [BUNDLE_INDEX_WIDTH-1:0] line_offset_q;
  logic [BUNDLE_INDEX_WIDTH-1:0] line_offset;

  assign line_offset = msg.group.first ? first_offset(line_code) : line_offset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_offset_q <= '0;
    end else if (msg.valid) begin
      line_offset_q <= bundle_add(line_offset, step_offset(line_code), line_code);
    end
  end

  // Injection requests for the totals
  logic                          inject_here;
  logic [BUNDLE_INDEX_WIDTH-1:0] inject_bundle;

  assign inject_here   = inject.valid && inject.store == STORE_BUNDLE;
  assign inject_bundle = BUNDLE_INDEX_WIDTH'(inject.index);

  for (genvar ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin : g_context
    localparam logic [CONTEXT_WIDTH-1:0] CONTEXT_ID = CONTEXT_WIDTH'(ctx);

    logic                          line_here;
    logic                          bit_here;
    logic                          inject_now;
    logic                          inject_later;
    logic                          waiting_q;
    logic [BUNDLE_INDEX_WIDTH-1:0] waiting_bundle_q;
    logic [BUNDLE_INDEX_WIDTH-1:0] waiting_slot;
    logic                          waiting_in_code;
    logic [       MAX_BUNDLES-1:0] write_flip;
    logic [       MAX_BUNDLES-1:0] slot_flip;

    assign line_here    = msg.valid && msg.group.context_id == CONTEXT_ID;
    assign bit_here     = tap_valid_q && bit_select_q[ctx];
    assign inject_now   = inject_here && inject.context_id == CONTEXT_ID && inject.at_once;
    assign inject_later = inject_here && inject.context_id == CONTEXT_ID && !inject.at_once;

    // One waiting injection. A line group in the pulse cycle uses the older one, if any, and
    // the new one waits for the next group.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waiting_q <= 1'b0;
      end else if (inject_later) begin
        waiting_q <= 1'b1;
      end else if (line_here) begin
        waiting_q <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (inject_later) begin
        waiting_bundle_q <= inject_bundle;
      end
    end

    // A bundle past the group's q is spent without a flip. The modular add below only holds
    // for bundles of the code, and an index past q would otherwise land on a real total.
    assign waiting_slot = bundle_add(waiting_bundle_q, line_offset, line_code);
    assign waiting_in_code = waiting_bundle_q < BUNDLE_INDEX_WIDTH'(code_bundles(line_code));

    for (genvar slot = 0; slot < MAX_BUNDLES; slot++) begin : g_flip
      assign write_flip[slot] = waiting_q && waiting_in_code &&
          waiting_slot == BUNDLE_INDEX_WIDTH'(slot);
      assign slot_flip[slot] = inject_now && inject_bundle == BUNDLE_INDEX_WIDTH'(slot);
    end

    acf_bund_ring u_ring (
        .clk       (clk),
        .rst_n     (rst_n),
        .move      (line_here || bit_here),
        .last      (line_here ? msg.group.last : tap_group_q.last),
        .code      (line_here ? line_code : bit_code),
        .write     (line_here),
        .clear     (line_here && msg.group.first),
        .add       (line_here ? line_add : '0),
        .write_flip(write_flip),
        .slot_flip (slot_flip),
        .totals    (totals[ctx]),
        .parity    (total_parity[ctx])
    );
  end

  // Stored totals that fail their parity, and the context muxes of both streams
  logic   [CONTEXT_COUNT-1:0][MAX_BUNDLES-1:0] total_error;
  logic   [CONTEXT_COUNT-1:0]                  line_select;
  logic   [  MAX_BUNDLES-1:0]                  line_total_error;
  logic   [  MAX_BUNDLES-1:0]                  bit_total_error;
  total_t [  MAX_BUNDLES-1:0]                  bit_totals;

  always_comb begin
    line_total_error = '0;
    bit_total_error  = '0;
    bit_totals       = '0;
    for (int unsigned ctx = 0; ctx < CONTEXT_COUNT; ctx++) begin
      for (int unsigned slot = 0; slot < MAX_BUNDLES; slot++) begin
        total_error[ctx][slot] = ^{totals[ctx][slot], total_parity[ctx][slot]};
      end
      line_select[ctx] = msg.group.context_id == CONTEXT_WIDTH'(ctx);
      line_total_error |= line_select[ctx] ? total_error[ctx] : '0;
      bit_total_error |= bit_select_q[ctx] ? total_error[ctx] : '0;
      bit_totals |= bit_select_q[ctx] ? totals[ctx] : '0;
    end
  end

  // Accumulator reads of a line group after the first
  logic                       acc_check_q;
  logic [    MAX_BUNDLES-1:0] acc_error_q;
  logic [  CONTEXT_WIDTH-1:0] acc_context_q;
  logic [JOB_INDEX_WIDTH-1:0] acc_job_q;
  logic [  ATTEMPT_WIDTH-1:0] acc_attempt_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_check_q <= 1'b0;
    end else begin
      acc_check_q <= msg.valid && !msg.group.first;
    end
  end

  always_ff @(posedge clk) begin
    acc_error_q   <= line_total_error & bundle_mask(line_code);
    acc_context_q <= msg.group.context_id;
    acc_job_q     <= msg.group.job;
    acc_attempt_q <= msg.group.attempt;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_parity.valid <= 1'b0;
    end else begin
      acc_parity.valid <= acc_check_q && acc_error_q != '0;
    end
  end

  always_ff @(posedge clk) begin
    acc_parity.context_id <= acc_context_q;
    acc_parity.job        <= acc_job_q;
    acc_parity.attempt    <= acc_attempt_q;
    acc_parity.store      <= STORE_BUNDLE;
    acc_parity.bit_phase  <= 1'b0;
  end

  // Bit group reads: message taps of valid lanes, and every total of the bit context
  logic [LANE_COUNT-1:0] tap_error;

  always_comb begin
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      tap_error[lane] = 1'b0;
      for (int unsigned k = 0; k < MAX_Q; k++) begin
        tap_error[lane] |= k < code_q(bit_code) && ^{tap_q[lane][k], tap_parity_q[lane][k]};
      end
    end
  end

  logic                       bit_check_q;
  logic [     LANE_COUNT-1:0] bit_tap_error_q;
  logic [    MAX_BUNDLES-1:0] bit_total_error_q;
  logic [  CONTEXT_WIDTH-1:0] bit_context_id_q;
  logic [JOB_INDEX_WIDTH-1:0] bit_job_q;
  logic [  ATTEMPT_WIDTH-1:0] bit_attempt_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bit_check_q <= 1'b0;
    end else begin
      bit_check_q <= tap_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    bit_tap_error_q   <= tap_error & tap_group_q.lane_valid;
    bit_total_error_q <= bit_total_error & bundle_mask(bit_code);
    bit_context_id_q  <= tap_group_q.context_id;
    bit_job_q         <= tap_group_q.job;
    bit_attempt_q     <= tap_group_q.attempt;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bit_parity.valid <= 1'b0;
    end else begin
      bit_parity.valid <= bit_check_q && (bit_tap_error_q != '0 || bit_total_error_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    bit_parity.context_id <= bit_context_id_q;
    bit_parity.job        <= bit_job_q;
    bit_parity.attempt    <= bit_attempt_q;
    bit_parity.store      <= bit_tap_error_q != '0 ? STORE_MSG : STORE_BUNDLE;
    bit_parity.bit_phase  <= 1'b1;
  end

  // Super values
  svar_t [LANE_COUNT-1:0][MAX_Q-1:0] lane_svar;

  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_lane
    acf_bund_lane #(
        .LANE(lane)
    ) u_lane (
        .code     (bit_code),
        .algorithm(tap_group_q.algorithm),
        .totals   (bit_totals),
        .taps     (tap_q[lane]),
        .svar     (lane_svar[lane])
    );
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      svar.valid <= 1'b0;
    end else begin
      svar.valid <= tap_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (tap_valid_q) begin
      svar.group    <= tap_group_q;
      svar.own_sign <= tap_own_sign_q;
      svar.own_phi  <= tap_own_phi_q;
      svar.svar     <= lane_svar;
    end
  end

  // Fields that only the checker looks at
  logic unused_inputs;
  assign unused_inputs = ^{msg.parity, inject.index[POS_WIDTH-1:BUNDLE_INDEX_WIDTH]};

endmodule

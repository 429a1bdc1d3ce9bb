// Bit update of the iterative path, 16 bits a cycle. Each bit forms its q terms (min-sum's scaled
// by tau, or table mode's through the phi tables), sums them and its channel LLR into U over four
// register stages, and scales U by lambda in a fifth. The output stage pins shortened positions to
// +63, adds the even parity bit of every new LLR for the working LLR ring and sends the hard
// decisions to the remainder engine, with the number of positions that differ from read 0 and the
// number of those decided 1 over a read 0 bit of 0 on the phase's last word.
// Bit phases of different jobs, codes and algorithms follow each other with no gap, so each stage
// takes the algorithm, tau, lambda, the code and the shortening from its own group.
// The latency is fixed, so the ring controller only counts the groups that come back.
module acf_vnu
  import acf_pkg::*;
  import acf_vnu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    acf_svar_if.sink   svar,
    acf_chan_if.sink   chan,
    acf_llr_if.source  llr,
    acf_word_if.source syn_words
);

  localparam int unsigned POSITION_WIDTH = POS_WIDTH + 1;
  localparam int unsigned LANE_SUM_WIDTH = LANE_INDEX_WIDTH + 1;

  // Stage valids and groups
  logic term_valid_q;
  logic product_valid_q;
  logic partial_valid_q;
  logic update_valid_q;
  logic scale_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_valid_q    <= 1'b0;
      product_valid_q <= 1'b0;
      partial_valid_q <= 1'b0;
      update_valid_q  <= 1'b0;
      scale_valid_q   <= 1'b0;
      llr.valid       <= 1'b0;
    end else begin
      term_valid_q    <= svar.valid;
      product_valid_q <= term_valid_q;
      partial_valid_q <= product_valid_q;
      update_valid_q  <= partial_valid_q;
      scale_valid_q   <= update_valid_q;
      llr.valid       <= scale_valid_q;
    end
  end

  // Shortened positions of the group, at and above the end of its wire positions
  logic [POSITION_WIDTH-1:0] code_length;
  logic [POSITION_WIDTH-1:0] wire_end;
  logic [    LANE_COUNT-1:0] shortened;

  assign code_length = POSITION_WIDTH'(code_n(svar.group.code));
  assign wire_end    = code_length - POSITION_WIDTH'(svar.group.shortening);

  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_shortened
    assign shortened[lane] = POSITION_WIDTH'(svar.group.group_base) + POSITION_WIDTH'(lane) >= wire_end;
  end

  // Lines of the code's q
  logic [MAX_Q-1:0] line_used;

  for (genvar k = 0; k < MAX_Q; k++) begin : g_line_used
    assign line_used[k] = k < code_q(svar.group.code);
  end

  // Group fields along the pipeline
  group_t                  term_group_q;
  group_t                  product_group_q;
  group_t                  partial_group_q;
  group_t                  update_group_q;
  group_t                  scale_group_q;
  logic   [LANE_COUNT-1:0] term_shortened_q;
  logic   [LANE_COUNT-1:0] product_shortened_q;
  logic   [LANE_COUNT-1:0] partial_shortened_q;
  logic   [LANE_COUNT-1:0] update_shortened_q;
  logic   [LANE_COUNT-1:0] scale_shortened_q;
  logic   [LANE_COUNT-1:0] term_read0_q;
  logic   [LANE_COUNT-1:0] product_read0_q;
  logic   [LANE_COUNT-1:0] partial_read0_q;
  logic   [LANE_COUNT-1:0] update_read0_q;
  logic   [LANE_COUNT-1:0] scale_read0_q;

  always_ff @(posedge clk) begin
    if (svar.valid) begin
      term_group_q     <= svar.group;
      term_shortened_q <= shortened;
      term_read0_q     <= chan.read0;
    end
    if (term_valid_q) begin
      product_group_q     <= term_group_q;
      product_shortened_q <= term_shortened_q;
      product_read0_q     <= term_read0_q;
    end
    if (product_valid_q) begin
      partial_group_q     <= product_group_q;
      partial_shortened_q <= product_shortened_q;
      partial_read0_q     <= product_read0_q;
    end
    if (partial_valid_q) begin
      update_group_q     <= partial_group_q;
      update_shortened_q <= partial_shortened_q;
      update_read0_q     <= partial_read0_q;
    end
    if (update_valid_q) begin
      scale_group_q     <= update_group_q;
      scale_shortened_q <= update_shortened_q;
      scale_read0_q     <= update_read0_q;
    end
  end

  // Lanes
  scaled_llr_t [LANE_COUNT-1:0] scaled_llr;

  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_lane
    acf_vnu_lane u_lane (
        .clk         (clk),
        .term_load   (svar.valid),
        .product_load(term_valid_q),
        .partial_load(product_valid_q),
        .update_load (partial_valid_q),
        .scale_load  (update_valid_q),
        .algorithm   (svar.group.algorithm),
        .tau8        (svar.group.tau8),
        .lambda8     (partial_group_q.lambda8),
        .own_sign    (svar.own_sign[lane]),
        .own_phi     (svar.own_phi[lane]),
        .line_used   (line_used),
        .svar        (svar.svar[lane]),
        .chan_llr    (chan.llr[lane]),
        .scaled_llr  (scaled_llr[lane])
    );
  end

  // New LLRs and hard decisions. Masked lanes leave as zero.
  llr_t [LANE_COUNT-1:0] llr_next;
  logic [LANE_COUNT-1:0] parity_next;
  logic [LANE_COUNT-1:0] hard_next;
  logic [LANE_COUNT-1:0] differs;
  logic [LANE_COUNT-1:0] ups;

  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_output
    logic counted;

    assign counted = scale_group_q.lane_valid[lane] && !scale_shortened_q[lane];

    always_comb begin
      if (!scale_group_q.lane_valid[lane]) begin
        llr_next[lane] = '0;
      end else if (scale_shortened_q[lane]) begin
        llr_next[lane] = LLR_MAX;
      end else begin
        llr_next[lane] = signed_llr(scaled_llr[lane]);
      end
    end

    assign parity_next[lane] = ^llr_next[lane];
    assign hard_next[lane] = counted && hard_decision(scaled_llr[lane]);
    assign differs[lane] = counted && hard_next[lane] != scale_read0_q[lane];
    assign ups[lane] = hard_next[lane] && !scale_read0_q[lane];
  end

  // Differences and up errors against read 0 over the phase
  logic [ LANE_SUM_WIDTH-1:0] group_differences;
  logic [ LANE_SUM_WIDTH-1:0] group_ups;
  logic [BIT_COUNT_WIDTH-1:0] phase_differences;
  logic [BIT_COUNT_WIDTH-1:0] phase_ups;
  logic [BIT_COUNT_WIDTH-1:0] differences_q;
  logic [BIT_COUNT_WIDTH-1:0] ups_q;

  always_comb begin
    group_differences = '0;
    group_ups = '0;
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      group_differences += LANE_SUM_WIDTH'(differs[lane]);
      group_ups += LANE_SUM_WIDTH'(ups[lane]);
    end
  end

  assign phase_differences = (scale_group_q.first ? '0 : differences_q) +
      BIT_COUNT_WIDTH'(group_differences);
  assign phase_ups = (scale_group_q.first ? '0 : ups_q) + BIT_COUNT_WIDTH'(group_ups);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      differences_q <= '0;
      ups_q         <= '0;
    end else if (scale_valid_q) begin
      differences_q <= phase_differences;
      ups_q         <= phase_ups;
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (scale_valid_q) begin
      llr.group           <= scale_group_q;
      llr.meta.job        <= scale_group_q.job;
      llr.meta.attempt    <= scale_group_q.attempt;
      llr.meta.code       <= scale_group_q.code;
      llr.meta.shortening <= scale_group_q.shortening;
      llr.llr             <= llr_next;
      llr.parity          <= parity_next;
      llr.hard            <= hard_next;
      syn_words.count     <= scale_group_q.last ? phase_differences : '0;
      syn_words.up        <= scale_group_q.last ? phase_ups : '0;
    end
  end

  // Hard decisions highest degree first, so lane 15 goes to bit 0
  for (genvar bit_index = 0; bit_index < LANE_COUNT; bit_index++) begin : g_word
    assign syn_words.data[bit_index] = llr.hard[LANE_COUNT-1-bit_index];
  end

  assign syn_words.valid = llr.valid;
  assign syn_words.raw   = syn_words.data;
  assign syn_words.first = llr.group.first;
  assign syn_words.last  = llr.group.last;
  assign syn_words.meta  = llr.meta;

  // The remainder engine is always ready, which the checker asserts. The channel LLR memory keeps
  // no parity, and its chan.parity is tied to zero.
  logic unused_inputs;
  assign unused_inputs = ^{syn_words.ready, chan.valid, chan.group, chan.meta, chan.parity};

endmodule

// Assertions of acf_vnu
module acf_vnu_chk
  import acf_pkg::*;
  import acf_phi_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Bound with the unit's own modports, which the checker only reads
    acf_svar_if.sink   svar,
    acf_chan_if.sink   chan,
    acf_llr_if.source  llr,
    acf_word_if.source syn_words
);

  localparam int unsigned VNU_LATENCY = 6;
  localparam int unsigned POSITION_WIDTH = POS_WIDTH + 1;
  localparam logic signed [LLR_WIDTH-1:0] LLR_FLOOR = -LLR_MAX;

  // Step of the next group in and out
  logic [STEP_INDEX_WIDTH-1:0] svar_step_q;
  logic [STEP_INDEX_WIDTH-1:0] llr_step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      svar_step_q <= '0;
      llr_step_q  <= '0;
    end else begin
      if (svar.valid) svar_step_q <= svar.group.last ? '0 : svar.group.step + 1'b1;
      if (llr.valid) llr_step_q <= llr.group.last ? '0 : llr.group.step + 1'b1;
    end
  end

  function automatic logic [LANE_COUNT-1:0] shortened_lanes(
      logic [POS_WIDTH-1:0] group_base, code_e code, logic [POS_WIDTH-1:0] shortening);
    logic [POSITION_WIDTH-1:0] wire_end;
    logic [    LANE_COUNT-1:0] lanes;
    wire_end = POSITION_WIDTH'(code_n(code)) - POSITION_WIDTH'(shortening);
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      lanes[lane] = POSITION_WIDTH'(group_base) + POSITION_WIDTH'(lane) >= wire_end;
    end
    return lanes;
  endfunction

  // Counted lanes: valid and on the wire
  logic [LANE_COUNT-1:0] counted;
  assign counted = llr.group.lane_valid & ~shortened_lanes(
      llr.group.group_base, llr.meta.code, llr.meta.shortening
  );

  // Difference and up counts from the outputs and the read 0 bits that came in with the group
  logic [    VNU_LATENCY-1:0][LANE_COUNT-1:0] read0_q;
  logic [     LANE_COUNT-1:0]                 read0_out;
  logic [BIT_COUNT_WIDTH-1:0]                 shadow_count;
  logic [BIT_COUNT_WIDTH-1:0]                 shadow_count_q;
  logic [BIT_COUNT_WIDTH-1:0]                 shadow_up;
  logic [BIT_COUNT_WIDTH-1:0]                 shadow_up_q;

  always_ff @(posedge clk) begin
    read0_q <= {read0_q[VNU_LATENCY-2:0], chan.read0};
  end

  assign read0_out = read0_q[VNU_LATENCY-1];

  always_comb begin
    shadow_count = llr.group.first ? '0 : shadow_count_q;
    shadow_up = llr.group.first ? '0 : shadow_up_q;
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      shadow_count += BIT_COUNT_WIDTH'(counted[lane] && llr.hard[lane] != read0_out[lane]);
      shadow_up += BIT_COUNT_WIDTH'(counted[lane] && llr.hard[lane] && !read0_out[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_count_q <= '0;
      shadow_up_q    <= '0;
    end else if (llr.valid) begin
      shadow_count_q <= shadow_count;
      shadow_up_q    <= shadow_up;
    end
  end

  function automatic logic lanes_agree(logic [LANE_COUNT-1:0][LLR_WIDTH-1:0] values,
                                       logic [LANE_COUNT-1:0] hard, logic [LANE_COUNT-1:0] data,
                                       logic [LANE_COUNT-1:0] lane_valid,
                                       logic [LANE_COUNT-1:0] shortened);
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      if (signed'(values[lane]) < LLR_FLOOR) return 1'b0;
      if (data[LANE_COUNT-1-lane] != (lane_valid[lane] && hard[lane])) return 1'b0;
      if (lane_valid[lane] && hard[lane] != values[lane][LLR_WIDTH-1]) return 1'b0;
      if (lane_valid[lane] && shortened[lane] && values[lane] != LLR_MAX) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic parity_agrees(logic [LANE_COUNT-1:0][LLR_WIDTH-1:0] values,
                                         logic [LANE_COUNT-1:0] parity);
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      if (parity[lane] != ^values[lane]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic unused_taps_zero(svar_t [LANE_COUNT-1:0][MAX_Q-1:0] values, code_e code);
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      for (int unsigned k = 0; k < MAX_Q; k++) begin
        if (k >= code_q(code) && values[lane][k] != '0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic chan_known(logic [LANE_COUNT-1:0][CHAN_LLR_WIDTH-1:0] values,
                                      logic [LANE_COUNT-1:0] read0,
                                      logic [LANE_COUNT-1:0] lane_valid);
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      if (lane_valid[lane] && $isunknown({values[lane], read0[lane]})) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Phases. Bit phases follow each other with no gap, every group of a phase with the same fields.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic same_phase(group_t group, group_t other);
    return group.context_id == other.context_id && group.job == other.job &&
        group.attempt == other.attempt && group.code == other.code &&
        group.from_channel == other.from_channel && group.shortening == other.shortening &&
        group.tau8 == other.tau8 && group.lambda8 == other.lambda8;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic scale_valid(logic [SCALE_WIDTH-1:0] factor8);
    return factor8 != '0 && factor8 <= SCALE_WIDTH'(SCALE_ONE);
  endfunction

  group_t svar_group_q;
  logic   svar_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      svar_last_q <= 1'b0;
    end else begin
      svar_last_q <= svar.valid && svar.group.last;
    end
    if (svar.valid) svar_group_q <= svar.group;
  end

  a_svar_same_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      svar.valid && !svar.group.first |-> same_phase(
      svar.group, svar_group_q
  ));

  a_svar_same_algorithm :
  assert property (@(posedge clk) disable iff (!rst_n)
      svar.valid && !svar.group.first |-> svar.group.algorithm == svar_group_q.algorithm);

  a_svar_fields :
  assert property (@(posedge clk) disable iff (!rst_n) svar.valid |-> scale_valid(
      svar.group.tau8
  ) && scale_valid(
      svar.group.lambda8
  ) && 32'(svar.group.shortening) < code_k(
      svar.group.code
  ) && !svar.group.from_channel);

  c_back_to_back_job :
  cover property (@(posedge clk) disable iff (!rst_n)
      svar.valid && svar.group.first && svar_last_q && svar.group.job != svar_group_q.job &&
      svar.group.context_id != svar_group_q.context_id);

  c_back_to_back_scale :
  cover property (@(posedge clk) disable iff (!rst_n)
      svar.valid && svar.group.first && svar_last_q && svar.group.code != svar_group_q.code &&
      svar.group.tau8 != svar_group_q.tau8 && svar.group.lambda8 != svar_group_q.lambda8);

  c_table_after_minsum :
  cover property (@(posedge clk) disable iff (!rst_n)
      svar.valid && svar.group.first && svar_last_q && svar.group.algorithm == ALGORITHM_TABLE &&
      svar_group_q.algorithm == ALGORITHM_MINSUM);

  c_minsum_after_table :
  cover property (@(posedge clk) disable iff (!rst_n)
      svar.valid && svar.group.first && svar_last_q && svar.group.algorithm == ALGORITHM_MINSUM &&
      svar_group_q.algorithm == ALGORITHM_TABLE);

  // Table mode: a term whose t = S - own_phi + F(min(|sigma|, 63)) is below 0 and held at 0.
  // Only an upset of the working state within a line phase leads here.
  function automatic logic below_clamp(svar_t line, logic [PHI_WIDTH-1:0] own_phi);
    int magnitude;
    magnitude = line.super_value < 0 ? -int'(line.super_value) : int'(line.super_value);
    if (magnitude > int'(MSG_MAG_MAX)) magnitude = int'(MSG_MAG_MAX);
    return int'(svar_phi_sum(line)) + int'(phi_forward(MSG_MAG_WIDTH'(magnitude))) < int'(own_phi);
  endfunction

  function automatic logic group_at_clamp(svar_t [LANE_COUNT-1:0][MAX_Q-1:0] values,
                                          logic [LANE_COUNT-1:0][PHI_WIDTH-1:0] own_phi,
                                          logic [LANE_COUNT-1:0] lane_valid, code_e code);
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      for (int unsigned k = 0; k < code_q(code); k++) begin
        if (lane_valid[lane] && below_clamp(values[lane][k], own_phi[lane])) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  c_table_clamp :
  cover property (@(posedge clk) disable iff (!rst_n)
      svar.valid && svar.group.algorithm == ALGORITHM_TABLE && group_at_clamp(
      svar.svar, svar.own_phi, svar.group.lane_valid, svar.group.code
  ));

  // Inputs
  a_chan_with_svar :
  assert property (@(posedge clk) disable iff (!rst_n)
    chan.valid == svar.valid && (svar.valid -> chan.group.step == svar.group.step));

  a_svar_known :
  assert property (@(posedge clk) disable iff (!rst_n) svar.valid |-> !$isunknown(
      {svar.group, svar.own_sign, svar.svar}
  ) && chan_known(
      chan.llr, chan.read0, svar.group.lane_valid
  ));

  // Min-sum never reads own_phi
  a_own_phi_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      svar.valid && svar.group.algorithm == ALGORITHM_TABLE |-> !$isunknown(
      svar.own_phi
  ));

  a_svar_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) svar.valid |-> group_in_order(
      svar.group, svar_step_q, svar.group.code
  ));

  a_unused_taps_zero :
  assert property (@(posedge clk) disable iff (!rst_n) svar.valid |-> unused_taps_zero(
      svar.svar, svar.group.code
  ));

  // Outputs a fixed time later, in the same order
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    svar.valid |-> ##VNU_LATENCY llr.valid && llr.group == $past(
      svar.group, VNU_LATENCY
  ));

  a_no_stray_group :
  assert property (@(posedge clk) disable iff (!rst_n) llr.valid |-> $past(
      svar.valid, VNU_LATENCY
  ));

  a_llr_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) llr.valid |-> group_in_order(
      llr.group, llr_step_q, llr.group.code
  ));

  a_llr_known :
  assert property (@(posedge clk) disable iff (!rst_n) llr.valid |-> !$isunknown(
      {llr.group, llr.meta, llr.llr, llr.parity, llr.hard}
  ));

  // Meta for soft staging and the remainder engine, from the group itself
  a_llr_meta :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr.valid |-> llr.meta.job == llr.group.job && llr.meta.attempt == llr.group.attempt &&
      llr.meta.code == llr.group.code && llr.meta.shortening == llr.group.shortening);

  // Even parity of every lane as it leaves, masked lanes included
  a_llr_parity :
  assert property (@(posedge clk) disable iff (!rst_n) llr.valid |-> parity_agrees(
      llr.llr, llr.parity
  ));

  // Range, shortened lanes at +63, words agree with the hard decisions, masked lanes left out
  a_lanes_agree :
  assert property (@(posedge clk) disable iff (!rst_n) llr.valid |-> lanes_agree(
      llr.llr,
      llr.hard,
      syn_words.data,
      llr.group.lane_valid,
      shortened_lanes(
          llr.group.group_base, llr.meta.code, llr.meta.shortening)
  ));

  a_words_with_llr :
  assert property (@(posedge clk) disable iff (!rst_n)
    syn_words.valid == llr.valid && (llr.valid -> syn_words.raw == syn_words.data &&
      syn_words.first == llr.group.first && syn_words.last == llr.group.last &&
      syn_words.meta == llr.meta));

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr.valid |-> syn_words.count == (llr.group.last ? shadow_count : '0));

  a_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr.valid |-> syn_words.up == (llr.group.last ? shadow_up : '0));

  a_up_within_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr.valid |-> syn_words.up <= syn_words.count);

  // The remainder engine never stalls the bit update
  a_engine_ready :
  assert property (@(posedge clk) disable iff (!rst_n) syn_words.ready);

endmodule

bind acf_vnu acf_vnu_chk u_chk (.*);

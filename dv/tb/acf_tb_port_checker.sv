// Protocol assertions on the ports of acf_top
module acf_tb_port_checker (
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

    input logic [31:0] s_axis_tdata,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic        s_axis_tlast,
    input logic [10:0] s_axis_tuser,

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

    input logic irq
);

  int   errors;
  logic after_reset;

  initial errors = 0;
  logic [52:0] cpl_payload;
  logic [17:0] cmd_payload;

  assign cpl_payload = {
    cpl_tag,
    cpl_status,
    cpl_retry,
    cpl_stage,
    cpl_iterations,
    cpl_corrected,
    cpl_up,
    cpl_slot,
    cpl_bank,
    cpl_restarts,
    7'b0
  };
  assign cmd_payload = {cmd_tag, cmd_slot, cmd_reads, cmd_op, 3'b0};

  // First cycle after a reset
  always @(posedge clk) after_reset <= !rst_n;

  // Nothing is offered or accepted while reset is asserted
  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && !cmd_ready && !s_axis_tready
                   && !m_axis_tvalid && !cpl_valid && !irq)
  else begin
    errors++;
    $error("port rule reset_quiet broken");
  end

  // No job expects a pass in the first cycle after reset, so a beat presented then is stray and
  // is dropped at once
  first_cycle_input_taken :
  assert property (@(posedge clk) rst_n && after_reset && s_axis_tvalid |-> s_axis_tready)
  else begin
    errors++;
    $error("port rule first_cycle_input_taken broken");
  end

  // APB
  apb_enable_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else begin
    errors++;
    $error("port rule apb_enable_follows_setup broken");
  end

  apb_pready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else begin
    errors++;
    $error("port rule apb_pready_only_in_access broken");
  end

  apb_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready)
  else begin
    errors++;
    $error("port rule apb_pslverr_with_pready broken");
  end

  apb_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !$past(
      penable
  ) |-> $past(
      psel
  ))
  else begin
    errors++;
    $error("port rule apb_access_after_setup broken");
  end

  apb_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready
                   |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else begin
    errors++;
    $error("port rule apb_stable_in_access broken");
  end

  // Valid/ready payloads hold until the handshake
  cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready
                   |=> cmd_valid && $stable(
      cmd_payload
  ))
  else begin
    errors++;
    $error("port rule cmd_stable broken");
  end

  input_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready
                   |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tuser
  ))
  else begin
    errors++;
    $error("port rule input_stable broken");
  end

  output_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready
                   |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else begin
    errors++;
    $error("port rule output_stable broken");
  end

  completion_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid && !cpl_ready
                   |=> cpl_valid && $stable(
      cpl_payload
  ))
  else begin
    errors++;
    $error("port rule completion_stable broken");
  end

  // Outputs are never unknown out of reset
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pready, cmd_ready, s_axis_tready, m_axis_tvalid, cpl_valid, irq}
  ))
  else begin
    errors++;
    $error("port rule outputs_known broken");
  end

  output_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tlast, m_axis_tuser}
  ))
  else begin
    errors++;
    $error("port rule output_payload_known broken");
  end

  completion_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> !$isunknown(cpl_payload))
  else begin
    errors++;
    $error("port rule completion_payload_known broken");
  end

  completion_up_within_corrected :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> cpl_up <= cpl_corrected)
  else begin
    errors++;
    $error("port rule completion_up_within_corrected broken");
  end

  // Read offsets: known in every cycle, zero in reset and in the first cycle after it
  offsets_known :
  assert property (@(posedge clk) !$isunknown(read_offset))
  else begin
    errors++;
    $error("port rule offsets_known broken");
  end

  offsets_zero_in_reset :
  assert property (@(posedge clk) !rst_n || after_reset |-> read_offset == '0)
  else begin
    errors++;
    $error("port rule offsets_zero_in_reset broken");
  end

  apb_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |-> !$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  )))
  else begin
    errors++;
    $error("port rule apb_response_known broken");
  end

endmodule

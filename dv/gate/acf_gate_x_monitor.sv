// Unknown values on the outputs of acf_top from the first cycle after reset
module acf_gate_x_monitor (
    input logic clk,
    input logic rst_n,

    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr,

    input logic cmd_valid,
    input logic cmd_ready,

    input logic s_axis_tvalid,
    input logic s_axis_tready,

    input logic [31:0] m_axis_tdata,
    input logic        m_axis_tvalid,
    input logic        m_axis_tlast,
    input logic [ 7:0] m_axis_tuser,

    input logic        cpl_valid,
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

  localparam int CONTROLS = 8;
  localparam int FIELDS = 14;
  localparam int MESSAGE_LIMIT = 20;

  string control_name[CONTROLS] = '{
      "pready",
      "pslverr",
      "cmd_ready",
      "s_axis_tready",
      "m_axis_tvalid",
      "cpl_valid",
      "irq",
      "read_offset"
  };
  string field_name[FIELDS] = '{
      "prdata",
      "m_axis_tdata",
      "m_axis_tlast",
      "m_axis_tuser",
      "cpl_tag",
      "cpl_status",
      "cpl_retry",
      "cpl_stage",
      "cpl_iterations",
      "cpl_corrected",
      "cpl_slot",
      "cpl_bank",
      "cpl_restarts",
      "cpl_up"
  };

  logic [CONTROLS-1:0] control_unknown;
  logic [FIELDS-1:0] field_unknown;
  logic [FIELDS-1:0] field_qualified;
  logic read_response;

  assign read_response = psel && penable && !pwrite && pready;

  assign control_unknown = {
    $isunknown(read_offset),
    $isunknown(irq),
    $isunknown(cpl_valid),
    $isunknown(m_axis_tvalid),
    $isunknown(s_axis_tready),
    $isunknown(cmd_ready),
    $isunknown(pslverr),
    $isunknown(pready)
  };

  assign field_unknown = {
    $isunknown(cpl_up),
    $isunknown(cpl_restarts),
    $isunknown(cpl_bank),
    $isunknown(cpl_slot),
    $isunknown(cpl_corrected),
    $isunknown(cpl_iterations),
    $isunknown(cpl_stage),
    $isunknown(cpl_retry),
    $isunknown(cpl_status),
    $isunknown(cpl_tag),
    $isunknown(m_axis_tuser),
    $isunknown(m_axis_tlast),
    $isunknown(m_axis_tdata),
    $isunknown(prdata)
  };

  // A field counts only while its valid (or the read response) is 1
  assign field_qualified = {
    {10{cpl_valid === 1'b1}}, {3{m_axis_tvalid === 1'b1}}, read_response === 1'b1
  };

  int   cycles = 0;
  int   errors = 0;
  int   quiet_cycles = 0;
  logic reset_seen = 1'b0;
  logic quiet = 1'b1;
  int   control_hits      [CONTROLS];
  int   field_idle_hits   [  FIELDS];
  int   field_first       [  FIELDS];

  initial begin
    foreach (control_hits[i]) control_hits[i] = 0;
    foreach (field_idle_hits[i]) begin
      field_idle_hits[i] = 0;
      field_first[i] = -1;
    end
  end

  // Every falling edge with reset released counts, once a rising edge has sampled it asserted
  always @(posedge clk) if (rst_n === 1'b0) reset_seen <= 1'b1;

  always @(negedge clk) begin
    if (reset_seen && rst_n === 1'b1) begin
      cycles++;
      if (quiet && (psel !== 1'b0 || cmd_valid !== 1'b0 || s_axis_tvalid !== 1'b0)) quiet = 1'b0;
      if (quiet) quiet_cycles++;
      for (int i = 0; i < CONTROLS; i++) begin
        if (control_unknown[i]) begin
          control_hits[i]++;
          errors++;
          if (errors <= MESSAGE_LIMIT)
            $error("X_CHECK %s unknown in checked cycle %0d", control_name[i], cycles);
        end
      end
      for (int i = 0; i < FIELDS; i++) begin
        if (field_unknown[i] && field_qualified[i]) begin
          errors++;
          if (errors <= MESSAGE_LIMIT)
            $error("X_CHECK %s unknown while valid in checked cycle %0d", field_name[i], cycles);
        end else if (field_unknown[i]) begin
          if (field_idle_hits[i] == 0) field_first[i] = cycles;
          field_idle_hits[i]++;
        end
      end
    end
  end

  final begin
    $display("X_CHECK cycles=%0d quiet_cycles=%0d errors=%0d", cycles, quiet_cycles, errors);
    for (int i = 0; i < CONTROLS; i++) begin
      $display("X_CHECK control %-15s unknown in %0d cycles", control_name[i], control_hits[i]);
    end
    for (int i = 0; i < FIELDS; i++) begin
      if (field_idle_hits[i] != 0) begin
        $display(
            "X_CHECK field   %-15s unknown while not valid in %0d cycles, from checked cycle %0d",
            field_name[i], field_idle_hits[i], field_first[i]);
      end else begin
        $display("X_CHECK field   %-15s known in every checked cycle", field_name[i]);
      end
    end
    $display("X_CHECK %s", errors == 0 && cycles > 0 ? "PASS" : "FAIL");
  end

endmodule

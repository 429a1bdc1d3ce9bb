// Stand-in for the rings and their controller in the acf_mem testbench: the bench sets the
// channel reads directly, and the rings stay idle
module acf_mem_rings
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    acf_phase_if.ring   line_phase,
    acf_phase_if.ring   bit_phase,
    acf_chan_if.sink    load_chan,
    acf_tap_if.ring     line_taps,
    acf_msg_if.sink     line_msg,
    acf_msg_tap_if.ring bit_taps,
    acf_llr_if.sink     vnu_llr,
    acf_inject_if.sink  inject,

    output logic                         chan_rd_en,
    output logic   [CHAN_ADDR_WIDTH-1:0] chan_rd_addr,
    output group_t                       chan_rd_group
);

  // Set by the testbench
  logic                         drive_en = 1'b0;
  logic   [CHAN_ADDR_WIDTH-1:0] drive_addr = '0;
  group_t                       drive_group = '0;

  assign chan_rd_en = drive_en;
  assign chan_rd_addr = drive_addr;
  assign chan_rd_group = drive_group;

  // Injection pulses as the rings receive them, read by the testbench
  int unsigned inject_pulses = 0;
  logic [CONTEXT_WIDTH+STORE_WIDTH+POS_WIDTH:0] inject_seen;

  always @(posedge clk) begin
    if (inject.valid) begin
      inject_pulses++;
      inject_seen <= {inject.at_once, inject.context_id, inject.store, inject.index};
    end
  end

  assign line_phase.issuing = 1'b0;
  assign line_phase.issue_next_last = 1'b0;
  assign line_phase.issue_last = 1'b0;
  assign line_phase.done = 1'b0;
  assign line_phase.done_context = '0;
  assign bit_phase.issuing = 1'b0;
  assign bit_phase.issue_next_last = 1'b0;
  assign bit_phase.issue_last = 1'b0;
  assign bit_phase.done = 1'b0;
  assign bit_phase.done_context = '0;
  assign line_taps.valid = 1'b0;
  assign line_taps.group = '0;
  assign line_taps.taps = '0;
  assign line_taps.parity = '0;
  assign bit_taps.valid = 1'b0;
  assign bit_taps.group = '0;
  assign bit_taps.taps = '0;
  assign bit_taps.parity = '0;

endmodule

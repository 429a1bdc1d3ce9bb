// Ring controller of the iterative path. On a slot start it issues the groups of the line and bit
// phases side by side, one per cycle from the cycle after the start, and reads the channel LLR word
// of every bit group. It counts the groups that come back and pulses done the cycle after the last.
module acf_mem_ring_ctl
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    acf_phase_if.ring phase,

    input logic line_return,
    input logic bit_return,

    output logic   line_issue,
    output group_t line_group,
    output logic   bit_issue,
    output group_t bit_group,

    output logic                         chan_rd_en,
    output logic   [CHAN_ADDR_WIDTH-1:0] chan_rd_addr,
    output group_t                       chan_rd_group
);

  // Group issue
  acf_mem_ring_issue u_line_issue (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (phase.start),
      .active    (phase.line_active),
      .context_id(phase.line_context),
      .job       (phase.line_job),
      .attempt   (phase.line_attempt),
      .code      (phase.line_code),
      .issue     (line_issue),
      .group     (line_group)
  );

  acf_mem_ring_issue u_bit_issue (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (phase.start),
      .active    (phase.bit_active),
      .context_id(phase.bit_context),
      .job       (phase.bit_job),
      .attempt   (phase.bit_attempt),
      .code      (phase.bit_code),
      .issue     (bit_issue),
      .group     (bit_group)
  );

  // Channel LLR read
  assign chan_rd_en    = bit_issue;
  assign chan_rd_addr  = {phase.bit_job, bit_group.step};
  assign chan_rd_group = bit_group;

  // Returning groups
  logic                        slot_open_q;
  logic                        done_q;
  logic [STEP_COUNT_WIDTH-1:0] line_left_q;
  logic [STEP_COUNT_WIDTH-1:0] bit_left_q;
  logic                        all_back;

  assign all_back = line_left_q == STEP_COUNT_WIDTH'(line_return) &&
      bit_left_q == STEP_COUNT_WIDTH'(bit_return);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_open_q <= 1'b0;
      done_q      <= 1'b0;
      line_left_q <= '0;
      bit_left_q  <= '0;
    end else begin
      done_q <= slot_open_q && all_back;
      if (phase.start) begin
        slot_open_q <= 1'b1;
        line_left_q <= phase.line_active ? code_steps(phase.line_code) : '0;
        bit_left_q  <= phase.bit_active ? code_steps(phase.bit_code) : '0;
      end else begin
        if (all_back) begin
          slot_open_q <= 1'b0;
        end
        line_left_q <= line_left_q - STEP_COUNT_WIDTH'(line_return);
        bit_left_q  <= bit_left_q - STEP_COUNT_WIDTH'(bit_return);
      end
    end
  end

  assign phase.done = done_q;

  logic unused_phase;
  assign unused_phase = ^{phase.line_tau8, phase.bit_shortening, phase.bit_tau8, phase.bit_lambda8};

endmodule

// Command admission and tag liveness
//
// Every accepted command takes a place in the pending queue. We check it against the reserved
// codes and the live tag vector in the handshake cycle, and a command that passes binds the
// current admission bank of its slot and owns its tag from the next cycle until its completion
// handshake.
module acf_jobq_admit
  import acf_pkg::*;
  import acf_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Command port
    input  logic                   cmd_valid,
    output logic                   cmd_ready,
    input  logic [  TAG_WIDTH-1:0] cmd_tag,
    input  logic [ SLOT_WIDTH-1:0] cmd_slot,
    input  logic [READS_WIDTH-1:0] cmd_reads,
    input  logic [   OP_WIDTH-1:0] cmd_op,

    // Register file
    input  logic [SLOT_COUNT-1:0] admission_bank,
    input  logic [SLOT_COUNT-1:0] slot_hold,
    output logic                  admit_valid,
    output logic [SLOT_WIDTH-1:0] admit_slot,

    // Accepted offset writes of the slots, from the output unit
    input logic [SLOT_COUNT-1:0] slot_mark,

    // Completion handshakes of tag owners
    input logic [PATH_COUNT-1:0]                tag_free_valid,
    input logic [PATH_COUNT-1:0][TAG_WIDTH-1:0] tag_free,

    // Pending queue
    input  logic     pending_full,
    output logic     push_valid,
    output pending_t push_entry,

    output logic [TAG_COUNT-1:0] tag_live
);

  logic op_reserved;
  logic reads_bad;
  logic encode_reads_bad;
  logic invalid;

  // Admission checks
  assign op_reserved = (cmd_op != OP_DECODE) && (cmd_op != OP_ENCODE);
  assign reads_bad = (cmd_reads != READS_ONE) && (cmd_reads != READS_THREE);
  assign encode_reads_bad = (cmd_op == OP_ENCODE) && (cmd_reads != READS_ONE);
  assign invalid = op_reserved || reads_bad || encode_reads_bad || tag_live[cmd_tag];

  // Handshake
  assign cmd_ready = rst_n && !pending_full && !slot_hold[cmd_slot];
  assign push_valid = cmd_valid && cmd_ready;
  assign admit_valid = push_valid && !invalid;
  assign admit_slot = cmd_slot;

  always_comb begin
    push_entry.invalid = invalid;
    push_entry.encode = (cmd_op == OP_ENCODE);
    push_entry.three_reads = (cmd_reads == READS_THREE);
    push_entry.tag = cmd_tag;
    push_entry.slot = cmd_slot;
    push_entry.bank = admission_bank[cmd_slot];
    push_entry.stale = slot_mark[cmd_slot];
  end

  // Live tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_live <= '0;
    end else begin
      for (int unsigned path = 0; path < PATH_COUNT; path++) begin
        if (tag_free_valid[path]) begin
          tag_live[tag_free[path]] <= 1'b0;
        end
      end
      if (admit_valid) begin
        tag_live[cmd_tag] <= 1'b1;
      end
    end
  end

endmodule

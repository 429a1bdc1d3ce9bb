// Commit and drain control of the profile slots. Each slot admits jobs into its admission bank and
// counts the live jobs of both banks. A commit flips the admission bank once the other bank has no
// live job, and the same flip has the profile store copy the staging profile into that bank. Until
// then the commit stays pending and holds the slot's commands.
module acf_regs_commit
  import acf_pkg::*;
  import acf_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Admission and release of bound jobs
    input logic                  admit_valid,
    input logic [SLOT_WIDTH-1:0] admit_slot,
    input logic                  release_valid,
    input logic [SLOT_WIDTH-1:0] release_slot,
    input logic                  release_bank,

    // Accepted COMMIT write
    input logic                  commit_valid,
    input logic [SLOT_WIDTH-1:0] commit_slot,

    output logic         [SLOT_COUNT-1:0] admission_bank,
    output logic         [SLOT_COUNT-1:0] commit_pending,
    output logic         [SLOT_COUNT-1:0] flip,
    output live_counts_t                  live
);

  logic         [SLOT_COUNT-1:0]                 commit_request;
  logic         [SLOT_COUNT-1:0]                 other_drained;
  logic         [SLOT_COUNT-1:0][BANK_COUNT-1:0] increment;
  logic         [SLOT_COUNT-1:0][BANK_COUNT-1:0] decrement;
  logic         [SLOT_COUNT-1:0][BANK_COUNT-1:0] admitted;
  live_counts_t                                  count;
  logic         [SLOT_COUNT-1:0][BANK_COUNT-1:0] released;

  // Flip decision. The drain check reads live with the registered admission added and the
  // registered release taken off, because a job admitted in the cycle of a flip sits in the bank
  // just left and must hold off the next commit.
  always_comb begin
    for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
      commit_request[slot] = commit_valid && commit_slot == SLOT_WIDTH'(slot);
      other_drained[slot]  = live[slot][!admission_bank[slot]] == '0;
      flip[slot]           = other_drained[slot] && (commit_pending[slot] || commit_request[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admission_bank <= '0;
      commit_pending <= '0;
    end else begin
      admission_bank <= admission_bank ^ flip;
      commit_pending <= (commit_pending | commit_request) & ~flip;
    end
  end

  // Live counters
  always_comb begin
    for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
      for (int unsigned bank = 0; bank < BANK_COUNT; bank++) begin
        increment[slot][bank] = admit_valid && admit_slot == SLOT_WIDTH'(slot) &&
            admission_bank[slot] == bank[0];
        decrement[slot][bank] = release_valid && release_slot == SLOT_WIDTH'(slot) &&
            release_bank == bank[0];
      end
    end
  end

  // An admission is decided late in its cycle, behind the tag lookup on the command pins, and a
  // release comes late too, from the completion handshake through job tracking. We register both
  // and count them one cycle later. The live output adds the admission back and takes the release
  // off, which keeps the LIVE read and the drain check exactly as if both had been counted at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admitted <= '0;
      released <= '0;
    end else begin
      admitted <= increment;
      released <= decrement;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
        for (int unsigned bank = 0; bank < BANK_COUNT; bank++) begin
          if (admitted[slot][bank] && !released[slot][bank]) begin
            count[slot][bank] <= count[slot][bank] + 1'b1;
          end else if (released[slot][bank] && !admitted[slot][bank]) begin
            count[slot][bank] <= count[slot][bank] - 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
      for (int unsigned bank = 0; bank < BANK_COUNT; bank++) begin
        live[slot][bank] = count[slot][bank] + LIVE_COUNT_WIDTH'(admitted[slot][bank]) -
            LIVE_COUNT_WIDTH'(released[slot][bank]);
      end
    end
  end

endmodule

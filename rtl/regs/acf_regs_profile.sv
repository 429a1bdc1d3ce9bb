// Profile store: a staging profile and two banks per slot, every word kept with its even parity
// bit. Software writes staging words, and a commit copies a slot's staging profile, parity bits
// and all, into one of its banks. Parity injection flips a stored parity bit and leaves the data
// alone. The dispatch read port answers in the next cycle with a bank's words and parity check.
module acf_regs_profile
  import acf_pkg::*;
  import acf_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Staging writes
    input logic                          staging_write,
    input logic [        SLOT_WIDTH-1:0] write_slot,
    input logic [PROFILE_WORD_WIDTH-1:0] write_word,
    input logic [        WORD_WIDTH-1:0] write_data,

    // Parity injection
    input logic                                    inject_valid,
    input logic           [        SLOT_WIDTH-1:0] inject_slot,
    input profile_store_e                          inject_store,
    input logic           [PROFILE_WORD_WIDTH-1:0] inject_word,

    // Commit copies, into the bank named per slot
    input logic [SLOT_COUNT-1:0] copy_valid,
    input logic [SLOT_COUNT-1:0] copy_bank,

    // Stored contents
    output staging_store_t staging,
    output bank_store_t banks,

    // Dispatch read port
    input  logic                                     req_valid,
    input  logic [   SLOT_WIDTH-1:0]                 req_slot,
    input  logic                                     req_bank,
    output logic                                     rsp_valid,
    output logic [PROFILE_WORDS-1:0][WORD_WIDTH-1:0] rsp_words,
    output logic                                     rsp_parity_ok
);

  localparam stored_profile_t RESET_PROFILE = reset_profile();

  staging_store_t  staging_next;
  bank_store_t     banks_next;
  stored_profile_t requested;

  // Next contents
  always_comb begin
    staging_next = staging;
    banks_next   = banks;
    for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
      for (int unsigned word = 0; word < PROFILE_WORDS; word++) begin
        if (staging_write && write_slot == SLOT_WIDTH'(slot) &&
            write_word == PROFILE_WORD_WIDTH'(word)) begin
          staging_next[slot][word] = stored_word(write_data);
        end
        if (inject_valid && inject_slot == SLOT_WIDTH'(slot) && inject_store == STORE_STAGING &&
            inject_word == PROFILE_WORD_WIDTH'(word)) begin
          staging_next[slot][word].parity = !staging[slot][word].parity;
        end

        // The copy takes the staging word as it stands in this cycle. An injection into the
        // target bank in the same cycle lands on top of the copied word.
        for (int unsigned bank = 0; bank < BANK_COUNT; bank++) begin
          if (copy_valid[slot] && copy_bank[slot] == bank[0]) begin
            banks_next[slot][bank][word] = staging[slot][word];
          end
          if (inject_valid && inject_slot == SLOT_WIDTH'(slot) &&
              inject_store == (bank == 0 ? STORE_BANK0 : STORE_BANK1) &&
              inject_word == PROFILE_WORD_WIDTH'(word)) begin
            banks_next[slot][bank][word].parity = !banks_next[slot][bank][word].parity;
          end
        end
      end
    end
  end

  // Reset loads the reset profile with correct parity everywhere
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
        staging[slot] <= RESET_PROFILE;
        for (int unsigned bank = 0; bank < BANK_COUNT; bank++) begin
          banks[slot][bank] <= RESET_PROFILE;
        end
      end
    end else begin
      staging <= staging_next;
      banks   <= banks_next;
    end
  end

  // Dispatch read port
  assign requested = banks[req_slot][req_bank];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid     <= 1'b0;
      rsp_parity_ok <= 1'b0;
    end else begin
      rsp_valid     <= req_valid;
      rsp_parity_ok <= stored_profile_ok(requested);
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid) begin
      for (int unsigned word = 0; word < PROFILE_WORDS; word++) begin
        rsp_words[word] <= requested[word].data;
      end
    end
  end

endmodule

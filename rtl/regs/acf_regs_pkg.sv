// Register file types
package acf_regs_pkg;
  import acf_pkg::*;

  // Profile word as stored, with its even parity bit
  typedef struct packed {
    logic                  parity;
    logic [WORD_WIDTH-1:0] data;
  } stored_word_t;

  typedef stored_word_t [PROFILE_WORDS-1:0] stored_profile_t;
  typedef stored_profile_t [SLOT_COUNT-1:0] staging_store_t;
  typedef stored_profile_t [SLOT_COUNT-1:0][BANK_COUNT-1:0] bank_store_t;

  // Live jobs per slot and bank
  typedef logic [SLOT_COUNT-1:0][BANK_COUNT-1:0][LIVE_COUNT_WIDTH-1:0] live_counts_t;

  // Store field of PARITY_INJECT
  typedef enum logic [1:0] {
    STORE_BANK0   = 2'd0,
    STORE_BANK1   = 2'd1,
    STORE_STAGING = 2'd2,
    STORE_NONE    = 2'd3
  } profile_store_e;

  function automatic stored_word_t stored_word(logic [WORD_WIDTH-1:0] data);
    stored_word_t word;
    word.data   = data;
    word.parity = ^data;
    return word;
  endfunction

  function automatic logic stored_word_ok(stored_word_t word);
    return ^word == 1'b0;
  endfunction

  function automatic logic stored_profile_ok(stored_profile_t profile);
    logic ok;
    ok = 1'b1;
    for (int unsigned word = 0; word < PROFILE_WORDS; word++) begin
      ok = ok && stored_word_ok(profile[word]);
    end
    return ok;
  endfunction

  function automatic stored_profile_t reset_profile();
    stored_profile_t profile;
    profile[0] = stored_word(PROFILE_RESET_CFG);
    profile[1] = stored_word(PROFILE_RESET_MAP1);
    profile[2] = stored_word(PROFILE_RESET_MAP3_LO);
    profile[3] = stored_word(PROFILE_RESET_MAP3_HI);
    return profile;
  endfunction

endpackage

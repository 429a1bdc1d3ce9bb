// Profile read port: response one cycle after the request
interface acf_profile_if;
  import acf_pkg::*;

  logic                                     req_valid;
  logic [   SLOT_WIDTH-1:0]                 req_slot;
  logic                                     req_bank;
  logic                                     rsp_valid;
  logic [PROFILE_WORDS-1:0][WORD_WIDTH-1:0] rsp_words;
  logic                                     rsp_parity_ok;

  modport jobq(
      output req_valid,
      output req_slot,
      output req_bank,
      input rsp_valid,
      input rsp_words,
      input rsp_parity_ok
  );

  modport regs(
      input req_valid,
      input req_slot,
      input req_bank,
      output rsp_valid,
      output rsp_words,
      output rsp_parity_ok
  );
endinterface

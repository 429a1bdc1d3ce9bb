// Hamming code of the tracker's stored offsets
package acf_out_track_pkg;
  import acf_pkg::*;

  localparam int unsigned OFFSET_CHECK_WIDTH = 4;
  localparam int unsigned OFFSET_CODE_WIDTH = READ_OFFSET_WIDTH + OFFSET_CHECK_WIDTH;

  typedef logic [OFFSET_CHECK_WIDTH-1:0] offset_check_t;
  typedef logic [OFFSET_CODE_WIDTH-1:0] offset_code_t;

  // Syndrome of a flip of each data bit. Every column has two or more ones, so a flipped check bit,
  // whose syndrome has a single one, is never taken for a data bit.
  localparam offset_check_t [READ_OFFSET_WIDTH-1:0] OFFSET_COLUMNS = {
    4'b1100, 4'b1011, 4'b1010, 4'b1001, 4'b0111, 4'b0110, 4'b0101, 4'b0011
  };

  function automatic offset_check_t offset_check(offset_t data);
    offset_check_t check;
    check = '0;
    for (int unsigned i = 0; i < READ_OFFSET_WIDTH; i++) begin
      if (data[i]) check ^= OFFSET_COLUMNS[i];
    end
    return check;
  endfunction

  // Data in the low bits, check bits above them
  function automatic offset_code_t offset_encode(offset_t data);
    return {offset_check(data), data};
  endfunction

  function automatic offset_t offset_decode(offset_code_t code);
    offset_t       data;
    offset_check_t syndrome;
    data = offset_t'(code[READ_OFFSET_WIDTH-1:0]);
    syndrome = offset_check(data) ^ code[OFFSET_CODE_WIDTH-1:READ_OFFSET_WIDTH];
    for (int unsigned i = 0; i < READ_OFFSET_WIDTH; i++) begin
      if (syndrome == OFFSET_COLUMNS[i]) data[i] = ~data[i];
    end
    return data;
  endfunction
endpackage

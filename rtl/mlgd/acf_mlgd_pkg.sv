// Sizes and tap arithmetic of the majority-logic decoder
package acf_mlgd_pkg;
  import acf_pkg::*;
  import acf_code_tables_pkg::*;

  localparam int unsigned LANES = WORD_WIDTH;
  localparam int unsigned VOTE_WIDTH = $clog2(MAX_Q + 1);
  localparam int unsigned WEIGHT_WIDTH = $clog2(MAX_Q);
  localparam int unsigned FLIP_WIDTH = $clog2(LANES + 1);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1);

  // Point k of the base line, k below q
  function automatic int unsigned base_point(code_e code, logic [$clog2(MAX_Q)-1:0] index);
    case (code)
      CODE_63_45:   return BASE_LINE_63[index[2:0]];
      CODE_255_191: return BASE_LINE_255[index[3:0]];
      default:      return BASE_LINE_1023[index];
    endcase
  endfunction

  // value mod n for a position offset that may be negative
  function automatic int unsigned wrap(code_e code, int value);
    int n;
    n = int'(code_n(code));
    return unsigned'(((value % n) + n) % n);
  endfunction

  // Lines (and output words) are handled LANES at a time, and every n + 1 is a multiple of LANES
  function automatic int unsigned code_groups(code_e code);
    return (code_n(code) + 1) / LANES;
  endfunction

  // Slot of the bundle counter ring that holds bundle (line mod (q + 1)) once step 1 is done
  function automatic int unsigned final_slot(code_e code, int unsigned line);
    int unsigned bundles;
    bundles = code_bundles(code);
    return (line + bundles - 1) % bundles;
  endfunction
endpackage

// Slot arithmetic of the working-state rings
package acf_mem_rings_pkg;
  import acf_pkg::*;
  import acf_code_tables_pkg::*;

  // Point k of the base line, k below q
  function automatic int unsigned base_point(code_e code, int unsigned index);
    case (code)
      CODE_63_45:   return BASE_LINE_63[index%code_q(CODE_63_45)];
      CODE_255_191: return BASE_LINE_255[index%code_q(CODE_255_191)];
      default:      return BASE_LINE_1023[index%code_q(CODE_1023_813)];
    endcase
  endfunction

  // Slot number modulo n for an offset that may be negative
  function automatic int unsigned wrap(code_e code, int value);
    int n;
    n = int'(code_n(code));
    return unsigned'(((value % n) + n) % n);
  endfunction
endpackage

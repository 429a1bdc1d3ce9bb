// Tracking bound from the register file to the output unit's tracker. A bound write is seen in
// its access cycle, so the offsets are clamped at the same edge as the bound register changes.
interface acf_track_if;
  import acf_pkg::*;

  logic [BOUND_WIDTH-1:0] bound;
  logic                   bound_write;
  logic [BOUND_WIDTH-1:0] bound_value;

  modport regs(output bound, output bound_write, output bound_value);
  modport out(input bound, input bound_write, input bound_value);
endinterface

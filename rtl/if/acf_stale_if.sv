// Accepted offset writes of the slots, from the output unit to job tracking. A slot's bit is high
// in the first access cycle of the write, and it marks every live job of that slot stale.
interface acf_stale_if;
  import acf_pkg::*;

  logic [SLOT_COUNT-1:0] mark;

  modport out(output mark);
  modport jobq(input mark);
endinterface

// Offset-write bits of the slots, from the output unit's tracker to admission. Each job latches
// its slot's bit when its command is accepted.
interface acf_stamp_if;
  import acf_pkg::*;

  logic [SLOT_COUNT-1:0] stamp;

  modport out(output stamp);
  modport jobq(input stamp);
endinterface

// Finished jobs of one path, in that path's completion order
interface acf_done_if;
  import acf_pkg::*;

  logic  valid;
  logic  ready;
  done_t rec;

  // Completion handshake, with the record as it left
  logic  complete_valid;
  done_t complete_rec;

  modport jobq(output valid, input ready, output rec, input complete_valid, input complete_rec);

  modport out(input valid, output ready, input rec, output complete_valid, output complete_rec);
endinterface

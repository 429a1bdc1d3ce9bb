// Bank binding between job tracking and the register file
interface acf_admit_if;
  import acf_pkg::*;

  // Admission of a bound job and release at its completion handshake
  logic                         admit_valid;
  logic [       SLOT_WIDTH-1:0] admit_slot;
  logic                         release_valid;
  logic [       SLOT_WIDTH-1:0] release_slot;
  logic                         release_bank;

  // Queue occupancy for the status register
  logic [PENDING_INDEX_WIDTH:0] pending_count;
  logic [    JOB_INDEX_WIDTH:0] flight_count;

  // Per-slot admission bank and commit hold
  logic [       SLOT_COUNT-1:0] admission_bank;
  logic [       SLOT_COUNT-1:0] slot_hold;

  // Restarts allowed per job, latched at dispatch
  logic [    RESTART_WIDTH-1:0] restart_limit;

  // Contexts that a first line phase may bind
  logic [   CONTEXTS_WIDTH-1:0] contexts;

  modport jobq(
      output admit_valid,
      output admit_slot,
      output release_valid,
      output release_slot,
      output release_bank,
      output pending_count,
      output flight_count,
      input admission_bank,
      input slot_hold,
      input restart_limit,
      input contexts
  );

  modport regs(
      input admit_valid,
      input admit_slot,
      input release_valid,
      input release_slot,
      input release_bank,
      input pending_count,
      input flight_count,
      output admission_bank,
      output slot_hold,
      output restart_limit,
      output contexts
  );
endinterface

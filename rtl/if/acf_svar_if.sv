// Super-variable values and line messages of one group of 16 bits, q lines per bit. own_sign and
// own_phi come from the message of the bit's own line (tap 0).
interface acf_svar_if;
  import acf_pkg::*;

  logic                                            valid;
  group_t                                          group;
  logic   [LANE_COUNT-1:0]                         own_sign;
  logic   [LANE_COUNT-1:0][PHI_WIDTH-1:0]          own_phi;
  svar_t  [LANE_COUNT-1:0][    MAX_Q-1:0]          svar;

  modport source(output valid, output group, output own_sign, output own_phi, output svar);
  modport sink(input valid, input group, input own_sign, input own_phi, input svar);
endinterface

// Super-variable values and line messages of one group of 16 bits, q lines per bit
interface acf_svar_if;
  import acf_pkg::*;

  logic                               valid;
  group_t                             group;
  logic   [LANE_COUNT-1:0]            own_sign;
  svar_t  [LANE_COUNT-1:0][MAX_Q-1:0] svar;

  modport source(output valid, output group, output own_sign, output svar);
  modport sink(input valid, input group, input own_sign, input svar);
endinterface

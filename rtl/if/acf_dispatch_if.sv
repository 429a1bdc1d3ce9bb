// Dispatch offers and the jobs still pending, from job tracking to the ingress
interface acf_dispatch_if;
  import acf_pkg::*;

  logic                                         valid;
  logic                                         ready;
  logic   [JOB_INDEX_WIDTH-1:0]                 job;
  logic   [      TAG_WIDTH-1:0]                 tag;
  logic   [     PASS_WIDTH-1:0]                 pass_count;
  op_e                                          op;
  route_e                                       route;
  code_e                                        code;
  logic   [      POS_WIDTH-1:0]                 shortening;

  // Bound jobs in the pending queue, one entry per queue slot in no particular order
  logic   [  PENDING_DEPTH-1:0]                 waiting_valid;
  logic   [  PENDING_DEPTH-1:0][ TAG_WIDTH-1:0] waiting_tag;
  logic   [  PENDING_DEPTH-1:0][PASS_WIDTH-1:0] waiting_last_pass;

  modport jobq(
      output valid,
      input ready,
      output job,
      output tag,
      output pass_count,
      output op,
      output route,
      output code,
      output shortening,
      output waiting_valid,
      output waiting_tag,
      output waiting_last_pass
  );

  modport ingress(
      input valid,
      output ready,
      input job,
      input tag,
      input pass_count,
      input op,
      input route,
      input code,
      input shortening,
      input waiting_valid,
      input waiting_tag,
      input waiting_last_pass
  );
endinterface

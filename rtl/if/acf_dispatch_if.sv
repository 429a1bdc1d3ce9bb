// Dispatched jobs in dispatch order, from job tracking to the ingress
interface acf_dispatch_if;
  import acf_pkg::*;

  logic                         valid;
  logic                         ready;
  logic   [JOB_INDEX_WIDTH-1:0] job;
  logic   [      TAG_WIDTH-1:0] tag;
  logic   [     PASS_WIDTH-1:0] pass_count;
  op_e                          op;
  route_e                       route;
  code_e                        code;
  logic   [      POS_WIDTH-1:0] shortening;

  // Next admitted job that has not been dispatched yet
  logic                         upcoming_valid;
  logic   [      TAG_WIDTH-1:0] upcoming_tag;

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
      output upcoming_valid,
      output upcoming_tag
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
      input upcoming_valid,
      input upcoming_tag
  );
endinterface

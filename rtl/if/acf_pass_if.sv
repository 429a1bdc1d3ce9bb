// Pass close events and dropped beats, from the ingress
interface acf_pass_if;
  import acf_pkg::*;

  logic                       close_valid;
  logic [JOB_INDEX_WIDTH-1:0] close_job;
  logic [     PASS_WIDTH-1:0] close_pass;
  logic                       close_last;
  logic                       close_framing_error;
  logic                       drop;

  modport ingress(
      output close_valid,
      output close_job,
      output close_pass,
      output close_last,
      output close_framing_error,
      output drop
  );

  modport jobq(
      input close_valid,
      input close_job,
      input close_pass,
      input close_last,
      input close_framing_error,
      input drop
  );

  modport monitor(input drop);
endinterface

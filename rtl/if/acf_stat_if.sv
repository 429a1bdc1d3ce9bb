// Register accesses forwarded to the output unit, and events for its interrupt status
interface acf_stat_if;
  import acf_pkg::*;

  logic                      req;
  logic                      write;
  logic [APB_ADDR_WIDTH-1:0] addr;
  logic [    WORD_WIDTH-1:0] wdata;
  logic [    STRB_WIDTH-1:0] strb;
  logic [    WORD_WIDTH-1:0] rdata;
  logic                      error;
  logic                      event_commit;
  logic                      event_drop;

  modport regs(
      output req,
      output write,
      output addr,
      output wdata,
      output strb,
      input rdata,
      input error,
      output event_commit,
      output event_drop
  );

  modport out(
      input req,
      input write,
      input addr,
      input wdata,
      input strb,
      output rdata,
      output error,
      input event_commit,
      input event_drop
  );
endinterface

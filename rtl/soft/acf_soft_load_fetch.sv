// Prefetch of one read buffer bank for the soft loader. Requests run ahead of the consumer by up
// to FETCH_DEPTH words, and words in flight count against the FIFO space, so the FIFO never
// overflows and a bank that is granted every other cycle still gives one word every two cycles.
module acf_soft_load_fetch
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       start,
    input logic                       enable,
    input logic [JOB_INDEX_WIDTH-1:0] job,
    input logic [ WORD_INDEX_WIDTH:0] words,

    acf_sram_rd_if.reader rd,

    input  logic                  pop,
    output logic                  word_valid,
    output logic [WORD_WIDTH-1:0] word_data
);

  localparam int unsigned FETCH_DEPTH = 4;
  localparam int unsigned FETCH_INDEX_WIDTH = $clog2(FETCH_DEPTH);
  localparam int unsigned FETCH_COUNT_WIDTH = FETCH_INDEX_WIDTH + 1;

  logic [   WORD_INDEX_WIDTH:0]                 issued;
  logic [FETCH_COUNT_WIDTH-1:0]                 owed;
  logic                                         granted;

  logic [      FETCH_DEPTH-1:0][WORD_WIDTH-1:0] fifo;
  logic [FETCH_INDEX_WIDTH-1:0]                 head;
  logic [FETCH_INDEX_WIDTH-1:0]                 tail;
  logic [FETCH_COUNT_WIDTH-1:0]                 count;

  // Requests
  assign rd.req  = rst_n && enable && issued != words && owed != FETCH_COUNT_WIDTH'(FETCH_DEPTH);
  assign rd.addr = {job, issued[WORD_INDEX_WIDTH-1:0]};
  assign granted = rd.req && rd.gnt;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      issued <= '0;
    end else if (granted) begin
      issued <= issued + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      owed <= owed + FETCH_COUNT_WIDTH'(granted) - FETCH_COUNT_WIDTH'(pop);
    end
  end

  // Returned words
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (rd.rvalid) tail <= tail + 1'b1;
      if (pop) head <= head + 1'b1;
      count <= count + FETCH_COUNT_WIDTH'(rd.rvalid) - FETCH_COUNT_WIDTH'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (rd.rvalid) fifo[tail] <= rd.rdata;
  end

  assign word_valid = count != '0;
  assign word_data  = fifo[head];

endmodule

// Small FIFO for the environment models of the formal harnesses. The head is ready MIN_AGE cycles
// after its push at the earliest.
module acf_formal_fifo #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned MIN_AGE = 0,
    parameter int unsigned INDEX_WIDTH = $clog2(DEPTH),
    parameter int unsigned AGE_WIDTH = $clog2(MIN_AGE + 1) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,

    output logic                 empty,
    output logic                 full,
    output logic [    WIDTH-1:0] head,
    output logic [INDEX_WIDTH:0] count,
    output logic                 ready
);

  logic [DEPTH-1:0][WIDTH-1:0] entries;
  logic [INDEX_WIDTH-1:0] read_index;
  logic [INDEX_WIDTH-1:0] write_index;

  assign empty = count == '0;
  assign full  = count == (INDEX_WIDTH + 1)'(DEPTH);
  assign head  = entries[read_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_index <= '0;
      write_index <= '0;
      count <= '0;
    end else begin
      if (push) begin
        write_index <= write_index + 1'b1;
      end
      if (pop) begin
        read_index <= read_index + 1'b1;
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_index] <= push_data;
    end
  end

  // Age of each entry, saturating at MIN_AGE
  logic [DEPTH-1:0][AGE_WIDTH-1:0] age;

  if (MIN_AGE == 0) begin : g_no_age
    assign ready = !empty;
  end else begin : g_age
    assign ready = !empty && age[read_index] == AGE_WIDTH'(MIN_AGE);

    always_ff @(posedge clk) begin
      for (int unsigned index = 0; index < DEPTH; index++) begin
        if (push && write_index == INDEX_WIDTH'(index)) begin
          age[index] <= AGE_WIDTH'(1);
        end else if (age[index] < AGE_WIDTH'(MIN_AGE)) begin
          age[index] <= age[index] + 1'b1;
        end
      end
    end

    logic ages_kept;

    always_comb begin
      ages_kept = 1'b1;
      for (int unsigned index = 0; index < DEPTH; index++) begin
        if (INDEX_WIDTH'(index - read_index) < count) begin
          ages_kept = ages_kept && age[index] <= AGE_WIDTH'(MIN_AGE) && age[index] != '0;
        end
      end
    end

    a_fifo_age :
    assert property (@(posedge clk) !rst_n || ages_kept);
  end

  a_fifo_shape :
  assert property (@(posedge clk) !rst_n || (count <= (INDEX_WIDTH + 1)'(DEPTH) &&
      write_index == read_index + count[INDEX_WIDTH-1:0]));

endmodule

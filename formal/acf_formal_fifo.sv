// Small FIFO for the environment models of the formal harnesses
module acf_formal_fifo #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned INDEX_WIDTH = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,

    output logic                 empty,
    output logic                 full,
    output logic [    WIDTH-1:0] head,
    output logic [INDEX_WIDTH:0] count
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

  a_fifo_shape :
  assert property (@(posedge clk) !rst_n || (count <= (INDEX_WIDTH + 1)'(DEPTH) &&
      write_index == read_index + count[INDEX_WIDTH-1:0]));

endmodule

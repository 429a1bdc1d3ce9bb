// Two-entry stream register with registered outputs and a registered ready
module acf_soft_skid #(
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    input logic rst_n,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_payload,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_payload
);

  logic             skid_valid;
  logic [WIDTH-1:0] skid_payload;
  logic             out_free;
  logic             push;

  // The source only sees the skid entry, so ready never depends on out_ready
  assign in_ready = !skid_valid;
  assign push     = in_valid && in_ready;
  assign out_free = out_ready || !out_valid;

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else if (out_free) begin
      out_valid  <= skid_valid || push;
      skid_valid <= 1'b0;
    end else if (push) begin
      skid_valid <= 1'b1;
    end
  end

  // Payload
  always_ff @(posedge clk) begin
    if (out_free) begin
      if (skid_valid) begin
        out_payload <= skid_payload;
      end else if (push) begin
        out_payload <= in_payload;
      end
    end else if (push) begin
      skid_payload <= in_payload;
    end
  end

endmodule

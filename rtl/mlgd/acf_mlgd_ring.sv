// Bit ring of one codeword that rotates by STEP positions per cycle modulo the code length
module acf_mlgd_ring
  import acf_pkg::*;
  import acf_mlgd_pkg::*;
#(
    parameter int STEP = LANES
) (
    input  logic              clk,
    input  code_e             code,
    input  logic              load,
    input  logic  [MAX_N-1:0] load_bits,
    input  logic              rotate,
    output logic  [MAX_N-1:0] bits
);

  localparam int unsigned SMALL_N = code_n(CODE_63_45);
  localparam int unsigned MEDIUM_N = code_n(CODE_255_191);

  logic [MAX_N-1:0] rotated;

  // Positions past a short code's length follow the longer wiring and are never read for it
  for (genvar x = 0; x < MAX_N; x++) begin : g_position
    localparam int unsigned FROM_LARGE = wrap(CODE_1023_813, x + STEP);
    if (x < SMALL_N) begin : g_three
      localparam int unsigned FROM_SMALL = wrap(CODE_63_45, x + STEP);
      localparam int unsigned FROM_MEDIUM = wrap(CODE_255_191, x + STEP);
      always_comb begin
        case (code)
          CODE_63_45:   rotated[x] = bits[FROM_SMALL];
          CODE_255_191: rotated[x] = bits[FROM_MEDIUM];
          default:      rotated[x] = bits[FROM_LARGE];
        endcase
      end
    end else if (x < MEDIUM_N) begin : g_two
      localparam int unsigned FROM_MEDIUM = wrap(CODE_255_191, x + STEP);
      assign rotated[x] = (code == CODE_255_191) ? bits[FROM_MEDIUM] : bits[FROM_LARGE];
    end else begin : g_one
      assign rotated[x] = bits[FROM_LARGE];
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      bits <= load_bits;
    end else if (rotate) begin
      bits <= rotated;
    end
  end

endmodule

// Division step by the g(X) of the word's code, STEP_WIDTH coefficients per step.
// Each code has its own XOR network and the code picks one result. The smaller codes leave the upper
// remainder bits at zero, so a zero check over the whole remainder serves all three.
module acf_div_codes
  import acf_pkg::*;
  import acf_code_tables_pkg::*;
#(
    parameter int unsigned STEP_WIDTH  = WORD_WIDTH,
    parameter bit          PREMULTIPLY = 1'b0
) (
    input  code_e                  code,
    input  logic  [MAX_PARITY-1:0] remainder,
    input  logic  [STEP_WIDTH-1:0] word,
    output logic  [MAX_PARITY-1:0] next_remainder
);

  localparam int unsigned PARITY_63 = code_parity(CODE_63_45);
  localparam int unsigned PARITY_255 = code_parity(CODE_255_191);
  localparam int unsigned PARITY_1023 = code_parity(CODE_1023_813);

  logic [  PARITY_63-1:0] next_63;
  logic [ PARITY_255-1:0] next_255;
  logic [PARITY_1023-1:0] next_1023;

  acf_div_step #(
      .PARITY     (PARITY_63),
      .GEN_POLY   (GEN_POLY_63),
      .STEP_WIDTH (STEP_WIDTH),
      .PREMULTIPLY(PREMULTIPLY)
  ) u_step_63 (
      .remainder     (remainder[PARITY_63-1:0]),
      .word          (word),
      .next_remainder(next_63)
  );

  acf_div_step #(
      .PARITY     (PARITY_255),
      .GEN_POLY   (GEN_POLY_255),
      .STEP_WIDTH (STEP_WIDTH),
      .PREMULTIPLY(PREMULTIPLY)
  ) u_step_255 (
      .remainder     (remainder[PARITY_255-1:0]),
      .word          (word),
      .next_remainder(next_255)
  );

  acf_div_step #(
      .PARITY     (PARITY_1023),
      .GEN_POLY   (GEN_POLY_1023),
      .STEP_WIDTH (STEP_WIDTH),
      .PREMULTIPLY(PREMULTIPLY)
  ) u_step_1023 (
      .remainder     (remainder[PARITY_1023-1:0]),
      .word          (word),
      .next_remainder(next_1023)
  );

  always_comb begin
    case (code)
      CODE_63_45:    next_remainder = MAX_PARITY'(next_63);
      CODE_255_191:  next_remainder = MAX_PARITY'(next_255);
      CODE_1023_813: next_remainder = next_1023;
      default:       next_remainder = '0;
    endcase
  end

endmodule

// One step of polynomial division by g(X), STEP_WIDTH coefficients per step.
// The next remainder is (remainder * X^STEP_WIDTH + word(X) * X^WORD_SHIFT) mod g(X), where word bit 0 is
// the highest-degree coefficient. Every output bit is the XOR of the input bits selected by a constant row
// that a constant function derives from GEN_POLY, so the step is one XOR tree per remainder bit.
module acf_div_step #(
    parameter int unsigned PARITY = 18,
    parameter logic [PARITY:0] GEN_POLY = {1'b1, {PARITY{1'b0}}},
    parameter int unsigned STEP_WIDTH = 32,
    parameter bit PREMULTIPLY = 1'b0
) (
    input  logic [    PARITY-1:0] remainder,
    input  logic [STEP_WIDTH-1:0] word,
    output logic [    PARITY-1:0] next_remainder
);

  localparam int unsigned WORD_SHIFT = PREMULTIPLY ? PARITY : 0;
  localparam int unsigned POWER_COUNT = PARITY + STEP_WIDTH;
  localparam int unsigned INPUT_WIDTH = STEP_WIDTH + PARITY;
  localparam int unsigned INDEX_WIDTH = $clog2(PARITY);

  // Inputs {word, remainder} that feed remainder bit bit_index, read off X^e mod g(X) for every e
  function automatic logic [INPUT_WIDTH-1:0] row(logic [INDEX_WIDTH-1:0] bit_index);
    logic [INPUT_WIDTH-1:0] selection;
    logic [PARITY-1:0] power;
    logic carry;
    selection = '0;
    power = PARITY'(1);
    for (int unsigned exponent = 0; exponent < POWER_COUNT; exponent++) begin
      if (exponent >= STEP_WIDTH) begin
        selection[exponent-STEP_WIDTH] = power[bit_index];
      end
      // Wraps past zero below WORD_SHIFT
      if (exponent - WORD_SHIFT < STEP_WIDTH) begin
        selection[PARITY+STEP_WIDTH-1-(exponent-WORD_SHIFT)] = power[bit_index];
      end
      carry = power[PARITY-1];
      power = power << 1;
      if (carry) power = power ^ GEN_POLY[PARITY-1:0];
    end
    return selection;
  endfunction

  logic [INPUT_WIDTH-1:0] step_inputs;

  assign step_inputs = {word, remainder};

  for (genvar bit_index = 0; bit_index < PARITY; bit_index++) begin : g_row
    localparam logic [INPUT_WIDTH-1:0] SELECT = row(INDEX_WIDTH'(bit_index));
    assign next_remainder[bit_index] = ^(step_inputs & SELECT);
  end

endmodule

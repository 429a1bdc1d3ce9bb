// Behavioural simulation model of the IHP SG13G2 256 x 32 two-port SRAM macro
module RM_IHPSG13_2P_256x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 7:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 7:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);

  localparam int unsigned WORDS = 256;
  localparam int unsigned ADDR_BITS = 8;
  localparam int unsigned BITS = 32;

  // Words never written read as X in a four-state simulator
  logic [BITS-1:0] memory[WORDS];

  // Functional and BIST inputs share the array
  logic a_clock;
  logic a_enable;
  logic a_write;
  logic a_read;
  logic [ADDR_BITS-1:0] a_address;
  logic [BITS-1:0] a_data;
  logic [BITS-1:0] a_mask;
  logic b_clock;
  logic b_enable;
  logic b_write;
  logic b_read;
  logic [ADDR_BITS-1:0] b_address;
  logic [BITS-1:0] b_data;
  logic [BITS-1:0] b_mask;

  assign a_clock = A_BIST_EN ? A_BIST_CLK : A_CLK;
  assign a_enable = A_BIST_EN ? A_BIST_MEN : A_MEN;
  assign a_write = a_enable && (A_BIST_EN ? A_BIST_WEN : A_WEN);
  assign a_read = a_enable && (A_BIST_EN ? A_BIST_REN : A_REN);
  assign a_address = A_BIST_EN ? A_BIST_ADDR : A_ADDR;
  assign a_data = A_BIST_EN ? A_BIST_DIN : A_DIN;
  assign a_mask = A_BIST_EN ? A_BIST_BM : A_BM;

  assign b_clock = B_BIST_EN ? B_BIST_CLK : B_CLK;
  assign b_enable = B_BIST_EN ? B_BIST_MEN : B_MEN;
  assign b_write = b_enable && (B_BIST_EN ? B_BIST_WEN : B_WEN);
  assign b_read = b_enable && (B_BIST_EN ? B_BIST_REN : B_REN);
  assign b_address = B_BIST_EN ? B_BIST_ADDR : B_ADDR;
  assign b_data = B_BIST_EN ? B_BIST_DIN : B_DIN;
  assign b_mask = B_BIST_EN ? B_BIST_BM : B_BM;

  // The macro has no collision logic between its ports. We return X for a read that meets a
  // write of the other port at the same address, and for two writes the word becomes X.
  logic a_meets_b;
  assign a_meets_b = a_enable && b_enable && (a_write || b_write) && a_address == b_address;

  // Port A
  // verilator lint_off MULTIDRIVEN
  always @(posedge a_clock) begin
    if (a_write) begin
      if (a_meets_b && b_write) memory[a_address] <= 'x;
      else memory[a_address] <= (memory[a_address] & ~a_mask) | (a_data & a_mask);
    end
    if (a_read) begin
      if (a_meets_b && !a_write) A_DOUT <= 'x;
      else if (a_write) A_DOUT <= (memory[a_address] & ~a_mask) | (a_data & a_mask);
      else A_DOUT <= memory[a_address];
    end
  end

  // Port B
  always @(posedge b_clock) begin
    if (b_write) begin
      if (a_meets_b && a_write) memory[b_address] <= 'x;
      else memory[b_address] <= (memory[b_address] & ~b_mask) | (b_data & b_mask);
    end
    if (b_read) begin
      if (a_meets_b && !b_write) B_DOUT <= 'x;
      else if (b_write) B_DOUT <= (memory[b_address] & ~b_mask) | (b_data & b_mask);
      else B_DOUT <= memory[b_address];
    end
  end
  // verilator lint_on MULTIDRIVEN

  // Usage rules of the datasheet
  a_port_collision :
  assert property (@(posedge b_clock) !a_meets_b)
  else $error("SRAM %m: both ports access address %0d in one cycle with a write", b_address);

  a_delay_tied_high :
  assert property (@(posedge a_clock) A_DLY && B_DLY)
  else $error("SRAM %m: A_DLY and B_DLY must be tied to 1");

  a_address_known :
  assert property (@(posedge a_clock) a_enable |-> !$isunknown({a_write, a_read, a_address}))
  else $error("SRAM %m: port A control or address unknown");

  b_address_known :
  assert property (@(posedge b_clock) b_enable |-> !$isunknown({b_write, b_read, b_address}))
  else $error("SRAM %m: port B control or address unknown");

endmodule

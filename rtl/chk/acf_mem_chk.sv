// Assertions for acf_mem
module acf_mem_chk
  import acf_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         read_buffer_write,
    input logic [       PASS_WIDTH-1:0] read_buffer_write_pass,
    input logic [REGION_ADDR_WIDTH-1:0] read_buffer_write_addr,
    input logic [       PASS_COUNT-1:0] read_buffer_bank_write,
    input logic [       PASS_COUNT-1:0] read_buffer_bank_read,
    input logic [       PASS_COUNT-1:0] read_buffer_bank_valid,
    input logic                         read0_read,
    input logic [REGION_ADDR_WIDTH-1:0] read0_read_addr,
    input logic                         hard_write,
    input logic [REGION_ADDR_WIDTH-1:0] hard_write_addr,
    input logic                         hard_read,
    input logic [REGION_ADDR_WIDTH-1:0] hard_read_addr,
    input logic                         hard_read_valid,
    input logic                         enc_write,
    input logic [REGION_ADDR_WIDTH-1:0] enc_write_addr,
    input logic                         enc_read,
    input logic [REGION_ADDR_WIDTH-1:0] enc_read_addr,
    input logic                         enc_read_valid
);

  // Failures seen, read by unit testbenches
  int unsigned failures = 0;

  // Read buffer write decode
  a_read_buffer_pass_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_buffer_write |-> 32'(read_buffer_write_pass) < PASS_COUNT)
  else begin
    failures++;
    $error("read buffer write names pass %0d, which has no bank", read_buffer_write_pass);
  end

  a_read_buffer_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_buffer_bank_write))
  else begin
    failures++;
    $error("read buffer write decoded to more than one bank");
  end

  a_read_buffer_idle_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_buffer_bank_read[PASS_COUNT-1:1] == '0 && read_buffer_bank_valid[PASS_COUNT-1:1] == '0)
  else begin
    failures++;
    $error("read buffer bank without a reader was read");
  end

  a_read0_read_routed :
  assert property (@(posedge clk) disable iff (!rst_n) read_buffer_bank_read[0] == read0_read)
  else begin
    failures++;
    $error("bank 0 read enable differs from the granted request");
  end

  // Known controls and addresses
  a_read_buffer_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      read_buffer_write
  ) && (!read_buffer_write || !$isunknown(
      {read_buffer_write_pass, read_buffer_write_addr}
  )))
  else begin
    failures++;
    $error("read buffer write control or address unknown");
  end

  a_hard_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      hard_write
  ) && (!hard_write || !$isunknown(
      hard_write_addr
  )))
  else begin
    failures++;
    $error("hard staging write control or address unknown");
  end

  a_enc_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      enc_write
  ) && (!enc_write || !$isunknown(
      enc_write_addr
  )))
  else begin
    failures++;
    $error("encoder staging write control or address unknown");
  end

  a_read0_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      read0_read
  ) && (!read0_read || !$isunknown(
      read0_read_addr
  )))
  else begin
    failures++;
    $error("read buffer read control or address unknown");
  end

  a_hard_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      hard_read
  ) && (!hard_read || !$isunknown(
      hard_read_addr
  )))
  else begin
    failures++;
    $error("hard staging read control or address unknown");
  end

  a_enc_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      enc_read
  ) && (!enc_read || !$isunknown(
      enc_read_addr
  )))
  else begin
    failures++;
    $error("encoder staging read control or address unknown");
  end

  // A region is never read while it is written, because the macro has no collision logic
  a_read0_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read_buffer_bank_write[0] && read0_read && read_buffer_write_addr == read0_read_addr))
  else begin
    failures++;
    $error("read buffer bank 0 read and written at address %0d in one cycle", read0_read_addr);
  end

  a_hard_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(hard_write && hard_read && hard_write_addr == hard_read_addr))
  else begin
    failures++;
    $error("hard staging read and written at address %0d in one cycle", hard_read_addr);
  end

  a_enc_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(enc_write && enc_read && enc_write_addr == enc_read_addr))
  else begin
    failures++;
    $error("encoder staging read and written at address %0d in one cycle", enc_read_addr);
  end

  // Read latency
  a_read0_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      read0_read |-> ##SRAM_READ_LATENCY read_buffer_bank_valid[0])
  else begin
    failures++;
    $error("read buffer data missing %0d cycles after the read", SRAM_READ_LATENCY);
  end

  a_read0_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) read_buffer_bank_valid[0] |-> $past(
      read0_read, SRAM_READ_LATENCY
  ))
  else begin
    failures++;
    $error("read buffer data without a read");
  end

  a_hard_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      hard_read |-> ##SRAM_READ_LATENCY hard_read_valid)
  else begin
    failures++;
    $error("hard staging data missing %0d cycles after the read", SRAM_READ_LATENCY);
  end

  a_hard_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) hard_read_valid |-> $past(
      hard_read, SRAM_READ_LATENCY
  ))
  else begin
    failures++;
    $error("hard staging data without a read");
  end

  a_enc_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_read |-> ##SRAM_READ_LATENCY enc_read_valid)
  else begin
    failures++;
    $error("encoder staging data missing %0d cycles after the read", SRAM_READ_LATENCY);
  end

  a_enc_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) enc_read_valid |-> $past(
      enc_read, SRAM_READ_LATENCY
  ))
  else begin
    failures++;
    $error("encoder staging data without a read");
  end

endmodule

bind acf_mem acf_mem_chk u_chk (.*);

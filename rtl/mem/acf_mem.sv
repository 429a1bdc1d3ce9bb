// Hard-path storage: the read buffer (one bank per pass index), hard staging and encoder
// staging. Every bank is one two-port SRAM with a region of 32 words per in-flight job, and
// each port has exactly one user, so read grants only wait for reset.
module acf_mem
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    acf_sram_wr_if.memory read_buffer_wr,
    acf_sram_rd_if.memory read0_rd,
    acf_sram_wr_if.memory hard_wr,
    acf_sram_rd_if.memory hard_rd,
    acf_sram_wr_if.memory enc_wr,
    acf_sram_rd_if.memory enc_rd
);

  localparam int unsigned REGION_DEPTH = FLIGHT_COUNT * MAX_WORDS;

  // Read buffer write decode
  logic                         read_buffer_write;
  logic [       PASS_WIDTH-1:0] read_buffer_write_pass;
  logic [REGION_ADDR_WIDTH-1:0] read_buffer_write_addr;
  logic [       PASS_COUNT-1:0] read_buffer_bank_write;
  logic [       WORD_WIDTH-1:0] read_buffer_write_data;

  assign read_buffer_write = read_buffer_wr.valid;
  assign {read_buffer_write_pass, read_buffer_write_addr} = read_buffer_wr.addr;
  assign read_buffer_write_data = read_buffer_wr.data;

  for (genvar bank = 0; bank < PASS_COUNT; bank++) begin : g_read_buffer_decode
    assign read_buffer_bank_write[bank] = read_buffer_write && read_buffer_write_pass == bank[PASS_WIDTH-1:0];
  end

  // Read grants
  logic                         read0_read;
  logic [REGION_ADDR_WIDTH-1:0] read0_read_addr;
  logic                         hard_write;
  logic [REGION_ADDR_WIDTH-1:0] hard_write_addr;
  logic                         hard_read;
  logic [REGION_ADDR_WIDTH-1:0] hard_read_addr;
  logic                         hard_read_valid;
  logic                         enc_write;
  logic [REGION_ADDR_WIDTH-1:0] enc_write_addr;
  logic                         enc_read;
  logic [REGION_ADDR_WIDTH-1:0] enc_read_addr;
  logic                         enc_read_valid;

  assign read0_rd.gnt = rst_n;
  assign hard_rd.gnt = rst_n;
  assign enc_rd.gnt = rst_n;

  assign read0_read = read0_rd.req && read0_rd.gnt;
  assign read0_read_addr = read0_rd.addr;
  assign hard_write = hard_wr.valid;
  assign hard_write_addr = hard_wr.addr;
  assign hard_read = hard_rd.req && hard_rd.gnt;
  assign hard_read_addr = hard_rd.addr;
  assign enc_write = enc_wr.valid;
  assign enc_write_addr = enc_wr.addr;
  assign enc_read = enc_rd.req && enc_rd.gnt;
  assign enc_read_addr = enc_rd.addr;

  // Read buffer banks
  logic [PASS_COUNT-1:0]                 read_buffer_bank_read;
  logic [PASS_COUNT-1:0]                 read_buffer_bank_valid;
  logic [PASS_COUNT-1:0][WORD_WIDTH-1:0] read_buffer_bank_data;

  // Banks 1 and 2 hold reads 1 and 2 for the iterative path and have no reader in this unit
  assign read_buffer_bank_read = PASS_COUNT'(read0_read);

  for (genvar bank = 0; bank < PASS_COUNT; bank++) begin : g_read_buffer_bank
    acf_sram_2p #(
        .DEPTH(REGION_DEPTH),
        .WIDTH(WORD_WIDTH)
    ) u_sram (
        .clk     (clk),
        .rst_n   (rst_n),
        .wr_en   (read_buffer_bank_write[bank]),
        .wr_addr (read_buffer_write_addr),
        .wr_data (read_buffer_write_data),
        .rd_en   (read_buffer_bank_read[bank]),
        .rd_addr (read0_read_addr),
        .rd_valid(read_buffer_bank_valid[bank]),
        .rd_data (read_buffer_bank_data[bank])
    );
  end

  logic unused_read_buffer_banks;
  assign unused_read_buffer_banks = ^{read_buffer_bank_valid[PASS_COUNT-1:1], read_buffer_bank_data[PASS_COUNT-1:1]};

  assign read0_rd.rvalid = read_buffer_bank_valid[0];
  assign read0_rd.rdata = read_buffer_bank_data[0];
  assign hard_rd.rvalid = hard_read_valid;
  assign enc_rd.rvalid = enc_read_valid;

  // Staging banks
  acf_sram_2p #(
      .DEPTH(REGION_DEPTH),
      .WIDTH(WORD_WIDTH)
  ) u_hard_staging (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (hard_write),
      .wr_addr (hard_write_addr),
      .wr_data (hard_wr.data),
      .rd_en   (hard_read),
      .rd_addr (hard_read_addr),
      .rd_valid(hard_read_valid),
      .rd_data (hard_rd.rdata)
  );

  acf_sram_2p #(
      .DEPTH(REGION_DEPTH),
      .WIDTH(WORD_WIDTH)
  ) u_enc_staging (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (enc_write),
      .wr_addr (enc_write_addr),
      .wr_data (enc_wr.data),
      .rd_en   (enc_read),
      .rd_addr (enc_read_addr),
      .rd_valid(enc_read_valid),
      .rd_data (enc_rd.rdata)
  );

endmodule

// Storage: the read buffer (one bank per pass index), hard, encoder and soft staging, the channel
// LLR memory and the iterative path's rings. Every SRAM has a region per in-flight job. Bank 0 of
// the read buffer has two readers, acf_out and the soft loader, which take turns when both ask.
// Soft staging has two writers, the packers of the loader's and acf_vnu's groups, which own
// alternate cycles of the write port and may use the other's cycle when it is idle.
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
    acf_sram_rd_if.memory enc_rd,
    acf_sram_rd_if.memory soft_rd,
    acf_sram_rd_if.memory load0_rd,
    acf_sram_rd_if.memory load1_rd,
    acf_sram_rd_if.memory load2_rd,

    acf_chan_if.sink    load_chan,
    acf_phase_if.ring   line_phase,
    acf_phase_if.ring   bit_phase,
    acf_tap_if.ring     line_taps,
    acf_msg_if.sink     line_msg,
    acf_msg_tap_if.ring bit_taps,
    acf_chan_if.source  vnu_chan,
    acf_llr_if.sink     vnu_llr,
    acf_inject_if.sink  inject
);

  localparam int unsigned REGION_DEPTH = FLIGHT_COUNT * MAX_WORDS;
  localparam int unsigned CHAN_DEPTH = FLIGHT_COUNT * MAX_STEPS;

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

  // Out of reset since the last edge. Grants and staging takes use this flag rather than rst_n, so
  // that the reset pin reaches only flops and macro enables and never the readers' address counters.
  // It is low in the first cycle after reset, when no job can read yet. A grant in a reset cycle
  // reaches no macro, and its reader is reset at the same edge.
  logic running;

  always_ff @(posedge clk) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  // Bank 0 readers take turns: when both ask, the one not served last goes first
  logic read0_read;
  logic load0_read;
  logic load0_served_last;
  logic [SRAM_READ_LATENCY-1:0] load0_owner;

  assign read0_rd.gnt = running && read0_rd.req && (!load0_rd.req || load0_served_last);
  assign load0_rd.gnt = running && load0_rd.req && (!read0_rd.req || !load0_served_last);
  assign read0_read   = rst_n && read0_rd.req && read0_rd.gnt;
  assign load0_read   = rst_n && load0_rd.req && load0_rd.gnt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load0_served_last <= 1'b0;
      load0_owner <= '0;
    end else begin
      if (read0_read || load0_read) load0_served_last <= load0_read;
      load0_owner <= {load0_owner[SRAM_READ_LATENCY-2:0], load0_read};
    end
  end

  // Other read grants, each port with one user
  logic                         load1_read;
  logic                         load2_read;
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
  logic                         soft_read;
  logic [REGION_ADDR_WIDTH-1:0] soft_read_addr;
  logic                         soft_read_valid;

  assign load1_rd.gnt = running;
  assign load2_rd.gnt = running;
  assign hard_rd.gnt = running;
  assign enc_rd.gnt = running;
  assign soft_rd.gnt = running;

  assign load1_read = rst_n && load1_rd.req && load1_rd.gnt;
  assign load2_read = rst_n && load2_rd.req && load2_rd.gnt;
  assign hard_write = hard_wr.valid;
  assign hard_write_addr = hard_wr.addr;
  assign hard_read = rst_n && hard_rd.req && hard_rd.gnt;
  assign hard_read_addr = hard_rd.addr;
  assign enc_write = enc_wr.valid;
  assign enc_write_addr = enc_wr.addr;
  assign enc_read = rst_n && enc_rd.req && enc_rd.gnt;
  assign enc_read_addr = enc_rd.addr;
  assign soft_read = rst_n && soft_rd.req && soft_rd.gnt;
  assign soft_read_addr = soft_rd.addr;

  // Read buffer banks
  logic [PASS_COUNT-1:0]                        read_buffer_bank_read;
  logic [PASS_COUNT-1:0][REGION_ADDR_WIDTH-1:0] read_buffer_bank_addr;
  logic [PASS_COUNT-1:0]                        read_buffer_bank_valid;
  logic [PASS_COUNT-1:0][       WORD_WIDTH-1:0] read_buffer_bank_data;

  assign read_buffer_bank_read = {load2_read, load1_read, read0_read || load0_read};
  assign read_buffer_bank_addr = {
    load2_rd.addr, load1_rd.addr, load0_read ? load0_rd.addr : read0_rd.addr
  };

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
        .rd_addr (read_buffer_bank_addr[bank]),
        .rd_valid(read_buffer_bank_valid[bank]),
        .rd_data (read_buffer_bank_data[bank])
    );
  end

  assign read0_rd.rvalid = read_buffer_bank_valid[0] && !load0_owner[SRAM_READ_LATENCY-1];
  assign read0_rd.rdata  = read_buffer_bank_data[0];
  assign load0_rd.rvalid = read_buffer_bank_valid[0] && load0_owner[SRAM_READ_LATENCY-1];
  assign load0_rd.rdata  = read_buffer_bank_data[0];
  assign load1_rd.rvalid = read_buffer_bank_valid[1];
  assign load1_rd.rdata  = read_buffer_bank_data[1];
  assign load2_rd.rvalid = read_buffer_bank_valid[2];
  assign load2_rd.rdata  = read_buffer_bank_data[2];
  assign hard_rd.rvalid  = hard_read_valid;
  assign enc_rd.rvalid   = enc_read_valid;
  assign soft_rd.rvalid  = soft_read_valid;

  // Hard and encoder staging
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

  // Soft staging packers
  logic [LANE_COUNT-1:0] load_hard;

  always_comb begin
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      load_hard[lane] = load_chan.llr[lane][CHAN_LLR_WIDTH-1] && load_chan.group.lane_valid[lane];
    end
  end

  logic                         load_pack_valid;
  logic [REGION_ADDR_WIDTH-1:0] load_pack_addr;
  logic [       WORD_WIDTH-1:0] load_pack_data;
  logic                         load_pack_last;
  logic                         load_pack_take;
  logic                         load_pack_overflow;
  logic                         vnu_pack_valid;
  logic [REGION_ADDR_WIDTH-1:0] vnu_pack_addr;
  logic [       WORD_WIDTH-1:0] vnu_pack_data;
  logic                         vnu_pack_last;
  logic                         vnu_pack_take;
  logic                         vnu_pack_overflow;

  acf_mem_pack u_load_pack (
      .clk           (clk),
      .rst_n         (rst_n),
      .group_valid   (load_chan.valid),
      .group         (load_chan.group),
      .meta          (load_chan.meta),
      .hard          (load_hard),
      .word_valid    (load_pack_valid),
      .word_addr     (load_pack_addr),
      .word_data     (load_pack_data),
      .word_last     (load_pack_last),
      .word_take     (load_pack_take),
      .queue_overflow(load_pack_overflow)
  );

  acf_mem_pack u_vnu_pack (
      .clk           (clk),
      .rst_n         (rst_n),
      .group_valid   (vnu_llr.valid),
      .group         (vnu_llr.group),
      .meta          (vnu_llr.meta),
      .hard          (vnu_llr.hard),
      .word_valid    (vnu_pack_valid),
      .word_addr     (vnu_pack_addr),
      .word_data     (vnu_pack_data),
      .word_last     (vnu_pack_last),
      .word_take     (vnu_pack_take),
      .queue_overflow(vnu_pack_overflow)
  );

  // Word flags and overflow go to the checker only
  logic unused_pack_flags;
  assign unused_pack_flags = ^{load_pack_last, load_pack_overflow, vnu_pack_last, vnu_pack_overflow};

  // Soft staging write port
  logic                         load_slot;
  logic                         soft_write;
  logic [REGION_ADDR_WIDTH-1:0] soft_write_addr;
  logic [       WORD_WIDTH-1:0] soft_write_data;

  always_ff @(posedge clk) begin
    if (!rst_n) load_slot <= 1'b0;
    else load_slot <= !load_slot;
  end

  // Writes and reads wait for reset, since the macro model flags a collision on the unknown enables
  // of the first clock edge
  assign load_pack_take = running && load_pack_valid && (load_slot || !vnu_pack_valid);
  assign vnu_pack_take = running && vnu_pack_valid && !load_pack_take;
  assign soft_write = load_pack_take || vnu_pack_take;
  assign soft_write_addr = load_pack_take ? load_pack_addr : vnu_pack_addr;
  assign soft_write_data = load_pack_take ? load_pack_data : vnu_pack_data;

  acf_sram_2p #(
      .DEPTH(REGION_DEPTH),
      .WIDTH(WORD_WIDTH)
  ) u_soft_staging (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (rst_n && soft_write),
      .wr_addr (soft_write_addr),
      .wr_data (soft_write_data),
      .rd_en   (soft_read),
      .rd_addr (soft_read_addr),
      .rd_valid(soft_read_valid),
      .rd_data (soft_rd.rdata)
  );

  // Rings and their controller
  logic                         chan_rd_en;
  logic   [CHAN_ADDR_WIDTH-1:0] chan_rd_addr;
  group_t                       chan_rd_group;

  acf_mem_rings u_rings (
      .clk          (clk),
      .rst_n        (rst_n),
      .line_phase   (line_phase),
      .bit_phase    (bit_phase),
      .load_chan    (load_chan),
      .line_taps    (line_taps),
      .line_msg     (line_msg),
      .bit_taps     (bit_taps),
      .vnu_llr      (vnu_llr),
      .inject       (inject),
      .chan_rd_en   (chan_rd_en),
      .chan_rd_addr (chan_rd_addr),
      .chan_rd_group(chan_rd_group)
  );

  // Channel LLR memory, written by the loader at {job, step}
  logic                       chan_write;
  logic [CHAN_ADDR_WIDTH-1:0] chan_write_addr;
  logic [CHAN_WORD_WIDTH-1:0] chan_write_data;
  logic                       chan_read_valid;
  logic [CHAN_WORD_WIDTH-1:0] chan_read_data;

  logic                       chan_read;

  assign chan_write = rst_n && load_chan.valid;
  assign chan_read = rst_n && chan_rd_en;
  assign chan_write_addr = {load_chan.meta.job, load_chan.group.step};
  assign chan_write_data = {load_chan.read0, load_chan.llr};

  acf_sram_2p #(
      .DEPTH(CHAN_DEPTH),
      .WIDTH(CHAN_WORD_WIDTH)
  ) u_chan (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (chan_write),
      .wr_addr (chan_write_addr),
      .wr_data (chan_write_data),
      .rd_en   (chan_read),
      .rd_addr (chan_rd_addr),
      .rd_valid(chan_read_valid),
      .rd_data (chan_read_data)
  );

  // The group rides beside the read for exactly the memory's latency, which is also acf_bund's
  group_t [SRAM_READ_LATENCY-1:0] chan_group_pipe;

  always_ff @(posedge clk) begin
    chan_group_pipe <= {chan_group_pipe[SRAM_READ_LATENCY-2:0], chan_rd_group};
  end

  assign vnu_chan.valid = chan_read_valid;
  assign vnu_chan.group = chan_group_pipe[SRAM_READ_LATENCY-1];
  assign vnu_chan.meta = '{
          job: chan_group_pipe[SRAM_READ_LATENCY-1].job,
          attempt: chan_group_pipe[SRAM_READ_LATENCY-1].attempt,
          code: chan_group_pipe[SRAM_READ_LATENCY-1].code,
          shortening: chan_group_pipe[SRAM_READ_LATENCY-1].shortening
      };
  assign {vnu_chan.read0, vnu_chan.llr} = chan_read_data;

  // The channel LLR memory is outside the protected state
  assign vnu_chan.parity = '0;

endmodule

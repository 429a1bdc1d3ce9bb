// Assertions for acf_mem
module acf_mem_chk
  import acf_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  read_buffer_write,
    input logic   [       PASS_WIDTH-1:0]                        read_buffer_write_pass,
    input logic   [REGION_ADDR_WIDTH-1:0]                        read_buffer_write_addr,
    input logic   [       PASS_COUNT-1:0]                        read_buffer_bank_write,
    input logic   [       PASS_COUNT-1:0]                        read_buffer_bank_read,
    input logic   [       PASS_COUNT-1:0][REGION_ADDR_WIDTH-1:0] read_buffer_bank_addr,
    input logic   [       PASS_COUNT-1:0]                        read_buffer_bank_valid,
    input logic                                                  read0_read,
    input logic                                                  load0_read,
    input logic                                                  load1_read,
    input logic                                                  load2_read,
    input logic                                                  hard_write,
    input logic   [REGION_ADDR_WIDTH-1:0]                        hard_write_addr,
    input logic                                                  hard_read,
    input logic   [REGION_ADDR_WIDTH-1:0]                        hard_read_addr,
    input logic                                                  hard_read_valid,
    input logic                                                  enc_write,
    input logic   [REGION_ADDR_WIDTH-1:0]                        enc_write_addr,
    input logic                                                  enc_read,
    input logic   [REGION_ADDR_WIDTH-1:0]                        enc_read_addr,
    input logic                                                  enc_read_valid,
    input logic                                                  soft_read,
    input logic   [REGION_ADDR_WIDTH-1:0]                        soft_read_addr,
    input logic                                                  soft_read_valid,
    input logic                                                  soft_write,
    input logic   [REGION_ADDR_WIDTH-1:0]                        soft_write_addr,
    input logic                                                  load_pack_take,
    input logic                                                  load_pack_last,
    input logic   [REGION_ADDR_WIDTH-1:0]                        load_pack_addr,
    input logic                                                  load_pack_overflow,
    input logic                                                  vnu_pack_take,
    input logic                                                  vnu_pack_last,
    input logic   [REGION_ADDR_WIDTH-1:0]                        vnu_pack_addr,
    input logic                                                  vnu_pack_overflow,
    input logic                                                  chan_write,
    input logic   [  CHAN_ADDR_WIDTH-1:0]                        chan_write_addr,
    input logic                                                  chan_rd_en,
    input logic                                                  chan_read,
    input logic   [  CHAN_ADDR_WIDTH-1:0]                        chan_rd_addr,
    input group_t                                                chan_rd_group,

    // Bound with the unit's own modports, which the checker only reads
    acf_sram_rd_if.memory read0_rd,
    acf_sram_rd_if.memory load0_rd,
    acf_sram_rd_if.memory load1_rd,
    acf_sram_rd_if.memory load2_rd,
    acf_chan_if.sink      load_chan,
    acf_chan_if.source    vnu_chan,
    acf_llr_if.sink       vnu_llr
);

  localparam int unsigned PACK_DEADLINE = 3;

  // Failures seen, read by unit testbenches
  int unsigned       failures = 0;

  // A reset drops the reads in flight, so read latency is checked only once the first reads after
  // reset can have returned
  logic        [1:0] reset_age;
  logic              reads_settled;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_age <= '0;
    else if (reset_age != 2'(SRAM_READ_LATENCY)) reset_age <= reset_age + 1'b1;
  end

  assign reads_settled = rst_n && reset_age == 2'(SRAM_READ_LATENCY);

  function automatic logic [JOB_INDEX_WIDTH-1:0] region_job(logic [REGION_ADDR_WIDTH-1:0] addr);
    return JOB_INDEX_WIDTH'(addr >> WORD_INDEX_WIDTH);
  endfunction

  function automatic logic [JOB_INDEX_WIDTH-1:0] chan_job(logic [CHAN_ADDR_WIDTH-1:0] addr);
    return JOB_INDEX_WIDTH'(addr >> STEP_INDEX_WIDTH);
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic word_meta_t meta_of(group_t group);
    return
    '{job: group.job, attempt: group.attempt, code: group.code, shortening: group.shortening}
    ;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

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

  // One user per port in every cycle
  a_bank0_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(read0_read && load0_read))
  else begin
    failures++;
    $error("read buffer bank 0 read by acf_out and the loader in one cycle");
  end

  a_bank_reads_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_buffer_bank_read == {load2_read, load1_read, read0_read || load0_read})
  else begin
    failures++;
    $error("read buffer bank read enables differ from the granted requests");
  end

  a_soft_staging_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(load_pack_take && vnu_pack_take) && soft_write == (load_pack_take || vnu_pack_take))
  else begin
    failures++;
    $error("soft staging written by both packers in one cycle");
  end

  a_grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!read0_rd.gnt || read0_rd.req) && (!load0_rd.gnt || load0_rd.req))
  else begin
    failures++;
    $error("read buffer bank 0 granted without a request");
  end

  // Neither bank 0 reader waits more than one cycle while it keeps asking
  a_read0_not_starved :
  assert property (@(posedge clk) disable iff (!rst_n)
      read0_rd.req && !read0_rd.gnt |=> !read0_rd.req || read0_rd.gnt)
  else begin
    failures++;
    $error("acf_out refused bank 0 twice in a row");
  end

  a_load0_not_starved :
  assert property (@(posedge clk) disable iff (!rst_n)
      load0_rd.req && !load0_rd.gnt |=> !load0_rd.req || load0_rd.gnt)
  else begin
    failures++;
    $error("loader refused bank 0 twice in a row");
  end

  // Bank 0 data goes back to the reader that was granted
  a_read0_data_owner :
  assert property (@(posedge clk) disable iff (!reads_settled) read0_rd.rvalid == $past(
      read0_read, SRAM_READ_LATENCY
  ) && load0_rd.rvalid == $past(
      load0_read, SRAM_READ_LATENCY
  ))
  else begin
    failures++;
    $error("bank 0 data returned to the wrong reader");
  end

  a_load12_latency :
  assert property (@(posedge clk) disable iff (!reads_settled) load1_rd.rvalid == $past(
      load1_read, SRAM_READ_LATENCY
  ) && load2_rd.rvalid == $past(
      load2_read, SRAM_READ_LATENCY
  ))
  else begin
    failures++;
    $error("read buffer bank 1 or 2 data out of step with its reads");
  end

  // Known controls and addresses
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        read_buffer_write,
        read0_read,
        load0_read,
        load1_read,
        load2_read,
        hard_write,
        hard_read,
        enc_write,
        enc_read,
        soft_read,
        soft_write,
        chan_write,
        chan_rd_en
      }
  ))
  else begin
    failures++;
    $error("SRAM control unknown");
  end

  a_addresses_known :
  assert property (@(posedge clk) disable iff (!rst_n) (!read_buffer_write || !$isunknown(
      {read_buffer_write_pass, read_buffer_write_addr}
  )) && (!(read0_read || load0_read) || !$isunknown(
      read_buffer_bank_addr[0]
  )) && (!load1_read || !$isunknown(
      read_buffer_bank_addr[1]
  )) && (!load2_read || !$isunknown(
      read_buffer_bank_addr[2]
  )) && (!hard_write || !$isunknown(
      hard_write_addr
  )) && (!hard_read || !$isunknown(
      hard_read_addr
  )) && (!enc_write || !$isunknown(
      enc_write_addr
  )) && (!enc_read || !$isunknown(
      enc_read_addr
  )) && (!soft_write || !$isunknown(
      soft_write_addr
  )) && (!soft_read || !$isunknown(
      soft_read_addr
  )) && (!chan_write || !$isunknown(
      chan_write_addr
  )) && (!chan_rd_en || !$isunknown(
      chan_rd_addr
  )))
  else begin
    failures++;
    $error("SRAM address unknown with its enable");
  end

  // A region is never read while it is written, because the macro has no collision logic and a
  // read buffer region is only read once its pass has closed
  for (genvar bank = 0; bank < PASS_COUNT; bank++) begin : g_read_buffer_collision
    a_read_buffer_region_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(read_buffer_bank_write[bank] && read_buffer_bank_read[bank]
          && region_job(
        read_buffer_write_addr
    ) == region_job(
        read_buffer_bank_addr[bank]
    )))
    else begin
      failures++;
      $error("read buffer bank %0d region %0d read while it is written", bank, region_job(
             read_buffer_write_addr));
    end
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

  a_soft_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(soft_write && soft_read && soft_write_addr == soft_read_addr))
  else begin
    failures++;
    $error("soft staging read and written at address %0d in one cycle", soft_read_addr);
  end

  a_chan_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(chan_write && chan_read && chan_write_addr == chan_rd_addr))
  else begin
    failures++;
    $error("channel LLR memory read and written at address %0d in one cycle", chan_rd_addr);
  end

  // Regions being filled. A channel region is read only after its whole load was written, and
  // a soft staging region only when neither packer still owes it a word.
  logic [FLIGHT_COUNT-1:0] chan_loading;
  logic [FLIGHT_COUNT-1:0] chan_loaded;
  logic [FLIGHT_COUNT-1:0] load_packing;
  logic [FLIGHT_COUNT-1:0] vnu_packing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_loading <= '0;
      chan_loaded  <= '0;
      load_packing <= '0;
      vnu_packing  <= '0;
    end else begin
      if (load_chan.valid && load_chan.group.first) begin
        chan_loading[load_chan.meta.job] <= 1'b1;
        chan_loaded[load_chan.meta.job]  <= 1'b0;
        load_packing[load_chan.meta.job] <= 1'b1;
      end
      if (load_chan.valid && load_chan.group.last) begin
        chan_loading[load_chan.meta.job] <= 1'b0;
        chan_loaded[load_chan.meta.job]  <= 1'b1;
      end
      if (load_pack_take && load_pack_last) load_packing[region_job(load_pack_addr)] <= 1'b0;
      if (vnu_llr.valid && vnu_llr.group.first) vnu_packing[vnu_llr.meta.job] <= 1'b1;
      if (vnu_pack_take && vnu_pack_last) vnu_packing[region_job(vnu_pack_addr)] <= 1'b0;
    end
  end

  a_chan_read_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) chan_rd_en |-> chan_loaded[chan_job(
      chan_rd_addr
  )] && !chan_loading[chan_job(
      chan_rd_addr
  )])
  else begin
    failures++;
    $error("channel LLR region %0d read before its load finished", chan_job(chan_rd_addr));
  end

  a_soft_read_settled :
  assert property (@(posedge clk) disable iff (!rst_n) soft_read |-> !load_packing[region_job(
      soft_read_addr
  )] && !vnu_packing[region_job(
      soft_read_addr
  )])
  else begin
    failures++;
    $error("soft staging region %0d read while a packer still owes it words", region_job(
           soft_read_addr));
  end

  a_soft_one_packer :
  assert property (@(posedge clk) disable iff (!rst_n) (load_packing & vnu_packing) == '0)
  else begin
    failures++;
    $error("both packers filling one soft staging region");
  end

  // Packers keep up without backpressure, and a job's last word lands before its verdict can
  // let acf_out read the region
  a_pack_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !load_pack_overflow && !vnu_pack_overflow)
  else begin
    failures++;
    $error("staging packer queue overflow");
  end

  a_load_pack_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_chan.valid && load_chan.group.last |-> ##[1:PACK_DEADLINE] load_pack_take && load_pack_last)
  else begin
    failures++;
    $error("loader's last staging word not written within %0d cycles", PACK_DEADLINE);
  end

  a_vnu_pack_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      vnu_llr.valid && vnu_llr.group.last |-> ##[1:PACK_DEADLINE] vnu_pack_take && vnu_pack_last)
  else begin
    failures++;
    $error("bit update's last staging word not written within %0d cycles", PACK_DEADLINE);
  end

  // Channel words line up with the group that asked for them
  a_chan_latency :
  assert property (@(posedge clk) disable iff (!reads_settled) vnu_chan.valid == $past(
      chan_read, SRAM_READ_LATENCY
  ))
  else begin
    failures++;
    $error("channel LLR word not exactly %0d cycles after its read", SRAM_READ_LATENCY);
  end

  a_chan_group :
  assert property (@(posedge clk) disable iff (!reads_settled) vnu_chan.valid |-> vnu_chan.group == $past(
      chan_rd_group, SRAM_READ_LATENCY
  ))
  else begin
    failures++;
    $error("channel LLR word carries the wrong group");
  end

  // Phases of different jobs follow each other back to back, so every job field of a channel word
  // and of a staged group comes from its own group
  a_chan_meta :
  assert property (@(posedge clk) disable iff (!rst_n) vnu_chan.valid |-> vnu_chan.meta == meta_of(
      vnu_chan.group
  ))
  else begin
    failures++;
    $error("channel word of step %0d carries job fields of another group", vnu_chan.group.step);
  end

  a_chan_read_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_rd_en |-> chan_rd_addr == {chan_rd_group.job, chan_rd_group.step})
  else begin
    failures++;
    $error("channel LLR read at %0h for job %0d step %0d", chan_rd_addr, chan_rd_group.job,
           chan_rd_group.step);
  end

  a_load_meta :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_chan.valid |-> load_chan.group.code == load_chan.meta.code &&
          load_chan.group.shortening == load_chan.meta.shortening)
  else begin
    failures++;
    $error("loader group's code or shortening differs from its job's");
  end

  a_vnu_meta :
  assert property (@(posedge clk) disable iff (!rst_n) vnu_llr.valid |-> vnu_llr.meta == meta_of(
      vnu_llr.group
  ))
  else begin
    failures++;
    $error("bit update group of step %0d carries job fields of another group", vnu_llr.group.step);
  end

  // Bit phases of two jobs meet in the staging packer
  c_vnu_pack_next_job :
  cover property (@(posedge clk) disable iff (!rst_n)
      vnu_llr.valid && vnu_llr.group.last ##1 vnu_llr.valid && vnu_llr.group.first);

  a_chan_no_parity :
  assert property (@(posedge clk) disable iff (!rst_n) vnu_chan.parity == '0)
  else begin
    failures++;
    $error("channel LLR word from the memory carries parity bits");
  end

  // Staging read latency
  a_hard_latency :
  assert property (@(posedge clk) disable iff (!reads_settled) hard_read_valid == $past(
      hard_read, SRAM_READ_LATENCY
  ))
  else begin
    failures++;
    $error("hard staging data out of step with its reads");
  end

  a_enc_latency :
  assert property (@(posedge clk) disable iff (!reads_settled) enc_read_valid == $past(
      enc_read, SRAM_READ_LATENCY
  ))
  else begin
    failures++;
    $error("encoder staging data out of step with its reads");
  end

  a_soft_latency :
  assert property (@(posedge clk) disable iff (!reads_settled) soft_read_valid == $past(
      soft_read, SRAM_READ_LATENCY
  ))
  else begin
    failures++;
    $error("soft staging data out of step with its reads");
  end

  a_bank_latency :
  assert property (@(posedge clk) disable iff (!reads_settled) read_buffer_bank_valid == $past(
      read_buffer_bank_read, SRAM_READ_LATENCY
  ))
  else begin
    failures++;
    $error("read buffer data out of step with its reads");
  end

endmodule

bind acf_mem acf_mem_chk u_chk (.*);

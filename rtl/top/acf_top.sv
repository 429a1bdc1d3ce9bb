// Acanthus-FEC codec, one instance per flash channel
module acf_top
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 register port
    input  logic [APB_ADDR_WIDTH-1:0] paddr,
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [    WORD_WIDTH-1:0] pwdata,
    input  logic [    STRB_WIDTH-1:0] pstrb,
    input  logic [    PROT_WIDTH-1:0] pprot,
    output logic                      pready,
    output logic [    WORD_WIDTH-1:0] prdata,
    output logic                      pslverr,

    // Command port
    input  logic                   cmd_valid,
    output logic                   cmd_ready,
    input  logic [  TAG_WIDTH-1:0] cmd_tag,
    input  logic [ SLOT_WIDTH-1:0] cmd_slot,
    input  logic [READS_WIDTH-1:0] cmd_reads,
    input  logic [   OP_WIDTH-1:0] cmd_op,

    // Input stream
    input  logic [   WORD_WIDTH-1:0] s_axis_tdata,
    input  logic                     s_axis_tvalid,
    output logic                     s_axis_tready,
    input  logic                     s_axis_tlast,
    input  logic [IN_USER_WIDTH-1:0] s_axis_tuser,

    // Output stream
    output logic [    WORD_WIDTH-1:0] m_axis_tdata,
    output logic                      m_axis_tvalid,
    input  logic                      m_axis_tready,
    output logic                      m_axis_tlast,
    output logic [OUT_USER_WIDTH-1:0] m_axis_tuser,

    // Completion port
    output logic                       cpl_valid,
    input  logic                       cpl_ready,
    output logic [      TAG_WIDTH-1:0] cpl_tag,
    output logic [   STATUS_WIDTH-1:0] cpl_status,
    output logic                       cpl_retry,
    output logic [    STAGE_WIDTH-1:0] cpl_stage,
    output logic [     ITER_WIDTH-1:0] cpl_iterations,
    output logic [BIT_COUNT_WIDTH-1:0] cpl_corrected,
    output logic [BIT_COUNT_WIDTH-1:0] cpl_up,
    output logic [     SLOT_WIDTH-1:0] cpl_slot,
    output logic                       cpl_bank,
    output logic [  RESTART_WIDTH-1:0] cpl_restarts,

    // Read-threshold offsets, slot s in bits [8s+7:8s]
    output logic [SLOT_COUNT*READ_OFFSET_WIDTH-1:0] read_offset,

    output logic irq
);

  // Unit boundaries
  acf_admit_if admit ();
  acf_profile_if profile ();
  acf_abort_if abort ();
  acf_dispatch_if dispatch ();
  acf_pass_if pass ();
  acf_stat_if stat ();
  acf_track_if track ();
  acf_stale_if stale_mark ();
  acf_word_if hard_words ();
  acf_word_if enc_words ();
  acf_word_if syn_words ();
  acf_word_if #(.WIDTH(LANE_COUNT)) soft_words ();
  acf_word_if #(.WIDTH(LANE_COUNT)) load_words ();
  acf_verdict_if hard_verdict ();
  acf_verdict_if enc_verdict ();
  acf_verdict_if soft_verdict ();
  acf_verdict_if load_verdict ();
  acf_done_if hard_done ();
  acf_done_if soft_done ();
  acf_sram_wr_if #(.ADDR_WIDTH(PASS_WIDTH + REGION_ADDR_WIDTH)) read_buffer_wr ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) read0_rd ();
  acf_sram_wr_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) hard_wr ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) hard_rd ();
  acf_sram_wr_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) enc_wr ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) enc_rd ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) soft_rd ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) load0_rd ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) load1_rd ();
  acf_sram_rd_if #(.ADDR_WIDTH(REGION_ADDR_WIDTH)) load2_rd ();

  // Iterative path
  acf_load_if load ();
  acf_chan_if load_chan ();
  acf_phase_if line_phase ();
  acf_phase_if bit_phase ();
  acf_tap_if line_taps ();
  acf_msg_if line_msg ();
  acf_msg_tap_if bit_taps ();
  acf_svar_if bit_svar ();
  acf_chan_if vnu_chan ();
  acf_llr_if vnu_llr ();

  // State parity
  acf_inject_if inject ();
  acf_parity_if line_parity ();
  acf_parity_if acc_parity ();
  acf_parity_if bit_parity ();
  acf_state_error_if state_error ();

  acf_regs u_regs (
      .clk     (clk),
      .rst_n   (rst_n),
      .paddr   (paddr),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .pready  (pready),
      .prdata  (prdata),
      .pslverr (pslverr),
      .admit   (admit.regs),
      .profile (profile.regs),
      .abort   (abort.source),
      .pass_mon(pass.monitor),
      .stat    (stat.regs),
      .inject  (inject.source),
      .track   (track.regs)
  );

  acf_jobq u_jobq (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_valid   (cmd_valid),
      .cmd_ready   (cmd_ready),
      .cmd_tag     (cmd_tag),
      .cmd_slot    (cmd_slot),
      .cmd_reads   (cmd_reads),
      .cmd_op      (cmd_op),
      .admit       (admit.jobq),
      .profile     (profile.jobq),
      .abort       (abort.sink),
      .dispatch    (dispatch.jobq),
      .pass        (pass.jobq),
      .hard_verdict(hard_verdict.sink),
      .enc_verdict (enc_verdict.sink),
      .load_verdict(load_verdict.sink),
      .soft_verdict(soft_verdict.sink),
      .load        (load.scheduler),
      .line_phase  (line_phase.scheduler),
      .bit_phase   (bit_phase.scheduler),
      .hard_done   (hard_done.jobq),
      .soft_done   (soft_done.jobq),
      .line_parity (line_parity.sink),
      .acc_parity  (acc_parity.sink),
      .bit_parity  (bit_parity.sink),
      .state_error (state_error.jobq),
      .stale       (stale_mark.jobq)
  );

  acf_soft u_soft (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .dispatch      (dispatch.ingress),
      .pass          (pass.ingress),
      .hard_words    (hard_words.source),
      .enc_words     (enc_words.source),
      .read_buffer_wr(read_buffer_wr.writer),
      .load          (load.loader),
      .load0_rd      (load0_rd.reader),
      .load1_rd      (load1_rd.reader),
      .load2_rd      (load2_rd.reader),
      .load_chan     (load_chan.source),
      .load_words    (load_words.source)
  );

  acf_enc u_enc (
      .clk       (clk),
      .rst_n     (rst_n),
      .words     (enc_words.sink),
      .staging_wr(enc_wr.writer),
      .done      (enc_verdict.source)
  );

  acf_mlgd u_mlgd (
      .clk       (clk),
      .rst_n     (rst_n),
      .words     (hard_words.sink),
      .syn_words (syn_words.source),
      .staging_wr(hard_wr.writer)
  );

  acf_line u_line (
      .clk   (clk),
      .rst_n (rst_n),
      .taps  (line_taps.lanes),
      .msg   (line_msg.source),
      .parity(line_parity.source)
  );

  acf_bund u_bund (
      .clk       (clk),
      .rst_n     (rst_n),
      .msg       (line_msg.sink),
      .taps      (bit_taps.lanes),
      .svar      (bit_svar.source),
      .inject    (inject.sink),
      .acc_parity(acc_parity.source),
      .bit_parity(bit_parity.source)
  );

  acf_vnu u_vnu (
      .clk      (clk),
      .rst_n    (rst_n),
      .svar     (bit_svar.sink),
      .chan     (vnu_chan.sink),
      .llr      (vnu_llr.source),
      .syn_words(soft_words.source)
  );

  acf_syn u_syn (
      .clk         (clk),
      .rst_n       (rst_n),
      .hard_words  (syn_words.sink),
      .hard_verdict(hard_verdict.source),
      .soft_words  (soft_words.sink),
      .soft_verdict(soft_verdict.source),
      .load_words  (load_words.sink),
      .load_verdict(load_verdict.source)
  );

  acf_mem u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .read_buffer_wr(read_buffer_wr.memory),
      .read0_rd      (read0_rd.memory),
      .hard_wr       (hard_wr.memory),
      .hard_rd       (hard_rd.memory),
      .enc_wr        (enc_wr.memory),
      .enc_rd        (enc_rd.memory),
      .soft_rd       (soft_rd.memory),
      .load0_rd      (load0_rd.memory),
      .load1_rd      (load1_rd.memory),
      .load2_rd      (load2_rd.memory),
      .load_chan     (load_chan.sink),
      .line_phase    (line_phase.ring),
      .bit_phase     (bit_phase.ring),
      .line_taps     (line_taps.ring),
      .line_msg      (line_msg.sink),
      .bit_taps      (bit_taps.ring),
      .vnu_chan      (vnu_chan.source),
      .vnu_llr       (vnu_llr.sink),
      .inject        (inject.sink)
  );

  acf_out u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .cpl_valid     (cpl_valid),
      .cpl_ready     (cpl_ready),
      .cpl_tag       (cpl_tag),
      .cpl_status    (cpl_status),
      .cpl_retry     (cpl_retry),
      .cpl_stage     (cpl_stage),
      .cpl_iterations(cpl_iterations),
      .cpl_corrected (cpl_corrected),
      .cpl_up        (cpl_up),
      .cpl_slot      (cpl_slot),
      .cpl_bank      (cpl_bank),
      .cpl_restarts  (cpl_restarts),
      .read_offset   (read_offset),
      .irq           (irq),
      .hard_done     (hard_done.out),
      .soft_done     (soft_done.out),
      .hard_rd       (hard_rd.reader),
      .enc_rd        (enc_rd.reader),
      .read0_rd      (read0_rd.reader),
      .soft_rd       (soft_rd.reader),
      .abort         (abort.sink),
      .stat          (stat.out),
      .state_error   (state_error.out),
      .track         (track.out),
      .stale         (stale_mark.out)
  );

endmodule

// Read path front end: the ingress and the soft loader
module acf_soft
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [   WORD_WIDTH-1:0] s_axis_tdata,
    input  logic                     s_axis_tvalid,
    output logic                     s_axis_tready,
    input  logic                     s_axis_tlast,
    input  logic [IN_USER_WIDTH-1:0] s_axis_tuser,

    acf_dispatch_if.ingress dispatch,
    acf_pass_if.ingress     pass,
    acf_word_if.source      hard_words,
    acf_word_if.source      enc_words,
    acf_sram_wr_if.writer   read_buffer_wr,

    acf_load_if.loader    load,
    acf_sram_rd_if.reader load0_rd,
    acf_sram_rd_if.reader load1_rd,
    acf_sram_rd_if.reader load2_rd,
    acf_chan_if.source    load_chan,
    acf_word_if.source    load_words
);

  acf_soft_ingress u_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .dispatch      (dispatch),
      .pass          (pass),
      .hard_words    (hard_words),
      .enc_words     (enc_words),
      .read_buffer_wr(read_buffer_wr)
  );

  acf_soft_load u_load (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (load),
      .load0_rd  (load0_rd),
      .load1_rd  (load1_rd),
      .load2_rd  (load2_rd),
      .load_chan (load_chan),
      .load_words(load_words)
  );

endmodule

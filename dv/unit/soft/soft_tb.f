../../../rtl/pkg/acf_pkg.sv
../../../rtl/if/acf_dispatch_if.sv
../../../rtl/if/acf_pass_if.sv
../../../rtl/if/acf_word_if.sv
../../../rtl/if/acf_sram_wr_if.sv
../../../rtl/if/acf_sram_rd_if.sv
../../../rtl/if/acf_load_if.sv
../../../rtl/if/acf_chan_if.sv
-F ../../../rtl/soft/acf_soft.f
../../../rtl/chk/acf_soft_chk.sv
soft_tb_pkg.sv
soft_tb_load.sv
soft_tb.sv

../../../rtl/pkg/acf_pkg.sv
../../../rtl/if/acf_dispatch_if.sv
../../../rtl/if/acf_pass_if.sv
../../../rtl/if/acf_word_if.sv
../../../rtl/if/acf_sram_wr_if.sv
-F ../../../rtl/soft/acf_soft.f
../../../rtl/chk/acf_soft_chk.sv
soft_tb_pkg.sv
soft_tb.sv

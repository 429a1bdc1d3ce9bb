../../../rtl/pkg/acf_pkg.sv
../../../rtl/pkg/acf_code_tables_pkg.sv
../../../rtl/pkg/acf_phi_tables_pkg.sv
../../../rtl/if/acf_word_if.sv
../../../rtl/if/acf_sram_wr_if.sv
-F ../../../rtl/mlgd/acf_mlgd.f
../../../rtl/chk/acf_mlgd_chk.sv
acf_mlgd_tb.sv

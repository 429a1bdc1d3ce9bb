../../../rtl/pkg/acf_pkg.sv
../../../rtl/pkg/acf_code_tables_pkg.sv
../../../rtl/pkg/acf_phi_tables_pkg.sv
../../../rtl/if/acf_word_if.sv
../../../rtl/if/acf_svar_if.sv
../../../rtl/if/acf_llr_if.sv
../../../rtl/if/acf_chan_if.sv
-F ../../../rtl/vnu/acf_vnu.f
../../../rtl/chk/acf_vnu_chk.sv
vnu_table_tb.sv

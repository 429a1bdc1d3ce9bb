../../../rtl/pkg/acf_pkg.sv
../../../rtl/pkg/acf_code_tables_pkg.sv
../../../rtl/pkg/acf_phi_tables_pkg.sv
../../../rtl/if/acf_word_if.sv
../../../rtl/if/acf_sram_wr_if.sv
../../../rtl/if/acf_verdict_if.sv
../../../rtl/syn/acf_div_step.sv
../../../rtl/syn/acf_div_codes.sv
-F ../../../rtl/enc/acf_enc.f
../../../rtl/chk/acf_enc_chk.sv
enc_tb.sv

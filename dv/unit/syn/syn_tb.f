../../../rtl/pkg/acf_pkg.sv
../../../rtl/pkg/acf_code_tables_pkg.sv
../../../rtl/pkg/acf_phi_tables_pkg.sv
../../../rtl/if/acf_word_if.sv
../../../rtl/if/acf_verdict_if.sv
-F ../../../rtl/syn/acf_syn.f
../../../rtl/chk/acf_syn_chk.sv
syn_tb_engine.sv
syn_tb.sv

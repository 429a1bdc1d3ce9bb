../../../rtl/pkg/acf_pkg.sv
../../../rtl/pkg/acf_code_tables_pkg.sv
../../../rtl/pkg/acf_phi_tables_pkg.sv
../../../rtl/if/acf_phase_if.sv
../../../rtl/if/acf_chan_if.sv
../../../rtl/if/acf_tap_if.sv
../../../rtl/if/acf_msg_if.sv
../../../rtl/if/acf_msg_tap_if.sv
../../../rtl/if/acf_svar_if.sv
../../../rtl/if/acf_llr_if.sv
../../../rtl/if/acf_word_if.sv
../../../rtl/if/acf_inject_if.sv
../../../rtl/if/acf_parity_if.sv
-F ../../../rtl/mem/acf_mem_rings.f
-F ../../../rtl/line/acf_line.f
-F ../../../rtl/bund/acf_bund.f
-F ../../../rtl/vnu/acf_vnu.f
../../../rtl/chk/acf_mem_rings_chk.sv
../../../rtl/chk/acf_line_chk.sv
../../../rtl/chk/acf_bund_chk.sv
../../../rtl/chk/acf_vnu_chk.sv
core_tb.sv

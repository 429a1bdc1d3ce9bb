../../../rtl/pkg/acf_pkg.sv
../../../rtl/pkg/acf_code_tables_pkg.sv
../../../rtl/pkg/acf_phi_tables_pkg.sv
../../../rtl/if/acf_phase_if.sv
../../../rtl/if/acf_chan_if.sv
../../../rtl/if/acf_tap_if.sv
../../../rtl/if/acf_msg_if.sv
../../../rtl/if/acf_msg_tap_if.sv
../../../rtl/if/acf_llr_if.sv
../../../rtl/if/acf_inject_if.sv
../../../rtl/if/acf_parity_if.sv
-F ../../../rtl/mem/acf_mem_rings.f
-F ../../../rtl/line/acf_line.f
../../../rtl/chk/acf_mem_rings_chk.sv
../../../rtl/chk/acf_line_chk.sv
line_tb.sv

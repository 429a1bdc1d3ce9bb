../../../rtl/pkg/acf_pkg.sv
../../../rtl/if/acf_abort_if.sv
../../../rtl/if/acf_sram_rd_if.sv
../../../rtl/if/acf_done_if.sv
../../../rtl/if/acf_stat_if.sv
../../../rtl/if/acf_state_error_if.sv
../../../rtl/if/acf_track_if.sv
../../../rtl/if/acf_stale_if.sv
-F ../../../rtl/out/acf_out.f
../../../rtl/chk/acf_out_track_chk.sv
../../../rtl/chk/acf_out_chk.sv
out_tb_memory.sv
acf_out_tb.sv

../../../rtl/pkg/acf_pkg.sv
../../../rtl/if/acf_abort_if.sv
../../../rtl/if/acf_sram_wr_if.sv
../../../rtl/if/acf_sram_rd_if.sv
../../../rtl/if/acf_done_if.sv
../../../rtl/if/acf_stat_if.sv
-F ../../../rtl/mem/acf_mem_sim.f
-F ../../../rtl/out/acf_out.f
../../../rtl/chk/acf_mem_chk.sv
../../../rtl/chk/acf_out_chk.sv
acf_out_tb.sv

../../../rtl/pkg/acf_pkg.sv
../../../rtl/if/acf_sram_wr_if.sv
../../../rtl/if/acf_sram_rd_if.sv
../../../rtl/if/acf_word_if.sv
../../../rtl/if/acf_chan_if.sv
../../../rtl/if/acf_phase_if.sv
../../../rtl/if/acf_tap_if.sv
../../../rtl/if/acf_msg_if.sv
../../../rtl/if/acf_msg_tap_if.sv
../../../rtl/if/acf_llr_if.sv
../../../rtl/if/acf_inject_if.sv
../../../rtl/mem/acf_sram_2p.sv
../../../rtl/mem/acf_mem_pack.sv
../../../rtl/mem/acf_mem.sv
../../../rtl/mem/sim/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
../../../rtl/chk/acf_mem_chk.sv
../../../rtl/chk/acf_sram_chk.sv
mem_tb_rings.sv
mem_tb.sv

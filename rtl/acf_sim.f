-F acf_rtl.f
mem/sim/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
-F chk/acf_chk.f

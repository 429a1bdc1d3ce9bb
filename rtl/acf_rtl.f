pkg/acf_pkg.sv
pkg/acf_code_tables_pkg.sv
pkg/acf_phi_tables_pkg.sv
if/acf_admit_if.sv
if/acf_profile_if.sv
if/acf_abort_if.sv
if/acf_dispatch_if.sv
if/acf_pass_if.sv
if/acf_word_if.sv
if/acf_sram_wr_if.sv
if/acf_sram_rd_if.sv
if/acf_verdict_if.sv
if/acf_done_if.sv
if/acf_stat_if.sv
if/acf_phase_if.sv
if/acf_tap_if.sv
if/acf_msg_if.sv
if/acf_msg_tap_if.sv
if/acf_svar_if.sv
if/acf_llr_if.sv
if/acf_chan_if.sv
if/acf_load_if.sv
if/acf_inject_if.sv
if/acf_parity_if.sv
if/acf_state_error_if.sv
if/acf_track_if.sv
if/acf_stale_if.sv
-F regs/acf_regs.f
-F jobq/acf_jobq.f
-F soft/acf_soft.f
-F enc/acf_enc.f
-F syn/acf_syn.f
-F mlgd/acf_mlgd.f
-F line/acf_line.f
-F bund/acf_bund.f
-F vnu/acf_vnu.f
-F mem/acf_mem.f
-F out/acf_out.f
top/acf_top.sv

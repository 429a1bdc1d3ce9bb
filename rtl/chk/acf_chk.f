acf_regs_chk.sv
acf_jobq_chk_jobs.sv
acf_jobq_chk_phases.sv
acf_jobq_chk.sv
acf_jobq_soft_chk.sv
acf_jobq_parity_chk.sv
acf_jobq_terms_chk.sv
acf_soft_chk.sv
acf_enc_chk.sv
acf_syn_chk.sv
acf_mlgd_chk.sv
acf_mem_chk.sv
acf_out_chk.sv
acf_out_track_chk.sv
acf_top_chk.sv
acf_line_chk.sv
acf_bund_chk.sv
acf_vnu_chk.sv
acf_mem_rings_chk.sv
acf_sram_chk.sv

../../../rtl/pkg/acf_pkg.sv
../../../rtl/if/acf_admit_if.sv
../../../rtl/if/acf_profile_if.sv
../../../rtl/if/acf_abort_if.sv
../../../rtl/if/acf_dispatch_if.sv
../../../rtl/if/acf_pass_if.sv
../../../rtl/if/acf_verdict_if.sv
../../../rtl/if/acf_done_if.sv
../../../rtl/if/acf_load_if.sv
../../../rtl/if/acf_phase_if.sv
../../../rtl/if/acf_parity_if.sv
../../../rtl/if/acf_state_error_if.sv
../../../rtl/if/acf_stale_if.sv
-F ../../../rtl/jobq/acf_jobq.f
../../../rtl/chk/acf_jobq_chk_jobs.sv
../../../rtl/chk/acf_jobq_chk_phases.sv
../../../rtl/chk/acf_jobq_chk.sv
../../../rtl/chk/acf_jobq_soft_chk.sv
../../../rtl/chk/acf_jobq_parity_chk.sv
../../../rtl/chk/acf_jobq_terms_chk.sv
jobq_tb.sv

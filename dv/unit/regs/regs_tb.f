../../../rtl/pkg/acf_pkg.sv
../../../rtl/if/acf_admit_if.sv
../../../rtl/if/acf_profile_if.sv
../../../rtl/if/acf_abort_if.sv
../../../rtl/if/acf_pass_if.sv
../../../rtl/if/acf_stat_if.sv
../../../rtl/if/acf_inject_if.sv
../../../rtl/if/acf_track_if.sv
-F ../../../rtl/regs/acf_regs.f
../../../rtl/chk/acf_regs_chk.sv
acf_regs_tb.sv

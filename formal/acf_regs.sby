[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
prove: depth 3

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top acf_regs_formal -F regs.f
prep -top acf_regs_formal

[file regs.f]
acf_pkg.sv
acf_admit_if.sv
acf_profile_if.sv
acf_abort_if.sv
acf_pass_if.sv
acf_stat_if.sv
acf_inject_if.sv
acf_track_if.sv
acf_regs_pkg.sv
acf_regs_apb.sv
acf_regs_commit.sv
acf_regs_profile.sv
acf_regs.sv
acf_regs_formal.sv

[files]
../rtl/pkg/acf_pkg.sv
../rtl/if/acf_admit_if.sv
../rtl/if/acf_profile_if.sv
../rtl/if/acf_abort_if.sv
../rtl/if/acf_pass_if.sv
../rtl/if/acf_stat_if.sv
../rtl/if/acf_inject_if.sv
../rtl/if/acf_track_if.sv
../rtl/regs/acf_regs_pkg.sv
../rtl/regs/acf_regs_apb.sv
../rtl/regs/acf_regs_commit.sv
../rtl/regs/acf_regs_profile.sv
../rtl/regs/acf_regs.sv
acf_regs_formal.sv

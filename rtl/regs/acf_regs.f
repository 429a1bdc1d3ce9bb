acf_regs_pkg.sv
acf_regs_apb.sv
acf_regs_commit.sv
acf_regs_profile.sv
acf_regs.sv

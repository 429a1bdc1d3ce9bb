acf_out_regs.sv
acf_out.sv

acf_syn_engine.sv
acf_div_step.sv
acf_div_codes.sv
acf_syn.sv

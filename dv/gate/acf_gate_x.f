acf_gate_x_monitor.sv
acf_gate_x_bind.sv

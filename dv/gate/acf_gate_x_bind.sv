// Output monitor of the start from X, attached to the top-level testbench
bind acf_tb acf_gate_x_monitor u_x_monitor (.*);

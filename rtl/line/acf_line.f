acf_line_pkg.sv
acf_line_lane.sv
acf_line.sv

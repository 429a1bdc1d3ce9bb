acf_vnu_pkg.sv
acf_vnu_lane.sv
acf_vnu.sv

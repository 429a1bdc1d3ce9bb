acf_bund_pkg.sv
acf_bund_ring.sv
acf_bund_lane.sv
acf_bund.sv

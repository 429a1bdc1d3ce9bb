acf_mem_rings_pkg.sv
acf_mem_ring.sv
acf_mem_taps.sv
acf_mem_ring_issue.sv
acf_mem_ring_inject.sv
acf_mem_ring_ctl.sv
acf_mem_rings.sv

acf_mlgd_pkg.sv
acf_mlgd_popcount.sv
acf_mlgd_ring.sv
acf_mlgd_fill.sv
acf_mlgd_line_taps.sv
acf_mlgd_bundles.sv
acf_mlgd_step1.sv
acf_mlgd_bit_votes.sv
acf_mlgd_step2.sv
acf_mlgd_realign.sv
acf_mlgd.sv

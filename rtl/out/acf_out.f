acf_out_track_pkg.sv
acf_out_track.sv
acf_out_regs.sv
acf_out.sv

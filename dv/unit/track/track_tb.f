../../../rtl/pkg/acf_pkg.sv
../../../rtl/if/acf_track_if.sv
../../../rtl/out/acf_out_track_pkg.sv
../../../rtl/out/acf_out_track.sv
../../../rtl/chk/acf_out_track_chk.sv
track_tb.sv

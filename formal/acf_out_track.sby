[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
prove: depth 3

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top acf_out_track_formal -F track.f
prep -top acf_out_track_formal

[file track.f]
acf_pkg.sv
acf_track_if.sv
acf_out_track_pkg.sv
acf_out_track.sv
acf_out_track_formal.sv

[files]
../rtl/pkg/acf_pkg.sv
../rtl/if/acf_track_if.sv
../rtl/out/acf_out_track_pkg.sv
../rtl/out/acf_out_track.sv
acf_out_track_formal.sv

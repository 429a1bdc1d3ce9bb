# M100: acf_out_track, where the clamp of a value equal to a written bound returns that bound either way. The
# tracker's bound is an interface, so both sides are read through a wrapper with flat ports. The bounds and the
# clamp candidates stay out of the matching, so that each partition holds a bound together with its negation.
[gold]
read_slang --empty-blackboxes -F gold/rtl/acf_rtl.f gold/dv/mutants/eqy/acf_out_track_flat.sv --top acf_out_track_flat

[gate]
read_slang --empty-blackboxes -F gate/rtl/acf_rtl.f gate/dv/mutants/eqy/acf_out_track_flat.sv --top acf_out_track_flat

[script]
prep -top acf_out_track_flat
flatten
memory_map

[match acf_out_track_flat]
gold-nomatch u_track.held_high
gate-nomatch u_track.held_high
gold-nomatch u_track.held_low
gate-nomatch u_track.held_low
gold-nomatch u_track.written_high
gate-nomatch u_track.written_high
gold-nomatch u_track.written_low
gate-nomatch u_track.written_low
gold-nomatch u_track.offset_stored
gate-nomatch u_track.offset_stored
gold-nomatch u_track.offset_raised
gate-nomatch u_track.offset_raised
gold-nomatch u_track.offset_lowered
gate-nomatch u_track.offset_lowered
gold-nomatch u_track.stay
gate-nomatch u_track.stay
gold-nomatch u_track.up
gate-nomatch u_track.up
gold-nomatch u_track.down
gate-nomatch u_track.down
gold-nomatch u_track.up_at_bound
gate-nomatch u_track.up_at_bound
gold-nomatch u_track.down_at_bound
gate-nomatch u_track.down_at_bound
gold-nomatch u_track.written
gate-nomatch u_track.written

[strategy sat]
use sat
depth 1

# M100: acf_out_track, where the clamp of a value equal to a written bound returns that bound either way. The
# bounds and the clamp candidates stay out of the matching, so that each partition holds a bound together with its
# negation.
[gold]
read_slang --allow-toplevel-iface-ports --empty-blackboxes -F gold/rtl/acf_rtl.f --top acf_out_track

[gate]
read_slang --allow-toplevel-iface-ports --empty-blackboxes -F gate/rtl/acf_rtl.f --top acf_out_track

[script]
prep -top acf_out_track
flatten
memory_map

[match acf_out_track]
gold-nomatch held_high
gate-nomatch held_high
gold-nomatch held_low
gate-nomatch held_low
gold-nomatch written_high
gate-nomatch written_high
gold-nomatch written_low
gate-nomatch written_low
gold-nomatch offset_stored
gate-nomatch offset_stored
gold-nomatch offset_raised
gate-nomatch offset_raised
gold-nomatch offset_lowered
gate-nomatch offset_lowered
gold-nomatch stay
gate-nomatch stay
gold-nomatch up
gate-nomatch up
gold-nomatch down
gate-nomatch down
gold-nomatch up_at_bound
gate-nomatch up_at_bound
gold-nomatch down_at_bound
gate-nomatch down_at_bound
gold-nomatch written
gate-nomatch written

[strategy sat]
use sat
depth 1

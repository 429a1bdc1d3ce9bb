# M100: acf_out_track, where the clamp of a value equal to a written bound returns that bound either way
[gold]
read_slang --empty-blackboxes -F gold/rtl/acf_rtl.f --top acf_out_track

[gate]
read_slang --empty-blackboxes -F gate/rtl/acf_rtl.f --top acf_out_track

[script]
prep -top acf_out_track
flatten
memory_map

[strategy sat]
use sat
depth 1

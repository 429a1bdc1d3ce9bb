# M58: acf_line_lane, the only user of merge_partials, against the planted fault in the package
[gold]
read_slang --empty-blackboxes -F gold/rtl/acf_rtl.f --top acf_line_lane

[gate]
read_slang --empty-blackboxes -F gate/rtl/acf_rtl.f --top acf_line_lane

[script]
prep -top acf_line_lane
flatten
memory_map

[strategy sat]
use sat
depth 1

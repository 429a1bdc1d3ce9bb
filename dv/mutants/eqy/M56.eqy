# M56: acf_line_lane, the module that holds the line, against its planted fault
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

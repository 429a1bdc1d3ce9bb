# M104: acf_vnu_lane, where a super value of exactly 63 is capped to 63 either way
[gold]
read_slang --empty-blackboxes -F gold/rtl/acf_rtl.f --top acf_vnu_lane

[gate]
read_slang --empty-blackboxes -F gate/rtl/acf_rtl.f --top acf_vnu_lane

[script]
prep -top acf_vnu_lane
flatten
memory_map

[strategy sat]
use sat
depth 1

# M103: acf_vnu_lane, where a product equal to the threshold scales to the bound itself, so both compares give
# the same term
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

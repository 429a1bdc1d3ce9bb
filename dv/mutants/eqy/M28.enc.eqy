# M28: acf_enc, the other unit that divides with acf_div_step
[gold]
read_slang --allow-toplevel-iface-ports --empty-blackboxes -Wno-index-oob -F gold/rtl/acf_rtl.f --top acf_enc

[gate]
read_slang --allow-toplevel-iface-ports --empty-blackboxes -Wno-index-oob -F gate/rtl/acf_rtl.f --top acf_enc

[script]
prep -top acf_enc
flatten
memory_map

[strategy sat]
use sat
depth 1

# M28: acf_syn against the same unit with the planted fault
[gold]
read_slang --allow-toplevel-iface-ports --empty-blackboxes -Wno-index-oob -F gold/rtl/acf_rtl.f --top acf_syn

[gate]
read_slang --allow-toplevel-iface-ports --empty-blackboxes -Wno-index-oob -F gate/rtl/acf_rtl.f --top acf_syn

[script]
prep -top acf_syn
flatten
memory_map

[strategy sat]
use sat
depth 1

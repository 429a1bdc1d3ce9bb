# M29: acf_jobq against the same unit with the planted fault
[gold]
read_slang --allow-toplevel-iface-ports --empty-blackboxes -F gold/rtl/acf_rtl.f --top acf_jobq

[gate]
read_slang --allow-toplevel-iface-ports --empty-blackboxes -F gate/rtl/acf_rtl.f --top acf_jobq

[script]
prep -top acf_jobq
flatten
memory_map

[strategy sat]
use sat
depth 1

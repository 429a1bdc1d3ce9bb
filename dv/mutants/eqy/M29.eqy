# M29: acf_jobq_pending, the module that holds the line, against its planted fault
[gold]
read_slang --allow-toplevel-iface-ports --empty-blackboxes -F gold/rtl/acf_rtl.f --top acf_jobq_pending

[gate]
read_slang --allow-toplevel-iface-ports --empty-blackboxes -F gate/rtl/acf_rtl.f --top acf_jobq_pending

[script]
prep -top acf_jobq_pending
flatten
memory_map

[strategy sat]
use sat
depth 1

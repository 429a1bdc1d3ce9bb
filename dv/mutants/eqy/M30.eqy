# M30: acf_mlgd against the same unit with the planted fault
[gold]
read_slang --allow-toplevel-iface-ports --empty-blackboxes  -F gold/rtl/acf_rtl.f --top acf_mlgd

[gate]
read_slang --allow-toplevel-iface-ports --empty-blackboxes  -F gate/rtl/acf_rtl.f --top acf_mlgd

[script]
prep -top acf_mlgd
flatten
memory_map

[collect *]
group *

[strategy sby]
use sby
depth 2
engine abc pdr

# M23: acf_out against its mutant, both started from their reset state. The fault changes only the
# reset value of started, so started, state and streaming stay out of the matching, and the partitions that
# read them are proved by PDR from the state reached through reset.
[gold]
read_slang --allow-toplevel-iface-ports --empty-blackboxes -F gold/rtl/acf_rtl.f --top acf_out
prep -top acf_out
flatten
memory_map
sim -clock clk -resetn rst_n -rstlen 2 -n 2 -zinit -w acf_out

[gate]
read_slang --allow-toplevel-iface-ports --empty-blackboxes -F gate/rtl/acf_rtl.f --top acf_out
prep -top acf_out
flatten
memory_map
sim -clock clk -resetn rst_n -rstlen 2 -n 2 -zinit -w acf_out

[match acf_out]
gold-nomatch started
gate-nomatch started
gold-nomatch state
gate-nomatch state
gold-nomatch streaming
gate-nomatch streaming

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
xprop off

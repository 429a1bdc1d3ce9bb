# M52: acf_syn against its planted fault. The fault loads check_job, check_attempt, check_count and check_up in
# more cycles, so the check stage stays out of the matching and the partitions that read it are proved
# by PDR. Both
# sides start with every register at zero, which is the state after reset, because every reset value in
# the unit is zero. The dividers hold no part of the fault and stay black boxes, whose pins are compared.
[gold]
read_slang --allow-toplevel-iface-ports --empty-blackboxes --best-effort-hierarchy -F gold/rtl/acf_rtl.f --top acf_syn
hierarchy -top acf_syn
blackbox acf_div_codes$*
setattr -set keep 1 t:acf_div_codes$*
hierarchy -top acf_syn
prep -top acf_syn
flatten
memory_map
zinit -all

[gate]
read_slang --allow-toplevel-iface-ports --empty-blackboxes --best-effort-hierarchy -F gate/rtl/acf_rtl.f --top acf_syn
hierarchy -top acf_syn
blackbox acf_div_codes$*
setattr -set keep 1 t:acf_div_codes$*
hierarchy -top acf_syn
prep -top acf_syn
flatten
memory_map
zinit -all

[match acf_syn]
gold-nomatch *check_valid
gate-nomatch *check_valid
gold-nomatch *check_job
gate-nomatch *check_job
gold-nomatch *check_attempt
gate-nomatch *check_attempt
gold-nomatch *check_count
gate-nomatch *check_count
gold-nomatch *check_up
gate-nomatch *check_up

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
xprop off

# M30: acf_mlgd_step1, the module holding the line, against its mutant
[gold]
read_slang -F gold/rtl/acf_rtl.f --top acf_mlgd_step1

[gate]
read_slang -F gate/rtl/acf_rtl.f --top acf_mlgd_step1

[script]
prep -top acf_mlgd_step1
flatten

# One partition per signal family, which keeps the number of partitions small
[collect *]
group u_taps.*
group u_ring.*
group u_bundles.*
group ring*
group received*
group line_error*
group line_parity*
group lane_parity*

[strategy sby]
use sby
depth 2
engine smtbmc yices

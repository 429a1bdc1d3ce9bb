# M48: acf_line against the same unit with the planted fault. The lanes hold no part of the fault and
# stay black boxes, whose pins are compared.
[gold]
read_slang --allow-toplevel-iface-ports --empty-blackboxes --best-effort-hierarchy --no-implicit-memories -Wno-index-oob -F gold/rtl/acf_rtl.f --top acf_line

[gate]
read_slang --allow-toplevel-iface-ports --empty-blackboxes --best-effort-hierarchy --no-implicit-memories -Wno-index-oob -F gate/rtl/acf_rtl.f --top acf_line

[script]
hierarchy -top acf_line
blackbox acf_line_lane$*
setattr -set keep 1 t:acf_line_lane$*
hierarchy -top acf_line
prep -top acf_line
flatten
memory_map

# One partition per tap and message vector rather than one per bit
[collect *]
group tap_values*
group held_taps*
group tap_group*
group msg_group*
group msg.msg*

[strategy sat]
use sat
depth 1

# M02: acf_mem against the same unit with the planted fault
[gold]
read_slang --allow-toplevel-iface-ports --empty-blackboxes --best-effort-hierarchy -Wno-index-oob -F gold/rtl/acf_rtl.f gold/syn/macros/RM_IHPSG13_2P_256x32_c2_bm_bist.sv --top acf_mem

[gate]
read_slang --allow-toplevel-iface-ports --empty-blackboxes --best-effort-hierarchy -Wno-index-oob -F gate/rtl/acf_rtl.f gold/syn/macros/RM_IHPSG13_2P_256x32_c2_bm_bist.sv --top acf_mem

[script]
hierarchy -top acf_mem
blackbox acf_mem_rings$*
setattr -set keep 1 t:RM_IHPSG13_2P_256x32_c2_bm_bist t:acf_mem_rings$*
hierarchy -top acf_mem
prep -top acf_mem
flatten
memory_map

[strategy sat]
use sat
depth 1

# M02: acf_mem against the same unit with the planted fault
[gold]
read_slang --allow-toplevel-iface-ports --empty-blackboxes -Wno-index-oob -F gold/rtl/acf_rtl.f gold/syn/macros/RM_IHPSG13_2P_256x32_c2_bm_bist.sv --top acf_mem

[gate]
read_slang --allow-toplevel-iface-ports --empty-blackboxes -Wno-index-oob -F gate/rtl/acf_rtl.f gold/syn/macros/RM_IHPSG13_2P_256x32_c2_bm_bist.sv --top acf_mem

[script]
setattr -set keep 1 t:RM_IHPSG13_2P_256x32_c2_bm_bist
prep -top acf_mem
flatten
memory_map

[strategy sat]
use sat
depth 1

-F acf_mem_rings.f
acf_sram_2p.sv
acf_mem_pack.sv
acf_mem.sv

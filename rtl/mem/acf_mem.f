acf_sram_2p.sv
acf_mem.sv

acf_soft_skid.sv
acf_soft_ingress.sv
acf_soft_load_fetch.sv
acf_soft_load.sv
acf_soft.sv

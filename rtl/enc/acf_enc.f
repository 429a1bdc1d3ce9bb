acf_enc.sv

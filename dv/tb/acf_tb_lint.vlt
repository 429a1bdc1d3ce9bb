`verilator_config
// The scoreboard, flash model and command agent keep their bookkeeping in clocked processes with
// blocking assignments on purpose, so each edge's events are applied in a fixed order
lint_off -rule BLKSEQ -file "*dv/tb/acf_tb_*.sv"
// Table indices are int, wider than the tables they index
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/acf_tb*.sv" -match "Bits of *"
// FORCE_OFFSET forces and releases stored offset bits of the tracker from the testbench, which
// lint reports as a second writer at the always_ff that stores them
lint_off -rule MULTIDRIVEN -file "*rtl/out/acf_out_track.sv" -match "*'offset_code_q'*"

acf_tb_tracker.sv
acf_tb_tracker_test.sv

acf_tb_clock.sv
acf_tb_apb_master.sv
acf_tb_cmd_agent.sv
acf_tb_cpl_agent.sv
acf_tb_axis_sink.sv
acf_tb_flash.sv
acf_tb_tracker.sv
acf_tb_scoreboard.sv
acf_tb_port_checker.sv
acf_tb.sv

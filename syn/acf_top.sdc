# Acanthus-FEC timing constraints: one 80 MHz clock
set clock_period 12.5
set input_max [expr {0.25 * $clock_period}]
set input_min 0.4
set output_max [expr {0.25 * $clock_period}]

# Outputs hold for 0.4 ns after the clock edge at clk, the same 0.4 ns that input_min assumes at every
# input. That is the largest D-pin hold time of the PDK's flip-flops, 0.315 ns at the slow corner and
# 0.161 ns at the fast one (both at the tables' 2.5 ns slews), plus 0.085 ns of clock skew for the receiver.
set output_min -0.4

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs

# Clock and port timing, ASAP7 (times in ps)

set clock_period 2604
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min 50
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

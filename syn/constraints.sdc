# Clock and port timing, ASAP7 (times in ps)

set clock_period 2604
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min 50
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports clk]

# Time the ports against a virtual clock whose source latency stands for the
# clock tree insertion delay of the neighbouring units, because the flops
# outside the port share this clock tree. A balanced top-level tree gives them
# about the insertion delay of this unit's own flops, so config.mk sets the
# value per unit from its measured tree. Without it an input that reaches a
# flop or macro directly races the whole tree and hold repair runs out of
# buffers.
if {![info exists ::env(CW_PORT_LATENCY)]} {
  error "CW_PORT_LATENCY is not set"
}
set port_clock_latency $::env(CW_PORT_LATENCY)
create_clock -name clk_io -period $clock_period
set_clock_latency -source $port_clock_latency [get_clocks clk_io]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

set_input_delay -clock clk_io -max $input_delay_max $data_inputs
set_input_delay -clock clk_io -min $input_delay_min $data_inputs
set_output_delay -clock clk_io -max $output_delay_max [all_outputs]
set_output_delay -clock clk_io -min $output_delay_min [all_outputs]

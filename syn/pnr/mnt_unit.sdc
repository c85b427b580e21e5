# one clock at 400 MHz, times in ps as the ASAP7 libraries use
set clock_period 2500
set io_max [expr {0.30 * $clock_period}]
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# every other port is a register of a neighbouring unit, the reset included
set unit_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max $io_max $unit_inputs
set_input_delay -clock clk -min $io_min $unit_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

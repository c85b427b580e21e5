# one clock at 400 MHz, times in ps as the ASAP7 libraries use
set clock_period 2500
set io_max [expr {0.30 * $clock_period}]
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]

# ports are timed against the registers of the neighbouring units, which sit behind a clock tree
# like this block's own. A virtual clock stands for them, so that the router can give it the
# latency of the tree and hold is not padded on every port for the insertion delay.
create_clock -name clk_port -period $clock_period
set_clock_uncertainty 50 [get_clocks {clk clk_port}]

# every other port, the reset included
set unit_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk_port -max $io_max $unit_inputs
set_input_delay -clock clk_port -min $io_min $unit_inputs
set_output_delay -clock clk_port -max $io_max [all_outputs]
set_output_delay -clock clk_port -min $io_min [all_outputs]

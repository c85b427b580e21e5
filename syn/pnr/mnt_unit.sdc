# one clock at 400 MHz, times in ps as the ASAP7 libraries use
set clock_period 2500
set io_max [expr {0.30 * $clock_period}]
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# ports are timed against the registers of the neighbouring units, which sit behind a clock tree
# like this block's own. The port delays therefore count from the clock at one of the block's flops,
# at each corner, so that hold is not padded on every port for the insertion delay.
set reference {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference [list -reference_pin $pin]
    break
  }
}

# every other port, the reset included
set unit_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max $io_max {*}$reference $unit_inputs
set_input_delay -clock clk -min $io_min {*}$reference $unit_inputs
set_output_delay -clock clk -max $io_max {*}$reference [all_outputs]
set_output_delay -clock clk -min $io_min {*}$reference [all_outputs]

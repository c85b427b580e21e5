# one clock at 400 MHz, times in ps as the ASAP7 libraries use
set clock_period 2500
set io_max [expr {0.30 * $clock_period}]
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# the ports face registers of the system around the block, which sit behind a clock tree like the
# block's own. Their delays therefore count from the clock at one of the block's flops, at each
# corner, so that hold is not padded on every port for the insertion delay.
set reference {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference [list -reference_pin $pin]
    break
  }
}

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]
set_input_delay -clock clk -max $io_max {*}$reference $data_inputs
set_input_delay -clock clk -min $io_min {*}$reference $data_inputs
set_output_delay -clock clk -max $io_max {*}$reference [all_outputs]
set_output_delay -clock clk -min $io_min {*}$reference [all_outputs]

# system side of the ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y -input_transition_rise 50 \
  -input_transition_fall 50 $data_inputs
set_load -pin_load 2.0 [all_outputs]
set_load -wire_load 4.0 [all_outputs]
# the libraries put no transition limit on a port, so the outputs get the 320 ps of a cell input
set_max_transition 320 [all_outputs]

set_input_delay -clock clk -max $io_max {*}$reference [get_ports rst_ni]
set_input_delay -clock clk -min $io_min {*}$reference [get_ports rst_ni]

# rst_ni reaches only the clear pins of the two synchronizer flops, which take it asynchronously
# and release it two edges later, so its own edge has no timing to meet. The synchronized reset
# behind them is timed at every flop for recovery and removal.
set_false_path -from [get_ports rst_ni]

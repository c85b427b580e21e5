# one clock at 400 MHz, times in ps as the ASAP7 libraries use
set clock_period 2500
set io_max [expr {0.30 * $clock_period}]
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max $io_max $inputs
set_input_delay -clock clk -min $io_min $inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# system side of the ports, as in the layout. rst_ni has no driving cell, because its net is
# buffered only in the layout.
set data_inputs [lsearch -inline -all -not -exact $inputs [get_ports rst_ni]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y -input_transition_rise 50 \
  -input_transition_fall 50 $data_inputs
set_load -pin_load 2.0 [all_outputs]
set_load -wire_load 4.0 [all_outputs]
set_max_transition 320 [all_outputs]

# the reset is released through the synchronizer, its input is asynchronous
set_false_path -from [get_ports rst_ni]

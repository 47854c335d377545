# Humpback-BP timing constraints, single 80 MHz clock

set clk_period 12.5
set clk_port_name clk

# ideal clock margins until clock tree synthesis
set clk_setup_uncertainty 0.25
set clk_hold_uncertainty 0.05

# port budgets in ns
set input_delay_max 3.75
set input_delay_min 0.5
set output_delay_max 3.75
set output_delay_min -0.1

# port environment
set port_driver_cell sg13g2_buf_2
set port_driver_pin X
set port_load 0.01

create_clock -name clk -period $clk_period [get_ports $clk_port_name]
set_clock_uncertainty -setup $clk_setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $clk_hold_uncertainty [get_clocks clk]

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

set_driving_cell -lib_cell $port_driver_cell -pin $port_driver_pin $data_inputs
set_load $port_load [all_outputs]

# At the top the reset port only reaches the two-flop synchronizer, whose
# release is resynchronized, so the port itself is left untimed. An engine
# alone keeps the timed reset it gets from the synchronizer.
if { [current_design] eq "hb_top" } {
  set_false_path -from [get_ports rst_n]
}

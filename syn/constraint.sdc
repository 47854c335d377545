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

# The flops behind the ports sit on the block's own clock tree, which has a
# different insertion delay at each corner (in the layouts of make pnr about
# 1.3 ns fast and 1.8 ns slow in hb_cnu). Port delays are therefore taken
# against the clock as it arrives at one flop of the block (-reference_pin):
# before clock tree synthesis that is the ideal clock, after it the
# propagated clock of that corner, so each corner's setup and hold checks
# use that corner's own tree rather than one bound for both.
create_clock -name clk -period $clk_period [get_ports $clk_port_name]
set_clock_uncertainty -setup $clk_setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $clk_hold_uncertainty [get_clocks clk]

set reg_clock_pins {}
foreach pin [all_registers -clock_pins] {
  lappend reg_clock_pins [get_full_name $pin]
}
set port_ref_pin [get_pins [lindex [lsort $reg_clock_pins] 0]]

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock clk -reference_pin $port_ref_pin $data_inputs
set_input_delay -min $input_delay_min -clock clk -reference_pin $port_ref_pin $data_inputs
set_output_delay -max $output_delay_max -clock clk -reference_pin $port_ref_pin [all_outputs]
set_output_delay -min $output_delay_min -clock clk -reference_pin $port_ref_pin [all_outputs]

set_driving_cell -lib_cell $port_driver_cell -pin $port_driver_pin $data_inputs
set_load $port_load [all_outputs]

# At the top the reset port only reaches the two-flop synchronizer, whose
# release is resynchronized, so the port itself is left untimed. An engine
# alone keeps the timed reset it gets from the synchronizer.
if { [current_design] eq "hb_top" } {
  set_false_path -from [get_ports rst_n]
}

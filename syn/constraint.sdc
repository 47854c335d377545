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

# The port flops sit on the block's own clock tree, so port delays are taken
# against a virtual clock with that tree's insertion delay. The early and late
# values bound what the layouts of make pnr measured, 1.33 ns (fast corner)
# and 1.83 ns (slow corner) in hb_cnu and 0.90 ns and 1.30 ns in hb_ing_ram.
# Other tops take the hb_cnu values.
if { [current_design] eq "hb_ing_ram" } {
  set io_latency_early 0.8
  set io_latency_late 1.4
} else {
  set io_latency_early 1.2
  set io_latency_late 2.0
}

create_clock -name clk -period $clk_period [get_ports $clk_port_name]
create_clock -name clk_io -period $clk_period
set_clock_latency -source -early $io_latency_early [get_clocks clk_io]
set_clock_latency -source -late $io_latency_late [get_clocks clk_io]
set_clock_uncertainty -setup $clk_setup_uncertainty [get_clocks {clk clk_io}]
set_clock_uncertainty -hold $clk_hold_uncertainty [get_clocks {clk clk_io}]

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock clk_io $data_inputs
set_input_delay -min $input_delay_min -clock clk_io $data_inputs
set_output_delay -max $output_delay_max -clock clk_io [all_outputs]
set_output_delay -min $output_delay_min -clock clk_io [all_outputs]

set_driving_cell -lib_cell $port_driver_cell -pin $port_driver_pin $data_inputs
set_load $port_load [all_outputs]

# At the top the reset port only reaches the two-flop synchronizer, whose
# release is resynchronized, so the port itself is left untimed. An engine
# alone keeps the timed reset it gets from the synchronizer.
if { [current_design] eq "hb_top" } {
  set_false_path -from [get_ports rst_n]
}

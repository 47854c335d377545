// Coverage build settings
`verilator_config

// Count lines and branches of the RTL only. The testbench, the checkers and
// the cover points would otherwise add counters to every cycle of every run
// for figures that the report never reads. Their cover statements and
// covergroups are user coverage, which this leaves on.
coverage_off -file "*dv/*"
coverage_off -file "*_port_cov.sv"
coverage_off -file "*verilated_std.sv"

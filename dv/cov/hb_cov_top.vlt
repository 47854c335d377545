// Top-level coverage build settings
`verilator_config

// The engine units are measured on the engine testbench, which runs every
// engine case. Their lines and branches are not counted here, because four
// engines of counters doubled the top-level runs and the build for figures
// that the engine testbench gives alone. Their port toggle points and
// covergroups stay on.
coverage_off -file "*rtl/eng/*"

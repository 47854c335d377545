// Lint waivers for the shipped build lists, each with its reason above it
`verilator_config

// Every module includes the shared localparam headers whole and uses only a
// few of their names. A file pattern does not reach text pulled in by an
// include, so the waiver matches the shared HB_ prefix in the message.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'HB_*"


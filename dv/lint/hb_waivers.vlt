// Lint waivers for the shipped build lists, each with its reason above it
`verilator_config

// Every module includes the shared localparam headers whole and uses only a
// few of their names. A file pattern does not reach text pulled in by an
// include, so the waiver matches the shared HB_ prefix in the message.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'HB_*"

// The input mode bits leave the register file ahead of their readers (ingest
// and the context manager), so the top-level wire has no load until those
// are connected to it. This waiver goes when they are.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hb_top.v" -match "Signal is not used: 'cfg_soft'"

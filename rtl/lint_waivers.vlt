`verilator_config
// Lint waivers for the RTL. Each waiver names its rule and file and has
// the reason it is safe on the line above it.

// Every module includes the shared definitions and uses only a few of them.
// A file pattern does not reach text pulled in by `include, so the waiver
// matches the WTS_ prefix that only the include files use.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'WTS_*"

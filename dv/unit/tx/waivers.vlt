`verilator_config
// Shared include files declare every project constant in each module. The
// warning is reported against the including file, so the waiver names it.
lint_off -rule UNUSEDPARAM -file "rtl/tx/*"

`verilator_config
// Coverage scope

// Count the RTL only
coverage_off -file "dv/*"

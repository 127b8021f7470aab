`verilator_config
// Testbenches and bound checkers carry no coverage points, only the RTL is measured
coverage_off -file "*dv/*"

`verilator_config

// Only the RTL is counted: testbenches, checkers, cover monitors and macro models are left out
coverage_off -file "*dv/*"

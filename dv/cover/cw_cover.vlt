`verilator_config

// Count line and branch points in the RTL only
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/checkers/*"
coverage_off -file "*dv/cover/*"

`verilator_config

// TESTBENCH
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/tests/*"
coverage_off -file "*/dv/checkers/*"
coverage_off -file "*/dv/engine_tb/*"
coverage_off -file "*/formal/*"
coverage_off -file "*/dv/rf_tb/*"

`verilator_config

// testbenches and assertion checkers
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/checkers/sfh_*_chk.sv"
coverage_off -file "*dv/checkers/sfh_*_bind.sv"

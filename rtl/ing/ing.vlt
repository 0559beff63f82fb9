`verilator_config

// the shared parameter file is included whole in every module, so most of its names go unused here
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'SFH_*"

`verilator_config
// the shared include defines every constant of the block and each unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*" -match "*'SFH_*"

`verilator_config

// the shared parameter files are included whole into every module, so most of their SFH_ names go unused in any one module
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'SFH_*"

`verilator_config

// the shared parameter file is included whole, and each module uses only part of it
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'SFH_*"

// summaries of the state bits are read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*sfh_spc.v" -match "*'spec_any'*"
lint_off -rule UNUSEDSIGNAL -file "*sfh_spc.v" -match "*'prov_any'*"
lint_off -rule UNUSEDSIGNAL -file "*sfh_spc.v" -match "*'l_sym'*"

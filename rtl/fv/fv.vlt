`verilator_config

// the shared parameter file is included whole, and each module uses only part of it
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'SFH_*"

// rounded and shifted products keep only their upper bits, and the top bits are zero by range
lint_off -rule UNUSEDSIGNAL -file "*sfh_fv_mprice.v" -match "*'norm_s5'*"
lint_off -rule UNUSEDSIGNAL -file "*sfh_fv_mprice.v" -match "*'newton'*"
lint_off -rule UNUSEDSIGNAL -file "*sfh_fv_mprice.v" -match "*'wprod'*"
lint_off -rule UNUSEDSIGNAL -file "*sfh_fv_mprice.v" -match "*'obs'*"
lint_off -rule UNUSEDSIGNAL -file "*sfh_fv_decay.v" -match "*'e01_sum'*"
lint_off -rule UNUSEDSIGNAL -file "*sfh_fv_decay.v" -match "*'e2_sum'*"
lint_off -rule UNUSEDSIGNAL -file "*sfh_fv_loop.v" -match "*'total'*"

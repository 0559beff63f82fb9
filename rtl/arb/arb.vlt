`verilator_config

// the shared include files define every width and code of the block, and each unit uses a part
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'SFH_*"

// frames are enabled at the ingress, so the arbiter only sees frames that were accepted
lint_off -rule UNUSEDSIGNAL -file "*sfh_arb.v" -match "Signal is not used: 'cfg_enable'"

// the issue credit keeps the output queue from filling, so its full flag is left open
lint_off -rule PINCONNECTEMPTY -file "*sfh_arb_xfer.v" -match "*'full'"

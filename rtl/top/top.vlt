`verilator_config
// lines A and B have no backpressure, so the ready outputs of their ingress instances are left open
lint_off -rule PINCONNECTEMPTY -file "*/sfh_top.v" -match "*s_tready*"

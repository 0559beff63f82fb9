`verilator_config
// lines A and B have no backpressure, so the ready outputs of their ingress instances are left open
lint_off -rule PINCONNECTEMPTY -file "*/sfh_top.v" -match "*s_tready*"
// the single-line build has no line B ingress, so the arbiter's line B read controls are left open
lint_off -rule UNUSEDSIGNAL -file "*/sfh_top.v" -match "*b_hd_pop*"
lint_off -rule UNUSEDSIGNAL -file "*/sfh_top.v" -match "*b_rd_*"

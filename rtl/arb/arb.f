rtl/arb/sfh_arb_sel.v
rtl/arb/sfh_arb_gaps.v
rtl/arb/sfh_arb.v

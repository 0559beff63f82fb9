rtl/arb/sfh_arb_sel.v
rtl/arb/sfh_arb_req.v
rtl/arb/sfh_arb_map.v
rtl/arb/sfh_arb_gaps.v
rtl/arb/sfh_arb_keep.v
rtl/arb/sfh_arb_xfer.v
rtl/arb/sfh_arb_run.v
rtl/arb/sfh_arb_seq.v
rtl/arb/sfh_arb.v

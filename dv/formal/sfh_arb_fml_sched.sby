[tasks]
prove
prove_timed
cover

[options]
prove: mode prove
prove: depth 4
prove_timed: mode prove
prove_timed: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
prove: read_slang -DFORMAL sfh_arb_req.v sfh_arb_fml_sched.sv --top sfh_arb_fml_sched
prove_timed: read_slang -DFORMAL -DSCHED_TIMED sfh_arb_req.v sfh_arb_fml_sched.sv --top sfh_arb_fml_sched
cover: read_slang -DFORMAL sfh_arb_req.v sfh_arb_fml_sched.sv --top sfh_arb_fml_sched
prep -top sfh_arb_fml_sched

[files]
../../rtl/include/sfh_params.vh
../../rtl/arb/sfh_arb_req.v
sfh_arb_fml_sched.sv

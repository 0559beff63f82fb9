[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
bmc: depth 20
cover: depth 20

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL sfh_fifo.v sfh_arb_sel.v sfh_arb_req.v sfh_arb_map.v sfh_arb_gaps.v sfh_arb_keep.v sfh_arb_xfer.v sfh_arb_run.v sfh_arb_seq.v sfh_arb.v sfh_arb_fml_head.sv sfh_arb_fml_env.sv sfh_arb_fml_order.sv --top sfh_arb_fml_order
prep -top sfh_arb_fml_order
bmc: flatten
bmc: memory_map
bmc: techmap
bmc: setundef -undriven -anyseq
bmc: setundef -anyseq

[files]
../../rtl/include/sfh_params.vh
../../rtl/common/sfh_fifo.v
../../rtl/arb/sfh_arb_sel.v
../../rtl/arb/sfh_arb_req.v
../../rtl/arb/sfh_arb_map.v
../../rtl/arb/sfh_arb_gaps.v
../../rtl/arb/sfh_arb_keep.v
../../rtl/arb/sfh_arb_xfer.v
../../rtl/arb/sfh_arb_run.v
../../rtl/arb/sfh_arb_seq.v
../../rtl/arb/sfh_arb.v
sfh_arb_fml_head.sv
sfh_arb_fml_env.sv
sfh_arb_fml_order.sv

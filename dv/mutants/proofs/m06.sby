[options]
mode prove
depth 4

[engines]
smtbmc boolector

[script]
read_verilog -sv sfh_fifo.v gold_sel.v gold_req.v gold_map.v gold_gaps.v gold_keep.v gold_xfer.v gold_run.v gold_seq.v gold_arb.v
prep -top sfh_arb
flatten
expose w:u_gaps.gap_state w:u_gaps.fill_mask
rename sfh_arb m06_arb
design -stash arb
read_verilog -sv -lib gold_map.v
read_verilog -sv gold_req.v gold_gaps.v
prep -top sfh_arb_gaps
flatten
expose -evert t:sfh_arb_map
expose -dff
rename sfh_arb_gaps m06_gold
design -stash gold
read_verilog -sv -lib gate_map.v
read_verilog -sv gate_req.v gate_gaps.v
prep -top sfh_arb_gaps
flatten
expose -evert t:sfh_arb_map
expose -dff
rename sfh_arb_gaps m06_gate
design -copy-from gold -as m06_gold m06_gold
design -copy-from arb -as m06_arb m06_arb
read_verilog -formal m06.sv
prep -top m06_top
flatten
setundef -undriven -anyseq

[files]
sfh_params.vh gold/rtl/include/sfh_params.vh
gold_map.v gold/rtl/arb/sfh_arb_map.v
gold_req.v gold/rtl/arb/sfh_arb_req.v
gold_gaps.v gold/rtl/arb/sfh_arb_gaps.v
sfh_fifo.v gold/rtl/common/sfh_fifo.v
gold_sel.v gold/rtl/arb/sfh_arb_sel.v
gold_keep.v gold/rtl/arb/sfh_arb_keep.v
gold_xfer.v gold/rtl/arb/sfh_arb_xfer.v
gold_run.v gold/rtl/arb/sfh_arb_run.v
gold_seq.v gold/rtl/arb/sfh_arb_seq.v
gold_arb.v gold/rtl/arb/sfh_arb.v
gate_map.v gate/rtl/arb/sfh_arb_map.v
gate_req.v gate/rtl/arb/sfh_arb_req.v
gate_gaps.v gate/rtl/arb/sfh_arb_gaps.v
m06.sv

[options]
mode prove
depth 4

[engines]
smtbmc boolector

[script]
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
read_verilog -formal m06.sv
prep -top m06_top
flatten

[files]
sfh_params.vh gold/rtl/include/sfh_params.vh
gold_map.v gold/rtl/arb/sfh_arb_map.v
gold_req.v gold/rtl/arb/sfh_arb_req.v
gold_gaps.v gold/rtl/arb/sfh_arb_gaps.v
gate_map.v gate/rtl/arb/sfh_arb_map.v
gate_req.v gate/rtl/arb/sfh_arb_req.v
gate_gaps.v gate/rtl/arb/sfh_arb_gaps.v
m06.sv

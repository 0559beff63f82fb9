[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv gate_walk.v
prep -top sfh_ing_walk
expose -dff
rename sfh_ing_walk m20_gate_walk
design -stash gate
read_verilog -sv gold_walk.v
prep -top sfh_ing_walk
expose -dff
rename sfh_ing_walk m20_gold_walk
design -copy-from gate -as m20_gate_walk m20_gate_walk
read_verilog -sv sfh_ram_1r1w.v sfh_ing_hdr.v sfh_ing_store.v sfh_ing_desc.v sfh_ing.v
read_verilog -formal m20.sv
prep -top m20_top
flatten
memory_map
opt_clean
setundef -undriven -anyseq
techmap
opt -fast
setundef -anyseq

[files]
sfh_params.vh gold/rtl/include/sfh_params.vh
gold_walk.v gold/rtl/ing/sfh_ing_walk.v
gate_walk.v gate/rtl/ing/sfh_ing_walk.v
sfh_ram_1r1w.v gold/rtl/common/sfh_ram_1r1w.v
sfh_ing_hdr.v gold/rtl/ing/sfh_ing_hdr.v
sfh_ing_store.v gold/rtl/ing/sfh_ing_store.v
sfh_ing_desc.v gold/rtl/ing/sfh_ing_desc.v
sfh_ing.v gold/rtl/ing/sfh_ing.v
m20.sv

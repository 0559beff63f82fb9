[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_verilog -sv gold/sfh_ram_1r1w.v
read_verilog -sv -Igold gold/sfh_spc_walk.v gold/sfh_spc_decide.v
rename sfh_spc_walk gold_walk
rename sfh_spc_decide gold_decide
read_verilog -sv -Igate gate/sfh_spc_walk.v gate/sfh_spc_decide.v
rename sfh_spc_walk gate_walk
rename sfh_spc_decide gate_decide
hierarchy
proc
# the chase RAM of each walk becomes ports, with one read word for both
blackbox */u_chase %C
expose -evert -sep _ gold_walk/u_chase gate_walk/u_chase
delete A:blackbox sfh_ram_1r1w
opt_clean
# start from the reset state, with rst_n free in every cycle
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w gold_walk
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w gate_walk
read_verilog -sv -formal -Igold m13.v
hierarchy -top m13_miter
proc
flatten
opt_clean

[files]
gold/sfh_params.vh gold/rtl/include/sfh_params.vh
gold/sfh_ram_1r1w.v gold/rtl/common/sfh_ram_1r1w.v
gold/sfh_spc_walk.v gold/rtl/spc/sfh_spc_walk.v
gold/sfh_spc_decide.v gold/rtl/spc/sfh_spc_decide.v
gate/sfh_params.vh gate/rtl/include/sfh_params.vh
gate/sfh_spc_walk.v gate/rtl/spc/sfh_spc_walk.v
gate/sfh_spc_decide.v gate/rtl/spc/sfh_spc_decide.v
m13.v

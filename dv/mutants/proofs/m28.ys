# m28 changes only bit 0 of the loop adder's sum, which sfh_fv_loop never takes into fv_s18, so
# every register and output of the loop is proved equal with the sum itself left unmatched
read_verilog -sv -Igold/rtl/include gold/rtl/fv/sfh_fv_csa.v gold/rtl/fv/sfh_fv_prefix_add.v gold/rtl/fv/sfh_fv_loop.v
prep -top sfh_fv_loop
flatten
design -stash gold
read_verilog -sv -Igate/rtl/include gate/rtl/fv/sfh_fv_csa.v gate/rtl/fv/sfh_fv_prefix_add.v gate/rtl/fv/sfh_fv_loop.v
prep -top sfh_fv_loop
flatten
design -stash gate
design -copy-from gold -as gold sfh_fv_loop
design -copy-from gate -as gate sfh_fv_loop
equiv_make -blacklist m28.unmatched gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert

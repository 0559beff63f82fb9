rtl/fv/sfh_fv_recip_rom.v
rtl/fv/sfh_fv_csa.v
rtl/fv/sfh_fv_prefix_add.v
rtl/fv/sfh_fv_mprice.v
rtl/fv/sfh_fv_decay.v
rtl/fv/sfh_fv_loop.v
rtl/fv/sfh_fv.v

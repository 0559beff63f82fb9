rtl/common/sfh_rst_sync.v
rtl/common/sfh_ram_sp.v
rtl/common/sfh_ram_1r1w.v
rtl/common/sfh_fifo.v
rtl/common/sfh_cut_through_count.v

rtl/out/sfh_out_queue.v
rtl/out/sfh_out_walk.v
rtl/out/sfh_out_gate.v
rtl/out/sfh_out_cnt.v
rtl/out/sfh_out_regs.v
rtl/out/sfh_out.v

rtl/spc/sfh_spc_state.v
rtl/spc/sfh_spc_pick.v
rtl/spc/sfh_spc_walk.v
rtl/spc/sfh_spc_replay.v
rtl/spc/sfh_spc_frame.v
rtl/spc/sfh_spc_ahead.v
rtl/spc/sfh_spc_decide.v
rtl/spc/sfh_spc_mirror.v
rtl/spc/sfh_spc.v

bind sfh_spc_state sfh_cov_spc u_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .st_q      (st_q),
    .cv_q      (cv_q),
`ifndef SFH_NO_SPEC
    .wk_q      (wk_q),
`else
    .wk_q      ({SFH_NUM_SYMBOLS{1'b0}}),
`endif
    .wr_en     (wr_en),
    .wr_sym    (wr_sym),
    .wr_st     (wr_st),
    .flip_spec (flip_spec),
    .spec_any  (spec_any),
    .make_stale(make_stale),
    .scan_end  (scan_end),
    .l_load    (l_load),
    .l_addr    (l_addr)
);

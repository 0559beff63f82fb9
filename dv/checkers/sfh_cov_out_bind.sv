bind sfh_out sfh_cov_out u_cov (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_rec_tdata      (m_rec_tdata),
    .m_rec_tvalid     (m_rec_tvalid),
    .m_rec_tready     (m_rec_tready),
    .spc_walks_pending(spc_walks_pending),
    .psel             (psel),
    .penable          (penable),
    .pready           (pready),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .line_evt         (line_evt)
);

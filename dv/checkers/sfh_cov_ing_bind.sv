bind sfh_ing sfh_cov_ing #(
    .LINE(LINE)
) u_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .s_tvalid(s_tvalid),
    .s_tready(s_tready),
    .s_tlast (s_tlast),
    .s_tuser (s_tuser)
);

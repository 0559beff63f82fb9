bind sfh_arb_gaps sfh_cov_gap u_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .gap_state    (gap_state),
    .gap_first    (gap_first),
    .open_count   (open_count),
    .started      (u_req.started_q),
    .tries        ({u_req.tries_q[3], u_req.tries_q[2], u_req.tries_q[1], u_req.tries_q[0]}),
    .expired      (u_req.expired),
    .deadline     (u_req.deadline),
    .give_up      (give_up),
    .kill_oldest  (kill_oldest),
    .kill_all     (kill_all),
    .lost_push_ext(lost_push_ext),
    .fill_apply   (fill_apply),
    .fill_mask    (fill_mask),
    .fill_first   (fill_first)
);

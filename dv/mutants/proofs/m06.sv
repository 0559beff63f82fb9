// Both copies of sfh_arb_gaps come flattened with every register as an extra output, and with
// sfh_arb_map cut out, so its input ports are outputs here and its search_dist is one shared
// input. Every register and output must agree except below_q, which is compared only in the rows
// and columns of entries used since reset.
module m06_top (
    input wire clk,
    input wire rst_n,
    input wire [15:0] cfg_bwait,
    input wire [23:0] cfg_req_timeout,
    input wire [3:0] cfg_retry_limit,
    input wire [63:0] session,
    input wire [63:0] expected,
    input wire open_held,
    input wire [63:0] open_end,
    input wire held_close,
    input wire expire,
    input wire expire_lost,
    input wire fill_apply,
    input wire [3:0] fill_mask,
    input wire [3:0] fill_front,
    input wire [3:0] fill_back,
    input wire [63:0] fill_first,
    input wire [63:0] fill_fend,
    input wire [13:0] fill_skip,
    input wire search,
    input wire [12:0] search_from,
    input wire search_set,
    input wire kill_oldest,
    input wire kill_all,
    input wire [3:0] freeze,
    input wire report_take,
    input wire m_gap_tready,
    input wire lost_push_ext,
    input wire [63:0] lost_ext_first,
    input wire [63:0] lost_ext_last,
    input wire [13:0] u_map_search_dist
);

  localparam [1:0] GAP_FREE = 2'd0;

  wire [13:0] gold_search_dist;
  wire gold_report_valid;
  wire [1:0] gold_report_id;
  wire [1:0] gold_report_state;
  wire [63:0] gold_report_first;
  wire [47:0] gold_report_count;
  wire [7:0] gold_gap_state;
  wire [255:0] gold_gap_first;
  wire [255:0] gold_gap_end;
  wire [255:0] gold_gap_lim;
  wire [7:0] gold_gap_rank;
  wire [3:0] gold_gap_mixed;
  wire [3:0] gold_gap_narrow;
  wire gold_real_open;
  wire gold_held_open;
  wire [63:0] gold_held_end;
  wire gold_held_expired;
  wire gold_free_avail;
  wire gold_lost_open;
  wire [2:0] gold_open_count;
  wire [159:0] gold_m_gap_tdata;
  wire gold_m_gap_tvalid;
  wire [255:0] gold_lost_first;
  wire [255:0] gold_lost_last;
  wire [3:0] gold_lost_valid;
  wire gold_changed;
  wire gold_evt_requests;
  wire gold_evt_retries;
  wire gold_evt_lost;
  wire gold_u_map_search_set;
  wire [12:0] gold_u_map_search_from;
  wire gold_u_map_search;
  wire gold_u_map_rst_n;
  wire gold_u_map_clk;
  wire gold_u_map_change_set;
  wire [13:0] gold_u_map_change_len;
  wire [12:0] gold_u_map_change_first;
  wire gold_u_map_change;
  wire [3:0] gold_report_q;
  wire [3:0] gold_child_q;
  wire [3:0] gold_mixed_q;
  wire [3:0] gold_narrow_q;
  wire [15:0] gold_bwait_q;
  wire [3:0] gold_lost_valid_q;
  wire [1:0] gold_state_q_0;
  wire [1:0] gold_state_q_1;
  wire [1:0] gold_state_q_2;
  wire [1:0] gold_state_q_3;
  wire [63:0] gold_first_q_0;
  wire [63:0] gold_first_q_1;
  wire [63:0] gold_first_q_2;
  wire [63:0] gold_first_q_3;
  wire [63:0] gold_end_q_0;
  wire [63:0] gold_end_q_1;
  wire [63:0] gold_end_q_2;
  wire [63:0] gold_end_q_3;
  wire [3:0] gold_below_q_0;
  wire [3:0] gold_below_q_1;
  wire [3:0] gold_below_q_2;
  wire [3:0] gold_below_q_3;
  wire [63:0] gold_lost_first_q_0;
  wire [63:0] gold_lost_first_q_1;
  wire [63:0] gold_lost_first_q_2;
  wire [63:0] gold_lost_first_q_3;
  wire [63:0] gold_lost_last_q_0;
  wire [63:0] gold_lost_last_q_1;
  wire [63:0] gold_lost_last_q_2;
  wire [63:0] gold_lost_last_q_3;
  wire [63:0] gold_lim_q_0;
  wire [63:0] gold_lim_q_1;
  wire [63:0] gold_lim_q_2;
  wire [63:0] gold_lim_q_3;
  wire [1:0] gold_u_req_turn_q;
  wire [3:0] gold_u_req_tries_q_3;
  wire [3:0] gold_u_req_tries_q_2;
  wire [3:0] gold_u_req_tries_q_1;
  wire [3:0] gold_u_req_tries_q_0;
  wire [23:0] gold_u_req_timer_q_3;
  wire [23:0] gold_u_req_timer_q_2;
  wire [23:0] gold_u_req_timer_q_1;
  wire [23:0] gold_u_req_timer_q_0;
  wire [3:0] gold_u_req_started_q;
  wire [3:0] gold_u_req_run_q;
  wire gold_u_req_req_valid_q;
  wire [159:0] gold_u_req_req_data_q;
  wire [3:0] gold_u_req_pend_q;
  wire [3:0] gold_u_req_offered_q;
  wire [24:0] gold_u_req_life_q_3;
  wire [24:0] gold_u_req_life_q_2;
  wire [24:0] gold_u_req_life_q_1;
  wire [24:0] gold_u_req_life_q_0;
  wire [3:0] gold_u_req_laps_q_3;
  wire [3:0] gold_u_req_laps_q_2;
  wire [3:0] gold_u_req_laps_q_1;
  wire [3:0] gold_u_req_laps_q_0;

  wire [13:0] gate_search_dist;
  wire gate_report_valid;
  wire [1:0] gate_report_id;
  wire [1:0] gate_report_state;
  wire [63:0] gate_report_first;
  wire [47:0] gate_report_count;
  wire [7:0] gate_gap_state;
  wire [255:0] gate_gap_first;
  wire [255:0] gate_gap_end;
  wire [255:0] gate_gap_lim;
  wire [7:0] gate_gap_rank;
  wire [3:0] gate_gap_mixed;
  wire [3:0] gate_gap_narrow;
  wire gate_real_open;
  wire gate_held_open;
  wire [63:0] gate_held_end;
  wire gate_held_expired;
  wire gate_free_avail;
  wire gate_lost_open;
  wire [2:0] gate_open_count;
  wire [159:0] gate_m_gap_tdata;
  wire gate_m_gap_tvalid;
  wire [255:0] gate_lost_first;
  wire [255:0] gate_lost_last;
  wire [3:0] gate_lost_valid;
  wire gate_changed;
  wire gate_evt_requests;
  wire gate_evt_retries;
  wire gate_evt_lost;
  wire gate_u_map_search_set;
  wire [12:0] gate_u_map_search_from;
  wire gate_u_map_search;
  wire gate_u_map_rst_n;
  wire gate_u_map_clk;
  wire gate_u_map_change_set;
  wire [13:0] gate_u_map_change_len;
  wire [12:0] gate_u_map_change_first;
  wire gate_u_map_change;
  wire [3:0] gate_report_q;
  wire [3:0] gate_child_q;
  wire [3:0] gate_mixed_q;
  wire [3:0] gate_narrow_q;
  wire [15:0] gate_bwait_q;
  wire [3:0] gate_lost_valid_q;
  wire [1:0] gate_state_q_0;
  wire [1:0] gate_state_q_1;
  wire [1:0] gate_state_q_2;
  wire [1:0] gate_state_q_3;
  wire [63:0] gate_first_q_0;
  wire [63:0] gate_first_q_1;
  wire [63:0] gate_first_q_2;
  wire [63:0] gate_first_q_3;
  wire [63:0] gate_end_q_0;
  wire [63:0] gate_end_q_1;
  wire [63:0] gate_end_q_2;
  wire [63:0] gate_end_q_3;
  wire [3:0] gate_below_q_0;
  wire [3:0] gate_below_q_1;
  wire [3:0] gate_below_q_2;
  wire [3:0] gate_below_q_3;
  wire [63:0] gate_lost_first_q_0;
  wire [63:0] gate_lost_first_q_1;
  wire [63:0] gate_lost_first_q_2;
  wire [63:0] gate_lost_first_q_3;
  wire [63:0] gate_lost_last_q_0;
  wire [63:0] gate_lost_last_q_1;
  wire [63:0] gate_lost_last_q_2;
  wire [63:0] gate_lost_last_q_3;
  wire [63:0] gate_lim_q_0;
  wire [63:0] gate_lim_q_1;
  wire [63:0] gate_lim_q_2;
  wire [63:0] gate_lim_q_3;
  wire [1:0] gate_u_req_turn_q;
  wire [3:0] gate_u_req_tries_q_3;
  wire [3:0] gate_u_req_tries_q_2;
  wire [3:0] gate_u_req_tries_q_1;
  wire [3:0] gate_u_req_tries_q_0;
  wire [23:0] gate_u_req_timer_q_3;
  wire [23:0] gate_u_req_timer_q_2;
  wire [23:0] gate_u_req_timer_q_1;
  wire [23:0] gate_u_req_timer_q_0;
  wire [3:0] gate_u_req_started_q;
  wire [3:0] gate_u_req_run_q;
  wire gate_u_req_req_valid_q;
  wire [159:0] gate_u_req_req_data_q;
  wire [3:0] gate_u_req_pend_q;
  wire [3:0] gate_u_req_offered_q;
  wire [24:0] gate_u_req_life_q_3;
  wire [24:0] gate_u_req_life_q_2;
  wire [24:0] gate_u_req_life_q_1;
  wire [24:0] gate_u_req_life_q_0;
  wire [3:0] gate_u_req_laps_q_3;
  wire [3:0] gate_u_req_laps_q_2;
  wire [3:0] gate_u_req_laps_q_1;
  wire [3:0] gate_u_req_laps_q_0;

  m06_gold u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_bwait(cfg_bwait),
      .cfg_req_timeout(cfg_req_timeout),
      .cfg_retry_limit(cfg_retry_limit),
      .session(session),
      .expected(expected),
      .open_held(open_held),
      .open_end(open_end),
      .held_close(held_close),
      .expire(expire),
      .expire_lost(expire_lost),
      .fill_apply(fill_apply),
      .fill_mask(fill_mask),
      .fill_front(fill_front),
      .fill_back(fill_back),
      .fill_first(fill_first),
      .fill_fend(fill_fend),
      .fill_skip(fill_skip),
      .search(search),
      .search_from(search_from),
      .search_set(search_set),
      .search_dist(gold_search_dist),
      .kill_oldest(kill_oldest),
      .kill_all(kill_all),
      .freeze(freeze),
      .report_take(report_take),
      .report_valid(gold_report_valid),
      .report_id(gold_report_id),
      .report_state(gold_report_state),
      .report_first(gold_report_first),
      .report_count(gold_report_count),
      .gap_state(gold_gap_state),
      .gap_first(gold_gap_first),
      .gap_end(gold_gap_end),
      .gap_lim(gold_gap_lim),
      .gap_rank(gold_gap_rank),
      .gap_mixed(gold_gap_mixed),
      .gap_narrow(gold_gap_narrow),
      .real_open(gold_real_open),
      .held_open(gold_held_open),
      .held_end(gold_held_end),
      .held_expired(gold_held_expired),
      .free_avail(gold_free_avail),
      .lost_open(gold_lost_open),
      .open_count(gold_open_count),
      .m_gap_tdata(gold_m_gap_tdata),
      .m_gap_tvalid(gold_m_gap_tvalid),
      .m_gap_tready(m_gap_tready),
      .lost_push_ext(lost_push_ext),
      .lost_ext_first(lost_ext_first),
      .lost_ext_last(lost_ext_last),
      .lost_first(gold_lost_first),
      .lost_last(gold_lost_last),
      .lost_valid(gold_lost_valid),
      .changed(gold_changed),
      .evt_requests(gold_evt_requests),
      .evt_retries(gold_evt_retries),
      .evt_lost(gold_evt_lost),
      .\u_map.search_set (gold_u_map_search_set),
      .\u_map.search_from (gold_u_map_search_from),
      .\u_map.search_dist (u_map_search_dist),
      .\u_map.search (gold_u_map_search),
      .\u_map.rst_n (gold_u_map_rst_n),
      .\u_map.clk (gold_u_map_clk),
      .\u_map.change_set (gold_u_map_change_set),
      .\u_map.change_len (gold_u_map_change_len),
      .\u_map.change_first (gold_u_map_change_first),
      .\u_map.change (gold_u_map_change),
      .report_q(gold_report_q),
      .child_q(gold_child_q),
      .mixed_q(gold_mixed_q),
      .narrow_q(gold_narrow_q),
      .bwait_q(gold_bwait_q),
      .lost_valid_q(gold_lost_valid_q),
      .\state_q[0] (gold_state_q_0),
      .\state_q[1] (gold_state_q_1),
      .\state_q[2] (gold_state_q_2),
      .\state_q[3] (gold_state_q_3),
      .\first_q[0] (gold_first_q_0),
      .\first_q[1] (gold_first_q_1),
      .\first_q[2] (gold_first_q_2),
      .\first_q[3] (gold_first_q_3),
      .\end_q[0] (gold_end_q_0),
      .\end_q[1] (gold_end_q_1),
      .\end_q[2] (gold_end_q_2),
      .\end_q[3] (gold_end_q_3),
      .\below_q[0] (gold_below_q_0),
      .\below_q[1] (gold_below_q_1),
      .\below_q[2] (gold_below_q_2),
      .\below_q[3] (gold_below_q_3),
      .\lost_first_q[0] (gold_lost_first_q_0),
      .\lost_first_q[1] (gold_lost_first_q_1),
      .\lost_first_q[2] (gold_lost_first_q_2),
      .\lost_first_q[3] (gold_lost_first_q_3),
      .\lost_last_q[0] (gold_lost_last_q_0),
      .\lost_last_q[1] (gold_lost_last_q_1),
      .\lost_last_q[2] (gold_lost_last_q_2),
      .\lost_last_q[3] (gold_lost_last_q_3),
      .\lim_q[0] (gold_lim_q_0),
      .\lim_q[1] (gold_lim_q_1),
      .\lim_q[2] (gold_lim_q_2),
      .\lim_q[3] (gold_lim_q_3),
      .\u_req.turn_q (gold_u_req_turn_q),
      .\u_req.tries_q[3] (gold_u_req_tries_q_3),
      .\u_req.tries_q[2] (gold_u_req_tries_q_2),
      .\u_req.tries_q[1] (gold_u_req_tries_q_1),
      .\u_req.tries_q[0] (gold_u_req_tries_q_0),
      .\u_req.timer_q[3] (gold_u_req_timer_q_3),
      .\u_req.timer_q[2] (gold_u_req_timer_q_2),
      .\u_req.timer_q[1] (gold_u_req_timer_q_1),
      .\u_req.timer_q[0] (gold_u_req_timer_q_0),
      .\u_req.started_q (gold_u_req_started_q),
      .\u_req.run_q (gold_u_req_run_q),
      .\u_req.req_valid_q (gold_u_req_req_valid_q),
      .\u_req.req_data_q (gold_u_req_req_data_q),
      .\u_req.pend_q (gold_u_req_pend_q),
      .\u_req.offered_q (gold_u_req_offered_q),
      .\u_req.life_q[3] (gold_u_req_life_q_3),
      .\u_req.life_q[2] (gold_u_req_life_q_2),
      .\u_req.life_q[1] (gold_u_req_life_q_1),
      .\u_req.life_q[0] (gold_u_req_life_q_0),
      .\u_req.laps_q[3] (gold_u_req_laps_q_3),
      .\u_req.laps_q[2] (gold_u_req_laps_q_2),
      .\u_req.laps_q[1] (gold_u_req_laps_q_1),
      .\u_req.laps_q[0] (gold_u_req_laps_q_0)
  );

  m06_gate u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_bwait(cfg_bwait),
      .cfg_req_timeout(cfg_req_timeout),
      .cfg_retry_limit(cfg_retry_limit),
      .session(session),
      .expected(expected),
      .open_held(open_held),
      .open_end(open_end),
      .held_close(held_close),
      .expire(expire),
      .expire_lost(expire_lost),
      .fill_apply(fill_apply),
      .fill_mask(fill_mask),
      .fill_front(fill_front),
      .fill_back(fill_back),
      .fill_first(fill_first),
      .fill_fend(fill_fend),
      .fill_skip(fill_skip),
      .search(search),
      .search_from(search_from),
      .search_set(search_set),
      .search_dist(gate_search_dist),
      .kill_oldest(kill_oldest),
      .kill_all(kill_all),
      .freeze(freeze),
      .report_take(report_take),
      .report_valid(gate_report_valid),
      .report_id(gate_report_id),
      .report_state(gate_report_state),
      .report_first(gate_report_first),
      .report_count(gate_report_count),
      .gap_state(gate_gap_state),
      .gap_first(gate_gap_first),
      .gap_end(gate_gap_end),
      .gap_lim(gate_gap_lim),
      .gap_rank(gate_gap_rank),
      .gap_mixed(gate_gap_mixed),
      .gap_narrow(gate_gap_narrow),
      .real_open(gate_real_open),
      .held_open(gate_held_open),
      .held_end(gate_held_end),
      .held_expired(gate_held_expired),
      .free_avail(gate_free_avail),
      .lost_open(gate_lost_open),
      .open_count(gate_open_count),
      .m_gap_tdata(gate_m_gap_tdata),
      .m_gap_tvalid(gate_m_gap_tvalid),
      .m_gap_tready(m_gap_tready),
      .lost_push_ext(lost_push_ext),
      .lost_ext_first(lost_ext_first),
      .lost_ext_last(lost_ext_last),
      .lost_first(gate_lost_first),
      .lost_last(gate_lost_last),
      .lost_valid(gate_lost_valid),
      .changed(gate_changed),
      .evt_requests(gate_evt_requests),
      .evt_retries(gate_evt_retries),
      .evt_lost(gate_evt_lost),
      .\u_map.search_set (gate_u_map_search_set),
      .\u_map.search_from (gate_u_map_search_from),
      .\u_map.search_dist (u_map_search_dist),
      .\u_map.search (gate_u_map_search),
      .\u_map.rst_n (gate_u_map_rst_n),
      .\u_map.clk (gate_u_map_clk),
      .\u_map.change_set (gate_u_map_change_set),
      .\u_map.change_len (gate_u_map_change_len),
      .\u_map.change_first (gate_u_map_change_first),
      .\u_map.change (gate_u_map_change),
      .report_q(gate_report_q),
      .child_q(gate_child_q),
      .mixed_q(gate_mixed_q),
      .narrow_q(gate_narrow_q),
      .bwait_q(gate_bwait_q),
      .lost_valid_q(gate_lost_valid_q),
      .\state_q[0] (gate_state_q_0),
      .\state_q[1] (gate_state_q_1),
      .\state_q[2] (gate_state_q_2),
      .\state_q[3] (gate_state_q_3),
      .\first_q[0] (gate_first_q_0),
      .\first_q[1] (gate_first_q_1),
      .\first_q[2] (gate_first_q_2),
      .\first_q[3] (gate_first_q_3),
      .\end_q[0] (gate_end_q_0),
      .\end_q[1] (gate_end_q_1),
      .\end_q[2] (gate_end_q_2),
      .\end_q[3] (gate_end_q_3),
      .\below_q[0] (gate_below_q_0),
      .\below_q[1] (gate_below_q_1),
      .\below_q[2] (gate_below_q_2),
      .\below_q[3] (gate_below_q_3),
      .\lost_first_q[0] (gate_lost_first_q_0),
      .\lost_first_q[1] (gate_lost_first_q_1),
      .\lost_first_q[2] (gate_lost_first_q_2),
      .\lost_first_q[3] (gate_lost_first_q_3),
      .\lost_last_q[0] (gate_lost_last_q_0),
      .\lost_last_q[1] (gate_lost_last_q_1),
      .\lost_last_q[2] (gate_lost_last_q_2),
      .\lost_last_q[3] (gate_lost_last_q_3),
      .\lim_q[0] (gate_lim_q_0),
      .\lim_q[1] (gate_lim_q_1),
      .\lim_q[2] (gate_lim_q_2),
      .\lim_q[3] (gate_lim_q_3),
      .\u_req.turn_q (gate_u_req_turn_q),
      .\u_req.tries_q[3] (gate_u_req_tries_q_3),
      .\u_req.tries_q[2] (gate_u_req_tries_q_2),
      .\u_req.tries_q[1] (gate_u_req_tries_q_1),
      .\u_req.tries_q[0] (gate_u_req_tries_q_0),
      .\u_req.timer_q[3] (gate_u_req_timer_q_3),
      .\u_req.timer_q[2] (gate_u_req_timer_q_2),
      .\u_req.timer_q[1] (gate_u_req_timer_q_1),
      .\u_req.timer_q[0] (gate_u_req_timer_q_0),
      .\u_req.started_q (gate_u_req_started_q),
      .\u_req.run_q (gate_u_req_run_q),
      .\u_req.req_valid_q (gate_u_req_req_valid_q),
      .\u_req.req_data_q (gate_u_req_req_data_q),
      .\u_req.pend_q (gate_u_req_pend_q),
      .\u_req.offered_q (gate_u_req_offered_q),
      .\u_req.life_q[3] (gate_u_req_life_q_3),
      .\u_req.life_q[2] (gate_u_req_life_q_2),
      .\u_req.life_q[1] (gate_u_req_life_q_1),
      .\u_req.life_q[0] (gate_u_req_life_q_0),
      .\u_req.laps_q[3] (gate_u_req_laps_q_3),
      .\u_req.laps_q[2] (gate_u_req_laps_q_2),
      .\u_req.laps_q[1] (gate_u_req_laps_q_1),
      .\u_req.laps_q[0] (gate_u_req_laps_q_0)
  );

  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;

  // entries allocated since reset
  wire [ 3:0] used_now;
  reg  [ 3:0] used_q;
  wire [ 3:0] used = used_q | used_now;
  wire [15:0] gold_below = {gold_below_q_3, gold_below_q_2, gold_below_q_1, gold_below_q_0};
  wire [15:0] gate_below = {gate_below_q_3, gate_below_q_2, gate_below_q_1, gate_below_q_0};

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_used
      assign used_now[g] = gold_gap_state[2*g+:2] != GAP_FREE;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= 4'd0;
    end else begin
      used_q <= used;
    end
  end

  // a fill names only used entries, which the sfh_arb instance below shows for the product
  always @* begin
    if (init_q) assume (!rst_n);
    if (fill_apply) assume ((fill_mask & ~used) == 4'd0);
  end

  // The fill mask is ctx_fill of sfh_arb_xfer, which rst_n clears and a dispatch loads from
  // fill_keep of sfh_arb_keep, whose every bit needs the gap REAL in that cycle. All other inputs
  // of this instance are free.
  wire [7:0] arb_gap_state;
  wire [3:0] arb_fill_mask;
  wire [3:0] arb_used_now;
  reg  [3:0] arb_used_q;
  wire [3:0] arb_used = arb_used_q | arb_used_now;

  m06_arb u_arb (
      .clk               (clk),
      .rst_n             (rst_n),
      .\u_gaps.gap_state (arb_gap_state),
      .\u_gaps.fill_mask (arb_fill_mask)
  );

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_arb_used
      assign arb_used_now[g] = arb_gap_state[2*g+:2] != GAP_FREE;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_used_q <= 4'd0;
    end else begin
      arb_used_q <= arb_used;
    end
  end

  always @* begin
    if (!init_q) assert ((arb_fill_mask & ~arb_used) == 4'd0);
  end

  // one property over every register and output, the order matrix only where an entry was used
  wire same_regs = (gold_search_dist == gate_search_dist) &&
      (gold_report_valid == gate_report_valid) &&
      (gold_report_id == gate_report_id) &&
      (gold_report_state == gate_report_state) &&
      (gold_report_first == gate_report_first) &&
      (gold_report_count == gate_report_count) &&
      (gold_gap_state == gate_gap_state) &&
      (gold_gap_first == gate_gap_first) &&
      (gold_gap_end == gate_gap_end) &&
      (gold_gap_lim == gate_gap_lim) &&
      (gold_gap_rank == gate_gap_rank) &&
      (gold_gap_mixed == gate_gap_mixed) &&
      (gold_gap_narrow == gate_gap_narrow) &&
      (gold_real_open == gate_real_open) &&
      (gold_held_open == gate_held_open) &&
      (gold_held_end == gate_held_end) &&
      (gold_held_expired == gate_held_expired) &&
      (gold_free_avail == gate_free_avail) &&
      (gold_lost_open == gate_lost_open) &&
      (gold_open_count == gate_open_count) &&
      (gold_m_gap_tdata == gate_m_gap_tdata) &&
      (gold_m_gap_tvalid == gate_m_gap_tvalid) &&
      (gold_lost_first == gate_lost_first) &&
      (gold_lost_last == gate_lost_last) &&
      (gold_lost_valid == gate_lost_valid) &&
      (gold_changed == gate_changed) &&
      (gold_evt_requests == gate_evt_requests) &&
      (gold_evt_retries == gate_evt_retries) &&
      (gold_evt_lost == gate_evt_lost) &&
      (gold_u_map_search_set == gate_u_map_search_set) &&
      (gold_u_map_search_from == gate_u_map_search_from) &&
      (gold_u_map_search == gate_u_map_search) &&
      (gold_u_map_rst_n == gate_u_map_rst_n) &&
      (gold_u_map_clk == gate_u_map_clk) &&
      (gold_u_map_change_set == gate_u_map_change_set) &&
      (gold_u_map_change_len == gate_u_map_change_len) &&
      (gold_u_map_change_first == gate_u_map_change_first) &&
      (gold_u_map_change == gate_u_map_change) &&
      (gold_report_q == gate_report_q) &&
      (gold_child_q == gate_child_q) &&
      (gold_mixed_q == gate_mixed_q) &&
      (gold_narrow_q == gate_narrow_q) &&
      (gold_bwait_q == gate_bwait_q) &&
      (gold_lost_valid_q == gate_lost_valid_q) &&
      (gold_state_q_0 == gate_state_q_0) &&
      (gold_state_q_1 == gate_state_q_1) &&
      (gold_state_q_2 == gate_state_q_2) &&
      (gold_state_q_3 == gate_state_q_3) &&
      (gold_first_q_0 == gate_first_q_0) &&
      (gold_first_q_1 == gate_first_q_1) &&
      (gold_first_q_2 == gate_first_q_2) &&
      (gold_first_q_3 == gate_first_q_3) &&
      (gold_end_q_0 == gate_end_q_0) &&
      (gold_end_q_1 == gate_end_q_1) &&
      (gold_end_q_2 == gate_end_q_2) &&
      (gold_end_q_3 == gate_end_q_3) &&
      (gold_lost_first_q_0 == gate_lost_first_q_0) &&
      (gold_lost_first_q_1 == gate_lost_first_q_1) &&
      (gold_lost_first_q_2 == gate_lost_first_q_2) &&
      (gold_lost_first_q_3 == gate_lost_first_q_3) &&
      (gold_lost_last_q_0 == gate_lost_last_q_0) &&
      (gold_lost_last_q_1 == gate_lost_last_q_1) &&
      (gold_lost_last_q_2 == gate_lost_last_q_2) &&
      (gold_lost_last_q_3 == gate_lost_last_q_3) &&
      (gold_lim_q_0 == gate_lim_q_0) &&
      (gold_lim_q_1 == gate_lim_q_1) &&
      (gold_lim_q_2 == gate_lim_q_2) &&
      (gold_lim_q_3 == gate_lim_q_3) &&
      (gold_u_req_turn_q == gate_u_req_turn_q) &&
      (gold_u_req_tries_q_3 == gate_u_req_tries_q_3) &&
      (gold_u_req_tries_q_2 == gate_u_req_tries_q_2) &&
      (gold_u_req_tries_q_1 == gate_u_req_tries_q_1) &&
      (gold_u_req_tries_q_0 == gate_u_req_tries_q_0) &&
      (gold_u_req_timer_q_3 == gate_u_req_timer_q_3) &&
      (gold_u_req_timer_q_2 == gate_u_req_timer_q_2) &&
      (gold_u_req_timer_q_1 == gate_u_req_timer_q_1) &&
      (gold_u_req_timer_q_0 == gate_u_req_timer_q_0) &&
      (gold_u_req_started_q == gate_u_req_started_q) &&
      (gold_u_req_run_q == gate_u_req_run_q) &&
      (gold_u_req_req_valid_q == gate_u_req_req_valid_q) &&
      (gold_u_req_req_data_q == gate_u_req_req_data_q) &&
      (gold_u_req_pend_q == gate_u_req_pend_q) &&
      (gold_u_req_offered_q == gate_u_req_offered_q) &&
      (gold_u_req_life_q_3 == gate_u_req_life_q_3) &&
      (gold_u_req_life_q_2 == gate_u_req_life_q_2) &&
      (gold_u_req_life_q_1 == gate_u_req_life_q_1) &&
      (gold_u_req_life_q_0 == gate_u_req_life_q_0) &&
      (gold_u_req_laps_q_3 == gate_u_req_laps_q_3) &&
      (gold_u_req_laps_q_2 == gate_u_req_laps_q_2) &&
      (gold_u_req_laps_q_1 == gate_u_req_laps_q_1) &&
      (gold_u_req_laps_q_0 == gate_u_req_laps_q_0);
  reg same_below;
  integer x;
  integer y;

  always @* begin
    same_below = 1'b1;
    for (x = 0; x < 4; x = x + 1) begin
      for (y = 0; y < 4; y = y + 1) begin
        if (x != y && (used[x] || used[y]) && gold_below[4*x+y] != gate_below[4*x+y]) begin
          same_below = 1'b0;
        end
      end
    end
  end

  // lim_q has no reset, so the comparison starts at the first edge
  always @* begin
    if (!init_q) assert (same_regs && same_below);
  end

endmodule

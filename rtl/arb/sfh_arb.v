module sfh_arb (
    clk,
    rst_n,
    a_hd_valid,
    a_hd_snapshot,
    a_hd_session,
    a_hd_first,
    a_hd_count,
    a_hd_bytes,
    a_hd_start,
    a_hd_avail,
    a_hd_done,
    a_hd_good,
    a_hd_pop,
    a_rd_en,
    a_rd_addr,
    a_rd_data,
    b_hd_valid,
    b_hd_snapshot,
    b_hd_session,
    b_hd_first,
    b_hd_count,
    b_hd_bytes,
    b_hd_start,
    b_hd_avail,
    b_hd_done,
    b_hd_good,
    b_hd_pop,
    b_rd_en,
    b_rd_addr,
    b_rd_data,
    r_hd_valid,
    r_hd_snapshot,
    r_hd_session,
    r_hd_first,
    r_hd_count,
    r_hd_bytes,
    r_hd_start,
    r_hd_avail,
    r_hd_done,
    r_hd_good,
    r_hd_pop,
    r_rd_en,
    r_rd_addr,
    r_rd_data,
    frm_valid,
    frm_ready,
    frm_marker,
    frm_first,
    frm_last,
    frm_data,
    frm_bytes,
    frm_line,
    frm_first_seq,
    frm_count,
    frm_keep,
    m_gap_tdata,
    m_gap_tvalid,
    m_gap_tready,
    cfg_enable,
    cfg_bwait,
    cfg_req_timeout,
    cfg_retry_limit,
    sweep_done,
    spc_commit,
    spc_walks_pending,
    spc_walk_low,
    spc_taken,
    gap_active,
    arb_expected,
    arb_session,
    arb_session_valid,
    arb_open_gaps,
    arb_lost_first,
    arb_lost_last,
    line_evt,
    block_evt
);

  `include "sfh_params.vh"

  input wire clk;
  input wire rst_n;

  input wire a_hd_valid;
  input wire a_hd_snapshot;
  input wire [SFH_SESSION_W-1:0] a_hd_session;
  input wire [SFH_SEQ_W-1:0] a_hd_first;
  input wire [SFH_COUNT_W-1:0] a_hd_count;
  input wire [SFH_PAYLOAD_LEN_W-1:0] a_hd_bytes;
  input wire [SFH_FIFO_ADDR_W-1:0] a_hd_start;
  input wire [SFH_FRAME_WORDS_W-1:0] a_hd_avail;
  input wire a_hd_done;
  input wire a_hd_good;
  output wire a_hd_pop;
  output wire a_rd_en;
  output wire [SFH_FIFO_ADDR_W-1:0] a_rd_addr;
  input wire [SFH_WORD_W-1:0] a_rd_data;

  input wire b_hd_valid;
  input wire b_hd_snapshot;
  input wire [SFH_SESSION_W-1:0] b_hd_session;
  input wire [SFH_SEQ_W-1:0] b_hd_first;
  input wire [SFH_COUNT_W-1:0] b_hd_count;
  input wire [SFH_PAYLOAD_LEN_W-1:0] b_hd_bytes;
  input wire [SFH_FIFO_ADDR_W-1:0] b_hd_start;
  input wire [SFH_FRAME_WORDS_W-1:0] b_hd_avail;
  input wire b_hd_done;
  input wire b_hd_good;
  output wire b_hd_pop;
  output wire b_rd_en;
  output wire [SFH_FIFO_ADDR_W-1:0] b_rd_addr;
  input wire [SFH_WORD_W-1:0] b_rd_data;

  input wire r_hd_valid;
  input wire r_hd_snapshot;
  input wire [SFH_SESSION_W-1:0] r_hd_session;
  input wire [SFH_SEQ_W-1:0] r_hd_first;
  input wire [SFH_COUNT_W-1:0] r_hd_count;
  input wire [SFH_PAYLOAD_LEN_W-1:0] r_hd_bytes;
  input wire [SFH_FIFO_ADDR_W-1:0] r_hd_start;
  input wire [SFH_FRAME_WORDS_W-1:0] r_hd_avail;
  input wire r_hd_done;
  input wire r_hd_good;
  output wire r_hd_pop;
  output wire r_rd_en;
  output wire [SFH_FIFO_ADDR_W-1:0] r_rd_addr;
  input wire [SFH_WORD_W-1:0] r_rd_data;

  output wire frm_valid;
  input wire frm_ready;
  output wire frm_marker;
  output wire frm_first;
  output wire frm_last;
  output wire [SFH_WORD_W-1:0] frm_data;
  output wire [SFH_WORD_BYTES_W-1:0] frm_bytes;
  output wire [SFH_LINE_W-1:0] frm_line;
  output wire [SFH_SEQ_W-1:0] frm_first_seq;
  output wire [SFH_COUNT_W-1:0] frm_count;
  output wire [SFH_KEEP_W-1:0] frm_keep;

  output wire [SFH_GAPREQ_W-1:0] m_gap_tdata;
  output wire m_gap_tvalid;
  input wire m_gap_tready;

  input wire cfg_enable;
  input wire [SFH_BWAIT_W-1:0] cfg_bwait;
  input wire [SFH_TIMEOUT_W-1:0] cfg_req_timeout;
  input wire [SFH_RETRY_W-1:0] cfg_retry_limit;
  input wire sweep_done;

  input wire [SFH_SEQ_W-1:0] spc_commit;
  input wire spc_walks_pending;
  input wire [SFH_SEQ_W-1:0] spc_walk_low;
  input wire [SFH_TAKEN_W-1:0] spc_taken;

  output wire gap_active;
  output wire [SFH_SEQ_W-1:0] arb_expected;
  output wire [SFH_SESSION_W-1:0] arb_session;
  output wire arb_session_valid;
  output wire [SFH_OPEN_GAPS_W-1:0] arb_open_gaps;
  output wire [SFH_NUM_LOST_KEPT*SFH_SEQ_W-1:0] arb_lost_first;
  output wire [SFH_NUM_LOST_KEPT*SFH_SEQ_W-1:0] arb_lost_last;
  output wire [SFH_NUM_LINES*SFH_LINE_CNT-1:0] line_evt;
  output wire [SFH_BLOCK_CNT-1:0] block_evt;


  // line bundles
  wire [SFH_NUM_LINES-1:0] hd_valid = {r_hd_valid, b_hd_valid, a_hd_valid};
  wire [SFH_NUM_LINES-1:0] hd_snapshot = {r_hd_snapshot, b_hd_snapshot, a_hd_snapshot};
  wire [SFH_NUM_LINES-1:0] hd_done = {r_hd_done, b_hd_done, a_hd_done};
  wire [SFH_NUM_LINES-1:0] hd_good = {r_hd_good, b_hd_good, a_hd_good};
  wire [SFH_NUM_LINES*SFH_FRAME_WORDS_W-1:0] hd_avail = {r_hd_avail, b_hd_avail, a_hd_avail};
  wire [SFH_NUM_LINES*SFH_WORD_W-1:0] rd_data = {r_rd_data, b_rd_data, a_rd_data};

  // sequence state
  wire [SFH_SEQ_W-1:0] expected;
  wire [SFH_SESSION_W-1:0] session;
  wire session_valid;
  wire [SFH_NUM_LOST_KEPT*SFH_SESSION_W-1:0] retired;
  wire [SFH_NUM_LOST_KEPT-1:0] retired_valid;
  wire [SFH_SEQ_W-1:0] dropped_end;
  wire [SFH_NUM_LINES-1:0] force_verified;
  wire [SFH_FV_W-1:0] session_first;
  wire session_mark;
  wire [SFH_SEQ_W-1:0] spc_lim;
  wire spc_wait;
  wire walk_hold;
  wire held_close_now;
  wire expire_now;
  wire expire_lost;
  wire dropped_passed;
  wire dropped_open_now;
  wire session_change;

  // select and classify
  wire invalidate;
  wire [SFH_NUM_LINES-1:0] pop;

  wire sel_valid;
  wire [SFH_LINE_W-1:0] sel_line;
  wire [SFH_SESSION_W-1:0] sel_session;
  wire [SFH_SEQ_W-1:0] sel_first;
  wire [SFH_COUNT_W-1:0] sel_count;
  wire [SFH_SEQ_W-1:0] sel_fend;
  wire sel_first_max;
  wire [SFH_FRAME_WORDS_W-1:0] sel_words;
  wire [SFH_WORD_BYTES_W-1:0] sel_last_bytes;
  wire [SFH_FIFO_ADDR_W-1:0] sel_start;
  wire sel_dropped_gt;

  // gap table
  wire gap_open_held;
  wire [SFH_SEQ_W-1:0] open_end;
  wire gap_held_close;
  wire gap_expire;
  wire gap_expire_lost;
  wire gap_fill_apply;
  wire gap_kill_oldest;
  wire gap_kill_all;
  wire [SFH_NUM_GAPS-1:0] gap_freeze;
  wire report_take;
  wire report_valid;
  wire [SFH_GAP_ID_W-1:0] report_id;
  wire [SFH_GAP_STATE_W-1:0] report_state;
  wire [SFH_SEQ_W-1:0] report_first;
  wire [SFH_MK_SPAN_W-1:0] report_count;
  wire [SFH_NUM_GAPS*SFH_GAP_STATE_W-1:0] gap_state;
  wire [SFH_NUM_GAPS*SFH_SEQ_W-1:0] gap_first;
  wire [SFH_NUM_GAPS*SFH_SEQ_W-1:0] gap_end;
  wire [SFH_NUM_GAPS*SFH_SEQ_W-1:0] gap_lim;
  wire [SFH_NUM_GAPS*SFH_GAP_ID_W-1:0] gap_rank;
  wire [SFH_NUM_GAPS-1:0] gap_mixed;
  wire [SFH_NUM_GAPS-1:0] gap_narrow;
  wire real_open;
  wire held_open;
  wire [SFH_SEQ_W-1:0] held_end;
  wire held_expired;
  wire free_avail;
  wire lost_open;
  wire [SFH_OPEN_GAPS_W-1:0] open_count;
  wire lost_push_ext;
  wire [SFH_SEQ_W-1:0] lost_ext_last;
  wire [SFH_NUM_LOST_KEPT*SFH_SEQ_W-1:0] lost_first;
  wire [SFH_NUM_LOST_KEPT*SFH_SEQ_W-1:0] lost_last;
  wire [SFH_NUM_LOST_KEPT-1:0] lost_valid;
  wire gap_changed;
  wire evt_requests;
  wire evt_retries;
  wire evt_lost;

  // keep intervals and frame decision
  wire decide;
  wire [SFH_NUM_GAPS-1:0] fill_keep;
  wire [SFH_NUM_GAPS-1:0] fill_front;
  wire [SFH_NUM_GAPS-1:0] fill_back;
  wire has_beyond;
  wire split_blocked;
  wire [SFH_KEEP_W-1:0] dispatch_keep;
  wire mix_any;
  wire [SFH_MSG_INDEX_W-1:0] mix_lo;
  wire [SFH_MSG_INDEX_W-1:0] mix_hi;
  wire mix_more;
  wire [SFH_MSG_INDEX_W-1:0] sub_lo;
  wire [SFH_MSG_INDEX_W-1:0] sub_hi;
  wire d_again;
  wire d_advance;
  wire d_pop;
  wire d_dispatch;
  wire d_cut;
  wire d_snap;
  wire d_session;
  wire d_open;
  wire d_no_entry;
  wire d_kill;
  wire d_duplicate;
  wire d_retired;
  wire d_dropped;
  wire d_late;

  // frames taken in parts
  wire search;
  wire [SFH_MAP_INDEX_W-1:0] search_from;
  wire search_set;
  wire [SFH_MAP_LEN_W-1:0] search_dist;
  wire [SFH_MSG_INDEX_W-1:0] cursor;
  wire sent;
  wire run_ready;
  wire [SFH_MSG_INDEX_W-1:0] run_lo;
  wire [SFH_MSG_INDEX_W-1:0] run_hi;
  wire run_again;
  wire [SFH_MAP_LEN_W-1:0] run_skip;

  // frame in flight
  wire idle;
  wire out_clear;
  wire issue_session;
  wire issue_end;
  wire end_good;
  wire end_slot;
  wire ctx_cut;
  wire [SFH_LINE_W-1:0] ctx_line;
  wire [SFH_NUM_GAPS-1:0] ctx_fill;
  wire [SFH_NUM_GAPS-1:0] ctx_front;
  wire [SFH_NUM_GAPS-1:0] ctx_back;
  wire [SFH_SEQ_W-1:0] ctx_first;
  wire [SFH_SEQ_W-1:0] ctx_fend;
  wire [SFH_MAP_LEN_W-1:0] ctx_skip;
  wire ctx_again;
  wire [SFH_SEQ_W-1:0] ctx_rollback;
  wire [SFH_NUM_LINES-1:0] rd_en;
  wire [SFH_FIFO_ADDR_W-1:0] rd_addr;

  sfh_arb_sel u_sel (
      .clk           (clk),
      .rst_n         (rst_n),
      .invalidate    (invalidate),
      .pop           (pop),
      .hd_valid      (hd_valid),
      .hd_snapshot   (hd_snapshot),
      .hd_session    ({r_hd_session, b_hd_session, a_hd_session}),
      .hd_first      ({r_hd_first, b_hd_first, a_hd_first}),
      .hd_count      ({r_hd_count, b_hd_count, a_hd_count}),
      .hd_bytes      ({r_hd_bytes, b_hd_bytes, a_hd_bytes}),
      .hd_start      ({r_hd_start, b_hd_start, a_hd_start}),
      .hd_done       (hd_done),
      .hd_good       (hd_good),
      .expected      (expected),
      .session       (session),
      .session_valid (session_valid),
      .retired       (retired),
      .retired_valid (retired_valid),
      .real_open     (real_open),
      .held_open     (held_open),
      .free_avail    (free_avail),
      .force_verified(force_verified),
      .gap_state     (gap_state),
      .gap_rank      (gap_rank),
      .gap_mixed     (gap_mixed),
      .gap_narrow    (gap_narrow),
      .cursor        (cursor),
      .sent          (sent),
      .run_ready     (run_ready),
      .run_lo        (run_lo),
      .run_hi        (run_hi),
      .run_again     (run_again),
      .gap_first     (gap_first),
      .gap_end       (gap_end),
      .gap_lim       (gap_lim),
      .lost_first    (lost_first),
      .lost_last     (lost_last),
      .lost_valid    (lost_valid),
      .spc_lim       (spc_lim),
      .spc_wait      (spc_wait),
      .walk_hold     (walk_hold),
      .dropped_end   (dropped_end),
      .decide        (decide),
      .out_clear     (out_clear),
      .sel_valid     (sel_valid),
      .sel_line      (sel_line),
      .sel_session   (sel_session),
      .sel_first     (sel_first),
      .sel_count     (sel_count),
      .sel_fend      (sel_fend),
      .sel_words     (sel_words),
      .sel_last_bytes(sel_last_bytes),
      .sel_start     (sel_start),
      .sel_dropped_gt(sel_dropped_gt),
      .sel_first_max (sel_first_max),
      .fill_keep     (fill_keep),
      .fill_front    (fill_front),
      .fill_back     (fill_back),
      .has_beyond    (has_beyond),
      .split_blocked (split_blocked),
      .dispatch_keep (dispatch_keep),
      .mix_any       (mix_any),
      .mix_lo        (mix_lo),
      .mix_hi        (mix_hi),
      .mix_more      (mix_more),
      .sub_lo        (sub_lo),
      .sub_hi        (sub_hi),
      .d_again       (d_again),
      .d_advance     (d_advance),
      .d_pop         (d_pop),
      .d_dispatch    (d_dispatch),
      .d_cut         (d_cut),
      .d_snap        (d_snap),
      .d_session     (d_session),
      .d_open        (d_open),
      .d_no_entry    (d_no_entry),
      .d_kill        (d_kill),
      .d_duplicate   (d_duplicate),
      .d_retired     (d_retired),
      .d_dropped     (d_dropped),
      .d_late        (d_late)
  );

  sfh_arb_gaps u_gaps (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_bwait      (cfg_bwait),
      .cfg_req_timeout(cfg_req_timeout),
      .cfg_retry_limit(cfg_retry_limit),
      .session        (session),
      .expected       (expected),
      .open_held      (gap_open_held),
      .open_end       (open_end),
      .held_close     (gap_held_close),
      .expire         (gap_expire),
      .expire_lost    (gap_expire_lost),
      .fill_apply     (gap_fill_apply),
      .fill_mask      (ctx_fill),
      .fill_front     (ctx_front),
      .fill_back      (ctx_back),
      .fill_first     (ctx_first),
      .fill_fend      (ctx_fend),
      .fill_skip      (ctx_skip),
      .search         (search),
      .search_from    (search_from),
      .search_set     (search_set),
      .search_dist    (search_dist),
      .kill_oldest    (gap_kill_oldest),
      .kill_all       (gap_kill_all),
      .freeze         (gap_freeze),
      .report_take    (report_take),
      .report_valid   (report_valid),
      .report_id      (report_id),
      .report_state   (report_state),
      .report_first   (report_first),
      .report_count   (report_count),
      .gap_state      (gap_state),
      .gap_first      (gap_first),
      .gap_end        (gap_end),
      .gap_lim        (gap_lim),
      .gap_rank       (gap_rank),
      .gap_mixed      (gap_mixed),
      .gap_narrow     (gap_narrow),
      .real_open      (real_open),
      .held_open      (held_open),
      .held_end       (held_end),
      .held_expired   (held_expired),
      .free_avail     (free_avail),
      .lost_open      (lost_open),
      .open_count     (open_count),
      .m_gap_tdata    (m_gap_tdata),
      .m_gap_tvalid   (m_gap_tvalid),
      .m_gap_tready   (m_gap_tready),
      .lost_push_ext  (lost_push_ext),
      .lost_ext_first ({SFH_SEQ_W{1'b0}}),
      .lost_ext_last  (lost_ext_last),
      .lost_first     (lost_first),
      .lost_last      (lost_last),
      .lost_valid     (lost_valid),
      .changed        (gap_changed),
      .evt_requests   (evt_requests),
      .evt_retries    (evt_retries),
      .evt_lost       (evt_lost)
  );

  sfh_arb_xfer u_xfer (
      .clk           (clk),
      .rst_n         (rst_n),
      .d_dispatch    (d_dispatch),
      .d_cut         (d_cut),
      .d_snap        (d_snap),
      .d_session     (d_session),
      .dispatch_keep (dispatch_keep),
      .fill_keep     (fill_keep),
      .fill_front    (fill_front),
      .fill_back     (fill_back),
      .sub_lo        (sub_lo),
      .sub_hi        (sub_hi),
      .d_again       (d_again),
      .run_skip      (run_skip),
      .sel_line      (sel_line),
      .sel_first     (sel_first),
      .sel_count     (sel_count),
      .sel_words     (sel_words),
      .sel_last_bytes(sel_last_bytes),
      .sel_start     (sel_start),
      .expected      (expected),
      .session       (session),
      .session_first (session_first),
      .session_mark  (session_mark),
      .report_valid  (report_valid),
      .report_id     (report_id),
      .report_state  (report_state),
      .report_first  (report_first),
      .report_count  (report_count),
      .hd_avail      (hd_avail),
      .hd_done       (hd_done),
      .hd_good       (hd_good),
      .rd_en         (rd_en),
      .rd_addr       (rd_addr),
      .rd_data       (rd_data),
      .idle          (idle),
      .out_clear     (out_clear),
      .report_take   (report_take),
      .issue_session (issue_session),
      .issue_end     (issue_end),
      .end_slot      (end_slot),
      .end_good      (end_good),
      .ctx_cut       (ctx_cut),
      .ctx_line      (ctx_line),
      .ctx_fill      (ctx_fill),
      .ctx_front     (ctx_front),
      .ctx_back      (ctx_back),
      .ctx_first     (ctx_first),
      .ctx_fend      (ctx_fend),
      .ctx_skip      (ctx_skip),
      .ctx_again     (ctx_again),
      .ctx_rollback  (ctx_rollback),
      .frm_valid     (frm_valid),
      .frm_ready     (frm_ready),
      .frm_marker    (frm_marker),
      .frm_first     (frm_first),
      .frm_last      (frm_last),
      .frm_data      (frm_data),
      .frm_bytes     (frm_bytes),
      .frm_line      (frm_line),
      .frm_first_seq (frm_first_seq),
      .frm_count     (frm_count),
      .frm_keep      (frm_keep)
  );

  sfh_arb_run u_run (
      .clk        (clk),
      .rst_n      (rst_n),
      .invalidate (invalidate),
      .decide     (decide),
      .sel_valid  (sel_valid),
      .sel_line   (sel_line),
      .sel_slot   (sel_first[SFH_MAP_INDEX_W-1:0]),
      .sel_count  (sel_count),
      .mix_any    (mix_any),
      .mix_lo     (mix_lo),
      .mix_hi     (mix_hi),
      .mix_more   (mix_more),
      .pop        (pop),
      .d_dispatch (d_dispatch),
      .d_again    (d_again),
      .d_advance  (d_advance),
      .search     (search),
      .search_from(search_from),
      .search_set (search_set),
      .search_dist(search_dist),
      .cursor     (cursor),
      .sent       (sent),
      .run_ready  (run_ready),
      .run_lo     (run_lo),
      .run_hi     (run_hi),
      .run_again  (run_again),
      .run_skip   (run_skip)
  );

  sfh_arb_seq u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .idle             (idle),
      .sel_valid        (sel_valid),
      .sweep_done       (sweep_done),
      .held_open        (held_open),
      .held_end         (held_end),
      .held_expired     (held_expired),
      .free_avail       (free_avail),
      .real_open        (real_open),
      .lost_open        (lost_open),
      .issue_end        (issue_end),
      .end_good         (end_good),
      .ctx_rollback     (ctx_rollback),
      .issue_session    (issue_session),
      .d_dispatch       (d_dispatch),
      .d_session        (d_session),
      .d_snap           (d_snap),
      .d_open           (d_open),
      .d_no_entry       (d_no_entry),
      .d_kill           (d_kill),
      .d_duplicate      (d_duplicate),
      .d_retired        (d_retired),
      .d_dropped        (d_dropped),
      .d_late           (d_late),
      .has_beyond       (has_beyond),
      .split_blocked    (split_blocked),
      .sel_dropped_gt   (sel_dropped_gt),
      .sel_first_max    (sel_first_max),
      .sel_line         (sel_line),
      .sel_session      (sel_session),
      .sel_first        (sel_first),
      .sel_fend         (sel_fend),
      .pop              (pop),
      .evt_requests     (evt_requests),
      .evt_retries      (evt_retries),
      .evt_lost         (evt_lost),
      .spc_commit       (spc_commit),
      .spc_walk_low     (spc_walk_low),
      .spc_walks_pending(spc_walks_pending),
      .spc_taken        (spc_taken),
      .decide           (decide),
      .held_close_now   (held_close_now),
      .expire_now       (expire_now),
      .expire_lost      (expire_lost),
      .dropped_passed   (dropped_passed),
      .dropped_open_now (dropped_open_now),
      .session_change   (session_change),
      .lost_push_ext    (lost_push_ext),
      .lost_ext_last    (lost_ext_last),
      .expected         (expected),
      .session          (session),
      .session_valid    (session_valid),
      .retired          (retired),
      .retired_valid    (retired_valid),
      .dropped_end      (dropped_end),
      .force_verified   (force_verified),
      .session_first    (session_first),
      .session_mark     (session_mark),
      .spc_lim          (spc_lim),
      .spc_wait         (spc_wait),
      .walk_hold        (walk_hold),
      .line_evt         (line_evt),
      .block_evt        (block_evt),
      .gap_active       (gap_active)
  );

  assign gap_open_held = d_open || dropped_open_now;
  assign open_end = dropped_open_now ? dropped_end : sel_first;
  assign gap_held_close = held_close_now;
  assign gap_expire = expire_now;
  assign gap_expire_lost = expire_lost;
  assign gap_fill_apply = end_slot && !ctx_cut && (|ctx_fill);
  assign gap_kill_oldest = d_kill;
  assign gap_kill_all = session_change;
  assign gap_freeze = (idle ? {SFH_NUM_GAPS{1'b0}} : ctx_fill) |
      (d_dispatch ? fill_keep : {SFH_NUM_GAPS{1'b0}});

  // pops and pipeline flush
  wire [SFH_NUM_LINES-1:0] pop_decide = d_pop ? (3'b001 << sel_line) : 3'b000;
  // a frame taken in parts stays at its head until its last part ends
  wire [SFH_NUM_LINES-1:0] pop_end = (issue_end && !ctx_again) ? (3'b001 << ctx_line) : 3'b000;

  assign pop = pop_decide | pop_end;
  assign a_hd_pop = pop[SFH_LINE_A];
  assign b_hd_pop = pop[SFH_LINE_B];
  assign r_hd_pop = pop[SFH_LINE_R];

  assign invalidate = (|pop) || d_dispatch || d_advance || d_open || d_kill || dropped_open_now ||
      held_close_now || expire_now || dropped_passed || gap_changed || issue_end;

  // frame reads
  assign a_rd_en = rd_en[SFH_LINE_A];
  assign b_rd_en = rd_en[SFH_LINE_B];
  assign r_rd_en = rd_en[SFH_LINE_R];
  assign a_rd_addr = rd_addr;
  assign b_rd_addr = rd_addr;
  assign r_rd_addr = rd_addr;

  assign arb_expected = expected;
  assign arb_session = session;
  assign arb_session_valid = session_valid;
  assign arb_open_gaps = open_count;
  assign arb_lost_first = lost_first;
  assign arb_lost_last = lost_last;

endmodule

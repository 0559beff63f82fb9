module sfh_spc_replay (
    clk,
    rst_n,
    row_we,
    row_slot,
    row_data,
    link_we,
    link_slot,
    link_next,
    tail_we,
    tail_sym,
    tail_slot,
    scan_on,
    scan_limit,
    commit,
    expected,
    pick_valid,
    pick_sym,
    wk_set,
    wk_set_sym,
    d_pop,
    d_op,
    d_head,
    d_tail,
    flush,
    rewind,
    kill,
    rollback,
    hold,
    rp_valid,
    rp_src,
    rp_slot,
    rp_seq,
    rp_sym,
    rp_row,
    rp_built,
    rp_last_seq,
    rp_link,
    next_sym,
    cand_seq,
    cand_sym,
    cand_load,
    ctx_busy,
    scan_busy,
    ctx_low,
    frame_end,
    live_take,
    live_marker,
    live_sym,
    walk_hold
);

  `include "sfh_params.vh"

  localparam integer SRC_W = SFH_SPC_SRC_W;
  localparam integer CTX_OP_W = SFH_SPC_CTX_OP_W;
`ifndef SFH_NO_SPEC
  localparam integer CTX_W = 2;
`endif

  input wire clk;
  input wire rst_n;
  input wire row_we;
  input wire [SFH_SLOT_W-1:0] row_slot;
  input wire [SFH_ROW_W-1:0] row_data;
  input wire link_we;
  input wire [SFH_SLOT_W-1:0] link_slot;
  input wire [SFH_SLOT_W-1:0] link_next;
  input wire tail_we;
  input wire [SFH_SYM_W-1:0] tail_sym;
  input wire [SFH_SLOT_W-1:0] tail_slot;
  input wire scan_on;
  input wire [SFH_SEQ_W-1:0] scan_limit;
  input wire [SFH_SEQ_W-1:0] commit;
  input wire [SFH_SEQ_W-1:0] expected;
  input wire pick_valid;
  input wire [SFH_SYM_W-1:0] pick_sym;
  output wire wk_set;
  output wire [SFH_SYM_W-1:0] wk_set_sym;
  input wire d_pop;
  input wire [CTX_OP_W-1:0] d_op;
  input wire [SFH_SLOT_W-1:0] d_head;
  input wire [SFH_SLOT_W-1:0] d_tail;
  input wire flush;
  input wire rewind;
  input wire kill;
  input wire rollback;
  input wire hold;
  output wire rp_valid;
`ifndef SFH_NO_SPEC
  output reg [SRC_W-1:0] rp_src;
  reg [CTX_W-1:0] rp_ctx;
  output reg [SFH_SLOT_W-1:0] rp_slot;
`else
  output wire [SRC_W-1:0] rp_src;
  output wire [SFH_SLOT_W-1:0] rp_slot;
`endif
  output reg [SFH_SEQ_W-1:0] rp_seq;
  output reg [SFH_SYM_W-1:0] rp_sym;
  output reg [SFH_ROW_W-1:0] rp_row;
  output wire rp_built;
  output wire [SFH_SEQ_W-1:0] rp_last_seq;
  output wire [SFH_SLOT_W-1:0] rp_link;
  output wire [SFH_SYM_W-1:0] next_sym;
  output wire [SFH_SEQ_W-1:0] cand_seq;
  output wire [SFH_SYM_W-1:0] cand_sym;
  output wire cand_load;
  output wire ctx_busy;
  output wire scan_busy;
  output wire [SFH_SEQ_W-1:0] ctx_low;
  input wire frame_end;
  input wire live_take;
  input wire live_marker;
  input wire [SFH_SYM_W-1:0] live_sym;
  output wire walk_hold;

  localparam integer BANK_ADDR_W = SFH_SLOT_W - 1;
  localparam integer BANK_DEPTH = SFH_REPLAY_DEPTH / 2;
  localparam integer QUEUE_DEPTH = 4;
  localparam integer QUEUE_ADDR_W = 2;
  localparam [SFH_SEQ_W-1:0] ONE = 1;
`ifndef SFH_NO_SPEC
  localparam integer ENTRY_W = SRC_W + CTX_W + SFH_SLOT_W + SFH_SEQ_W + SFH_SYM_W + SFH_ROW_W;
`else
  localparam integer ENTRY_W = SFH_SEQ_W + SFH_SYM_W + SFH_ROW_W;
`endif

  // scan read pointer
  reg [SFH_SEQ_W-1:0] scan_rd_q;
  reg resync_q;
  reg [2:0] scan_fly_q;

  // read request stage
  reg p1_valid_q;
  reg [SFH_SEQ_W-1:0] p1_seq_q;
`ifndef SFH_NO_SPEC
  reg [SRC_W-1:0] p1_src_q;
  reg [CTX_W-1:0] p1_ctx_q;
  reg [SFH_SLOT_W-1:0] p1_slot_q;
`endif

  // candidate queue behind rp
  reg [ENTRY_W-1:0] queue_q[0:QUEUE_DEPTH-1];
  reg [QUEUE_ADDR_W-1:0] q_wr_q;
  reg [QUEUE_ADDR_W-1:0] q_rd_q;
  reg [QUEUE_ADDR_W:0] q_cnt_q;
  reg rp_valid_q;

  wire row_bank = row_slot[0];
  wire clear = flush || kill;
  wire room = (q_cnt_q + {{QUEUE_ADDR_W{1'b0}}, p1_valid_q}) <= 3'd2;
  wire scan_bank_free = !(row_we && row_bank == scan_rd_q[0]);

  wire scan_ready = scan_on && !resync_q && room && (scan_rd_q < scan_limit);
  wire scan_want = scan_ready && !clear && scan_bank_free;

`ifndef SFH_NO_SPEC
  wire scan_req, scan_read, walk_req, walk_read, rp_dead;
  wire [SRC_W-1:0] walk_src;
  wire [CTX_W-1:0] pick_ctx;
  wire [SFH_SLOT_W-1:0] walk_slot;
  wire [SFH_SEQ_W-1:0] walk_seq;
  wire [SFH_SYM_W-1:0] p1_ctx_sym;

  // a flush for a restore empties the read stage and the queue, and the walks rewind
  wire walk_clear = kill || (flush && !rewind);
  wire walk_rewind = flush && !walk_clear;

  sfh_spc_walk u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .expected   (expected),
      .hold       (hold),
      .clear      (walk_clear),
      .rewind     (walk_rewind),
      .rollback   (rollback),
      .room       (room),
      .scan_ready (scan_ready),
      .scan_want  (scan_want),
      .row_we     (row_we),
      .row_bank   (row_bank),
      .link_we    (link_we),
      .link_slot  (link_slot),
      .link_next  (link_next),
      .tail_we    (tail_we),
      .tail_sym   (tail_sym),
      .tail_slot  (tail_slot),
      .pick_valid (pick_valid),
      .pick_sym   (pick_sym),
      .wk_set     (wk_set),
      .wk_set_sym (wk_set_sym),
      .d_pop      (d_pop),
      .d_op       (d_op),
      .d_head     (d_head),
      .d_tail     (d_tail),
      .rp_valid_q (rp_valid_q),
      .rp_src     (rp_src),
      .rp_ctx     (rp_ctx),
      .rp_seq     (rp_seq),
      .rp_slot    (rp_slot),
      .rp_dead    (rp_dead),
      .rp_built   (rp_built),
      .rp_last_seq(rp_last_seq),
      .p1_ctx     (p1_ctx_q),
      .p1_ctx_sym (p1_ctx_sym),
      .scan_req   (scan_req),
      .scan_read  (scan_read),
      .walk_req   (walk_req),
      .walk_read  (walk_read),
      .walk_src   (walk_src),
      .walk_slot  (walk_slot),
      .walk_seq   (walk_seq),
      .pick_ctx   (pick_ctx),
      .ctx_busy   (ctx_busy),
      .ctx_low    (ctx_low),
      .frame_end  (frame_end),
      .live_take  (live_take),
      .live_marker(live_marker),
      .live_sym   (live_sym),
      .walk_hold  (walk_hold)
  );

  wire issue = scan_req || walk_req;
  wire [SFH_SLOT_W-1:0] issue_slot = scan_req ? scan_rd_q[SFH_SLOT_W-1:0] : walk_slot;
`else
  // the scan is the only reader
  wire scan_req = scan_want;
  wire scan_read = scan_ready;
  wire walk_read = 1'b0;
  wire [SFH_SLOT_W-1:0] walk_slot = {SFH_SLOT_W{1'b0}};
  wire rp_dead = 1'b0;
`endif

  // Bank reads are enabled from flops, before the bank check, the range check and a clear are
  // known, and p1_valid_q drops the word. A write takes the bank, and the scan takes it from a walk.
  wire [SFH_ROW_W-1:0] rd_even;
  wire [SFH_ROW_W-1:0] rd_odd;
  wire [SFH_SLOT_W-1:0] scan_slot = scan_rd_q[SFH_SLOT_W-1:0];
  wire we_even = row_we && !row_bank;
  wire we_odd = row_we && row_bank;
  wire scan_even = scan_read && !scan_slot[0];
  wire scan_odd = scan_read && scan_slot[0];
  wire re_even = scan_even || (walk_read && !walk_slot[0]);
  wire re_odd = scan_odd || (walk_read && walk_slot[0]);
  wire [BANK_ADDR_W-1:0] rd_addr_even = scan_even ? scan_slot[SFH_SLOT_W-1:1] :
      walk_slot[SFH_SLOT_W-1:1];
  wire [BANK_ADDR_W-1:0] rd_addr_odd = scan_odd ? scan_slot[SFH_SLOT_W-1:1] :
      walk_slot[SFH_SLOT_W-1:1];

  sfh_ram_sp #(
      .DEPTH (BANK_DEPTH),
      .WIDTH (SFH_ROW_W),
      .ADDR_W(BANK_ADDR_W)
  ) u_bank_even (
      .clk  (clk),
      .en   (we_even || re_even),
      .we   (we_even),
      .addr (we_even ? row_slot[SFH_SLOT_W-1:1] : rd_addr_even),
      .wdata(row_data),
      .rdata(rd_even)
  );

  sfh_ram_sp #(
      .DEPTH (BANK_DEPTH),
      .WIDTH (SFH_ROW_W),
      .ADDR_W(BANK_ADDR_W)
  ) u_bank_odd (
      .clk  (clk),
      .en   (we_odd || re_odd),
      .we   (we_odd),
      .addr (we_odd ? row_slot[SFH_SLOT_W-1:1] : rd_addr_odd),
      .wdata(row_data),
      .rdata(rd_odd)
  );

  // entry arriving from the banks
`ifndef SFH_NO_SPEC
  wire [SFH_ROW_W-1:0] p1_row = p1_slot_q[0] ? rd_odd : rd_even;
  wire [SFH_SYM_W-1:0] p1_sym = (p1_src_q == SFH_SPC_SRC_SCAN) ? p1_row[SFH_ROW_SYM_LSB+:SFH_SYM_W] :
      p1_ctx_sym;
  wire [ENTRY_W-1:0] p1_entry = {p1_src_q, p1_ctx_q, p1_slot_q, p1_seq_q, p1_sym, p1_row};
`else
  wire [SFH_ROW_W-1:0] p1_row = p1_seq_q[0] ? rd_odd : rd_even;
  wire [SFH_SYM_W-1:0] p1_sym = p1_row[SFH_ROW_SYM_LSB+:SFH_SYM_W];
  wire [  ENTRY_W-1:0] p1_entry = {p1_seq_q, p1_sym, p1_row};
`endif
  wire p1_take = p1_valid_q && !clear;

  assign rp_valid = rp_valid_q && !rp_dead;

  wire [ENTRY_W-1:0] q_head = queue_q[q_rd_q];
  wire q_empty = q_cnt_q == {(QUEUE_ADDR_W + 1) {1'b0}};
  wire rp_free = !rp_valid_q || rp_dead || d_pop;
  wire rp_from_queue = rp_free && !q_empty;
  wire rp_from_p1 = rp_free && q_empty && p1_take;
  wire q_push = p1_take && !rp_from_p1;

  // the entry that rp holds next cycle addresses the link and pointer reads
  wire [ENTRY_W-1:0] next_entry = rp_from_queue ? q_head : p1_entry;

  // the entry rp would take, known before the decision
  assign cand_seq  = q_empty ? p1_seq_q : q_head[SFH_SYM_W+SFH_ROW_W+:SFH_SEQ_W];
  assign cand_sym  = q_empty ? p1_sym : q_head[SFH_ROW_W+:SFH_SYM_W];
  assign cand_load = rp_from_queue || rp_from_p1;
`ifndef SFH_NO_SPEC
  wire [SFH_SLOT_W-1:0] next_slot = (rp_from_queue || rp_from_p1) ?
      next_entry[SFH_SEQ_W+SFH_SYM_W+SFH_ROW_W+:SFH_SLOT_W] : rp_slot;
  assign next_sym = (rp_from_queue || rp_from_p1) ? next_entry[SFH_ROW_W+:SFH_SYM_W] : rp_sym;
`endif

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_valid_q <= 1'b0;
      q_wr_q <= {QUEUE_ADDR_W{1'b0}};
      q_rd_q <= {QUEUE_ADDR_W{1'b0}};
      q_cnt_q <= {(QUEUE_ADDR_W + 1) {1'b0}};
    end else if (clear) begin
      rp_valid_q <= 1'b0;
      q_wr_q <= {QUEUE_ADDR_W{1'b0}};
      q_rd_q <= {QUEUE_ADDR_W{1'b0}};
      q_cnt_q <= {(QUEUE_ADDR_W + 1) {1'b0}};
    end else begin
      if (rp_free) begin
        rp_valid_q <= rp_from_queue || rp_from_p1;
      end
      if (q_push) begin
        q_wr_q <= q_wr_q + 1'b1;
      end
      if (rp_from_queue) begin
        q_rd_q <= q_rd_q + 1'b1;
      end
      q_cnt_q <= q_cnt_q + {{QUEUE_ADDR_W{1'b0}}, q_push} - {{QUEUE_ADDR_W{1'b0}}, rp_from_queue};
    end
  end

  always @(posedge clk) begin
    if (q_push) begin
      queue_q[q_wr_q] <= p1_entry;
    end
    if (rp_from_queue || rp_from_p1) begin
`ifndef SFH_NO_SPEC
      {rp_src, rp_ctx, rp_slot, rp_seq, rp_sym, rp_row} <= next_entry;
`else
      {rp_seq, rp_sym, rp_row} <= next_entry;
`endif
    end
  end

`ifndef SFH_NO_SPEC
  // link store copy read for the candidate in rp
  wire [SFH_SLOT_W-1:0] link_rdata;
  reg link_fwd_q;
  reg [SFH_SLOT_W-1:0] link_fwd_slot_q;
  reg [SFH_SLOT_W-1:0] link_fwd_next_q;

  sfh_ram_1r1w #(
      .DEPTH (SFH_REPLAY_DEPTH),
      .WIDTH (SFH_SLOT_W),
      .ADDR_W(SFH_SLOT_W)
  ) u_link (
      .clk  (clk),
      .re   (1'b1),
      .raddr(next_slot),
      .rdata(link_rdata),
      .we   (link_we),
      .waddr(link_slot),
      .wdata(link_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_fwd_q <= 1'b0;
      link_fwd_slot_q <= {SFH_SLOT_W{1'b0}};
      link_fwd_next_q <= {SFH_SLOT_W{1'b0}};
    end else begin
      link_fwd_q <= link_we;
      link_fwd_slot_q <= link_slot;
      link_fwd_next_q <= link_next;
    end
  end

  assign rp_link = (link_fwd_q && link_fwd_slot_q == rp_slot) ? link_fwd_next_q : link_rdata;

  // read request stage and scan pointer
  wire scan_done_one = d_pop && rp_src == SFH_SPC_SRC_SCAN;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_src_q  <= SFH_SPC_SRC_SCAN;
      p1_ctx_q  <= {CTX_W{1'b0}};
      p1_slot_q <= {SFH_SLOT_W{1'b0}};
    end else begin
      p1_src_q  <= scan_req ? SFH_SPC_SRC_SCAN : walk_src;
      p1_ctx_q  <= pick_ctx;
      p1_slot_q <= issue_slot;
    end
  end

  wire [SFH_SEQ_W-1:0] p1_seq_next = scan_req ? scan_rd_q : walk_seq;
`else
  // every candidate is a scan row, and the slot is the low part of its sequence number
  assign rp_src  = SFH_SPC_SRC_SCAN;
  assign rp_slot = rp_seq[SFH_SLOT_W-1:0];

  wire scan_done_one = d_pop;
  wire issue = scan_req;
  wire [SFH_SEQ_W-1:0] p1_seq_next = scan_rd_q;
`endif

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p1_seq_q   <= {SFH_SEQ_W{1'b0}};
      scan_rd_q  <= {SFH_SEQ_W{1'b0}};
      resync_q   <= 1'b1;
      scan_fly_q <= 3'd0;
    end else begin
      p1_valid_q <= issue;
      p1_seq_q   <= p1_seq_next;
      if (clear) begin
        resync_q   <= 1'b1;
        scan_fly_q <= 3'd0;
      end else begin
        if (resync_q || scan_rd_q < commit) begin
          scan_rd_q <= commit;
          resync_q  <= 1'b0;
        end else if (scan_req) begin
          scan_rd_q <= scan_rd_q + ONE;
        end
        scan_fly_q <= scan_fly_q + {2'd0, scan_req} - {2'd0, scan_done_one};
      end
    end
  end

  assign scan_busy = scan_fly_q != 3'd0;

`ifdef SFH_NO_SPEC
  // no walks: the walk and link ports are idle
  assign wk_set = 1'b0;
  assign wk_set_sym = {SFH_SYM_W{1'b0}};
  assign rp_built = 1'b0;
  assign rp_last_seq = {SFH_SEQ_W{1'b0}};
  assign rp_link = {SFH_SLOT_W{1'b0}};
  assign next_sym = {SFH_SYM_W{1'b0}};
  assign ctx_busy = 1'b0;
  assign ctx_low = {SFH_SEQ_W{1'b0}};
  assign walk_hold = 1'b0;

  wire unused_walk = &{
    1'b0,
    link_we,
    link_slot,
    link_next,
    tail_we,
    tail_sym,
    tail_slot,
    expected,
    pick_valid,
    pick_sym,
    d_op,
    d_head,
    d_tail,
    rewind,
    rollback,
    hold,
    frame_end,
    live_take,
    live_marker,
    live_sym
  };
`endif

endmodule

module sfh_spc_walk (
    clk,
    rst_n,
    expected,
    hold,
    clear,
    rewind,
    rollback,
    room,
    scan_ready,
    scan_want,
    row_we,
    row_bank,
    link_we,
    link_slot,
    link_next,
    tail_we,
    tail_sym,
    tail_slot,
    pick_valid,
    pick_sym,
    wk_set,
    wk_set_sym,
    d_pop,
    d_op,
    d_head,
    d_tail,
    rp_valid_q,
    rp_src,
    rp_ctx,
    rp_seq,
    rp_slot,
    rp_dead,
    rp_built,
    rp_last_seq,
    p1_ctx,
    p1_ctx_sym,
    scan_req,
    scan_read,
    walk_req,
    walk_read,
    walk_src,
    walk_slot,
    walk_seq,
    pick_ctx,
    ctx_busy,
    ctx_low,
    frame_end,
    live_take,
    live_marker,
    live_sym,
    walk_hold
);

  `include "sfh_params.vh"

  localparam integer NUM_CTX = 4;
  localparam integer CTX_W = 2;
  localparam integer CST_W = 2;
  localparam [1:0] CST_FREE = 2'd0;
  localparam [1:0] CST_START = 2'd1;
  localparam [1:0] CST_RUN = 2'd2;
  localparam [1:0] CST_DRAIN = 2'd3;
  localparam integer CNT_W = 3;
  localparam integer HIGH_W = SFH_SEQ_W - SFH_SLOT_W;
  localparam [HIGH_W-1:0] HIGH_ONE = 1;
  localparam [HIGH_W-1:0] HIGH_TWO = 2;

  input wire clk;
  input wire rst_n;
  input wire [SFH_SEQ_W-1:0] expected;
  input wire hold;
  input wire clear;
  input wire rewind;
  input wire rollback;
  input wire room;
  input wire scan_ready;
  input wire scan_want;
  input wire row_we;
  input wire row_bank;
  input wire link_we;
  input wire [SFH_SLOT_W-1:0] link_slot;
  input wire [SFH_SLOT_W-1:0] link_next;
  input wire tail_we;
  input wire [SFH_SYM_W-1:0] tail_sym;
  input wire [SFH_SLOT_W-1:0] tail_slot;
  input wire pick_valid;
  input wire [SFH_SYM_W-1:0] pick_sym;
  output wire wk_set;
  output wire [SFH_SYM_W-1:0] wk_set_sym;
  input wire d_pop;
  input wire [SFH_SPC_CTX_OP_W-1:0] d_op;
  input wire [SFH_SLOT_W-1:0] d_head;
  input wire [SFH_SLOT_W-1:0] d_tail;
  input wire rp_valid_q;
  input wire [SFH_SPC_SRC_W-1:0] rp_src;
  input wire [CTX_W-1:0] rp_ctx;
  input wire [SFH_SEQ_W-1:0] rp_seq;
  input wire [SFH_SLOT_W-1:0] rp_slot;
  output wire rp_dead;
  output wire rp_built;
  output wire [SFH_SEQ_W-1:0] rp_last_seq;
  input wire [CTX_W-1:0] p1_ctx;
  output wire [SFH_SYM_W-1:0] p1_ctx_sym;
  output wire scan_req;
  output wire scan_read;
  output wire walk_req;
  output wire walk_read;
  output wire [SFH_SPC_SRC_W-1:0] walk_src;
  output wire [SFH_SLOT_W-1:0] walk_slot;
  output wire [SFH_SEQ_W-1:0] walk_seq;
  output wire [CTX_W-1:0] pick_ctx;
  output wire ctx_busy;
  output reg [SFH_SEQ_W-1:0] ctx_low;
  input wire frame_end;
  input wire live_take;
  input wire live_marker;
  input wire [SFH_SYM_W-1:0] live_sym;
  output wire walk_hold;

  integer c;

  // walk contexts
  reg [CST_W-1:0] cst_q[0:NUM_CTX-1];
  reg [SFH_SYM_W-1:0] csym_q[0:NUM_CTX-1];
  reg [SFH_SLOT_W-1:0] ctail_q[0:NUM_CTX-1];
  reg [NUM_CTX-1:0] cstart_q;
  reg [NUM_CTX-1:0] cfin_q;
  reg [CNT_W-1:0] ccnt_q[0:NUM_CTX-1];
  reg [NUM_CTX-1:0] cbuilt_q;
  reg [SFH_SEQ_W-1:0] clast_seq_q[0:NUM_CTX-1];

  // chase position: a next row kept for later, and the last row read
  reg [NUM_CTX-1:0] chave_q;
  reg [SFH_SLOT_W-1:0] cnext_q[0:NUM_CTX-1];
  reg [SFH_SEQ_W-1:0] cnext_seq_q[0:NUM_CTX-1];
  reg [NUM_CTX-1:0] cread_q;
  reg [SFH_SLOT_W-1:0] crow_q[0:NUM_CTX-1];
  reg [SFH_SEQ_W-1:0] crow_seq_q[0:NUM_CTX-1];

  // head and last decided row, where a rewind resumes
  reg [SFH_SLOT_W-1:0] chead_q[0:NUM_CTX-1];
  reg [SFH_SLOT_W-1:0] cdone_q[0:NUM_CTX-1];

  // sequence number of the head, a slot difference and then one subtract
  reg [1:0] cpend_q[0:NUM_CTX-1];
  reg [SFH_SEQ_W-1:0] cbase_q[0:NUM_CTX-1];
  reg [SFH_SLOT_W:0] cdelta_q[0:NUM_CTX-1];

  // closing walks, the order in which they closed, and relinks left over a frame end
  wire [NUM_CTX-1:0] closing;
  reg [NUM_CTX-1:0] colder[0:NUM_CTX-1];
  reg [NUM_CTX-1:0] clate;

  // link read in flight: the row whose link returns, its upper sequence bits and their increment
  reg lk_valid_q;
  reg lk_ok_q;
  reg [CTX_W-1:0] lk_ctx_q;
  reg [SFH_SLOT_W-1:0] lk_row_q;
  reg [HIGH_W-1:0] lk_high_q;
  reg [HIGH_W-1:0] lk_high_up_q;

  wire [SFH_SLOT_W-1:0] chase_rdata;
  wire arr_above;

  // link returning this cycle, used as the next read address when it lies below expected
  wire [SFH_SLOT_W-1:0] exp_slot = expected[SFH_SLOT_W-1:0];
  wire arr_below = chase_rdata < exp_slot;
  wire lk_row_low = lk_row_q < exp_slot;
  wire arr_in_range = (lk_row_q == exp_slot) || (lk_row_low ? (arr_above && arr_below) :
      (arr_above || arr_below));

  // The increment of the upper bits is kept in its own register. Synthesis folds a choice between
  // a value and its increment into the adder, which puts arr_above on the carry chain, so the next
  // increment is also formed from lk_high_q rather than from lk_high_up_q.
  wire [HIGH_W-1:0] arr_high = arr_above ? lk_high_q : lk_high_up_q;
  wire [HIGH_W-1:0] arr_high_up = arr_above ? lk_high_up_q : lk_high_q + HIGH_TWO;
  wire [SFH_SEQ_W-1:0] arr_seq = {arr_high, chase_rdata};

  // requests of each context, from flops only
  reg [NUM_CTX-1:0] arrive;
  reg [NUM_CTX-1:0] row_tent;
  reg [NUM_CTX-1:0] start_ok;
  reg [NUM_CTX-1:0] fin_ok;
  reg [NUM_CTX-1:0] relink_ok;
  reg [NUM_CTX-1:0] caught;

  always @(*) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      arrive[c] = lk_valid_q && lk_ok_q && lk_ctx_q == c[CTX_W-1:0] && cst_q[c] == CST_RUN;
      row_tent[c] = cst_q[c] == CST_RUN && !hold &&
          (chave_q[c] ? cnext_seq_q[c] < expected : arrive[c]);
      start_ok[c] = cst_q[c] == CST_START && !cstart_q[c];
      fin_ok[c] = cst_q[c] == CST_RUN && cread_q[c] && !chave_q[c] && !arrive[c] && !hold &&
          !cfin_q[c] && crow_q[c] == ctail_q[c];
      relink_ok[c] = cst_q[c] == CST_RUN && cread_q[c] && !chave_q[c] && !arrive[c] && !hold &&
          crow_q[c] != ctail_q[c];
      caught[c] = cst_q[c] == CST_RUN && cpend_q[c] == 2'd0 && (cread_q[c] || chave_q[c]) &&
          !(chave_q[c] && cnext_seq_q[c] < expected) && !(arrive[c] && arr_in_range) && !clate[c];
    end
  end

  // a relink takes the link port ahead of every row read, closing contexts first
  reg relink;
  reg [CTX_W-1:0] relink_ctx;

  always @(*) begin
    relink = 1'b0;
    relink_ctx = {CTX_W{1'b0}};
    for (c = NUM_CTX - 1; c >= 0; c = c - 1) begin
      if (relink_ok[c] && !closing[c] && !(|(relink_ok & closing))) begin
        relink = 1'b1;
        relink_ctx = c[CTX_W-1:0];
      end
    end
    for (c = NUM_CTX - 1; c >= 0; c = c - 1) begin
      if (relink_ok[c] && closing[c]) begin
        relink = 1'b1;
        relink_ctx = c[CTX_W-1:0];
      end
    end
  end

  // closing contexts first, oldest first, then the scan, then the other contexts
  reg [NUM_CTX-1:0] close_req;
  reg [NUM_CTX-1:0] close_best;
  reg [NUM_CTX-1:0] other_req;
  reg close_want;
  reg close_any;
  reg other_any;
  reg [CTX_W-1:0] close_ctx;
  reg [CTX_W-1:0] other_ctx;

  always @(*) begin
    close_want = |(closing & (row_tent | fin_ok));
    close_req  = closing & ((row_tent & {NUM_CTX{!relink}}) | fin_ok);
    other_req  = ~closing & ((row_tent & {NUM_CTX{!relink}}) | start_ok | fin_ok);
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      close_best[c] = close_req[c] && !(|(colder[c] & close_req));
    end
    close_any = |close_best;
    other_any = |other_req && !close_want;
    close_ctx = {CTX_W{1'b0}};
    other_ctx = {CTX_W{1'b0}};
    for (c = NUM_CTX - 1; c >= 0; c = c - 1) begin
      if (close_best[c]) begin
        close_ctx = c[CTX_W-1:0];
      end
      if (other_req[c]) begin
        other_ctx = c[CTX_W-1:0];
      end
    end
  end

  // The context is chosen from flops alone and the scan only gates the other contexts late. The
  // read enables and addresses of the RAMs use this choice, so a read can be made that is dropped.
  wire pick_any = close_any || other_any;
  wire [CTX_W-1:0] pick_idx = close_any ? close_ctx : other_ctx;
  assign scan_req  = scan_want && !close_want;
  assign scan_read = scan_ready && !close_want;
  wire pick = close_any || (other_any && !scan_req);
  assign pick_ctx = pick ? pick_idx : {CTX_W{1'b0}};

  // row of the picked context, kept or arriving from the link store
  wire pick_row = row_tent[pick_idx] && !relink;
  wire pick_kept = chave_q[pick_idx];
  wire [SFH_SLOT_W-1:0] row_slot_next = pick_kept ? cnext_q[pick_idx] : chase_rdata;
  wire [SFH_SEQ_W-1:0] row_seq_next = pick_kept ? cnext_seq_q[pick_idx] : arr_seq;

  // the lower bits are read only by the bound checker
  wire unused_row_low = &{1'b0, row_seq_next[SFH_SLOT_W-1:0]};
  wire pick_arrived = pick_row && !pick_kept;

  // The range check and bank check of the arriving link are one shared term, because only
  // lk_ctx_q can use it. Each context loads its own row through a short multiplexer.
  wire arr_ok = arr_in_range && !(row_we && row_bank == chase_rdata[0]);
  wire walk_go = room && !clear && !rewind && !rollback && (close_any || !scan_req);
  reg [NUM_CTX-1:0] pick_sel;
  reg [NUM_CTX-1:0] row_sel;
  reg [NUM_CTX-1:0] row_ok;
  reg [NUM_CTX-1:0] ctx_req;
  reg [NUM_CTX-1:0] row_load;
  reg [SFH_SLOT_W-1:0] row_slot[0:NUM_CTX-1];
  reg [SFH_SEQ_W-1:0] row_seq[0:NUM_CTX-1];

  always @(*) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      pick_sel[c] = pick_any && pick_idx == c[CTX_W-1:0];
      row_sel[c]  = pick_sel[c] && row_tent[c] && !relink;
      row_ok[c]   = chave_q[c] ? !(row_we && row_bank == cnext_q[c][0]) : arr_ok;
      ctx_req[c]  = walk_go && pick_sel[c] && (!row_sel[c] || row_ok[c]);
      row_load[c] = walk_go && row_sel[c] && row_ok[c];
      row_slot[c] = chave_q[c] ? cnext_q[c] : chase_rdata;
      row_seq[c]  = chave_q[c] ? cnext_seq_q[c] : arr_seq;
    end
  end

  wire walk_row = |row_load;
  assign walk_req = |ctx_req;
  assign walk_read = room && |row_sel;
  assign walk_src = pick_row ? SFH_SPC_SRC_ROW : start_ok[pick_idx] ? SFH_SPC_SRC_START :
      SFH_SPC_SRC_FIN;
  assign walk_slot = pick_row ? row_slot_next : crow_q[pick_idx];

  // the arriving link joins the sequence number last
  wire [SFH_SEQ_W-1:0] walk_seq_kept = pick_row ? cnext_seq_q[pick_idx] : crow_seq_q[pick_idx];
  assign walk_seq = pick_arrived ? arr_seq : walk_seq_kept;
  wire relink_go = relink && !clear && !rewind && !rollback;

  // Second copy of the link store, read by the chase. Each link also keeps whether it points to a
  // higher slot, so the upper sequence bits of the next row do not wait for a compare on the RAM
  // output. The read is made before the range check is known, and an unused word is ignored.
  wire [SFH_SLOT_W-1:0] chase_addr = relink ? crow_q[relink_ctx] : row_slot_next;

  sfh_ram_1r1w #(
      .DEPTH (SFH_REPLAY_DEPTH),
      .WIDTH (SFH_SLOT_W + 1),
      .ADDR_W(SFH_SLOT_W)
  ) u_chase (
      .clk  (clk),
      .re   (walk_read || relink),
      .raddr(chase_addr),
      .rdata({arr_above, chase_rdata}),
      .we   (link_we),
      .waddr(link_slot),
      .wdata({link_next > link_slot, link_next})
  );

  // entries of a context that has ended leave rp without a decision
  assign rp_dead = rp_valid_q && rp_src != SFH_SPC_SRC_SCAN && cst_q[rp_ctx] == CST_DRAIN;

  assign rp_built = cbuilt_q[rp_ctx];
  assign rp_last_seq = clast_seq_q[rp_ctx];
  assign p1_ctx_sym = csym_q[p1_ctx];

  // context assignment
  reg pick_dup;
  reg free_any;
  reg [CTX_W-1:0] free_ctx;

  always @(*) begin
    pick_dup = 1'b0;
    free_any = 1'b0;
    free_ctx = {CTX_W{1'b0}};
    for (c = NUM_CTX - 1; c >= 0; c = c - 1) begin
      if (cst_q[c] != CST_FREE && csym_q[c] == pick_sym) begin
        pick_dup = 1'b1;
      end
      if (cst_q[c] == CST_FREE) begin
        free_any = 1'b1;
        free_ctx = c[CTX_W-1:0];
      end
    end
  end

  wire assign_ctx = pick_valid && free_any && !pick_dup && !clear;
  assign wk_set = assign_ctx;
  assign wk_set_sym = pick_sym;

  // upper bits of kept and last read rows, incremented ahead of the choice
  reg [HIGH_W-1:0] next_high_up[0:NUM_CTX-1];
  reg [HIGH_W-1:0] row_high_up [0:NUM_CTX-1];

  always @(*) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      next_high_up[c] = cnext_seq_q[c][SFH_SEQ_W-1:SFH_SLOT_W] + HIGH_ONE;
      row_high_up[c]  = crow_seq_q[c][SFH_SEQ_W-1:SFH_SLOT_W] + HIGH_ONE;
    end
  end

  wire [HIGH_W-1:0] row_high_up_next = pick_kept ? next_high_up[pick_idx] : arr_high_up;

  // chase read in flight; a row read at its tail leaves no usable link
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_valid_q <= 1'b0;
      lk_ok_q <= 1'b0;
      lk_ctx_q <= {CTX_W{1'b0}};
      lk_row_q <= {SFH_SLOT_W{1'b0}};
      lk_high_q <= {HIGH_W{1'b0}};
      lk_high_up_q <= HIGH_ONE;
    end else begin
      lk_valid_q <= walk_row || relink_go;
      lk_ok_q <= relink_go || (row_slot_next != ctail_q[pick_idx]);
      lk_ctx_q <= relink_go ? relink_ctx : pick_idx;
      lk_row_q <= relink_go ? crow_q[relink_ctx] : row_slot_next;
      lk_high_q <= relink_go ? crow_seq_q[relink_ctx][SFH_SEQ_W-1:SFH_SLOT_W] :
          row_seq_next[SFH_SEQ_W-1:SFH_SLOT_W];
      lk_high_up_q <= relink_go ? row_high_up[relink_ctx] : row_high_up_next;
    end
  end

  // context updates
  wire d_walk = d_pop && rp_src != SFH_SPC_SRC_SCAN;
  wire rp_leave = rp_valid_q && rp_src != SFH_SPC_SRC_SCAN && (d_pop || rp_dead);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        cst_q[c] <= CST_FREE;
        csym_q[c] <= {SFH_SYM_W{1'b0}};
        ctail_q[c] <= {SFH_SLOT_W{1'b0}};
        ccnt_q[c] <= {CNT_W{1'b0}};
        clast_seq_q[c] <= {SFH_SEQ_W{1'b0}};
        cnext_q[c] <= {SFH_SLOT_W{1'b0}};
        cnext_seq_q[c] <= {SFH_SEQ_W{1'b0}};
        crow_q[c] <= {SFH_SLOT_W{1'b0}};
        crow_seq_q[c] <= {SFH_SEQ_W{1'b0}};
        chead_q[c] <= {SFH_SLOT_W{1'b0}};
        cdone_q[c] <= {SFH_SLOT_W{1'b0}};
        cpend_q[c] <= 2'd0;
        cbase_q[c] <= {SFH_SEQ_W{1'b0}};
        cdelta_q[c] <= {(SFH_SLOT_W + 1) {1'b0}};
      end
      cstart_q <= {NUM_CTX{1'b0}};
      cfin_q   <= {NUM_CTX{1'b0}};
      cbuilt_q <= {NUM_CTX{1'b0}};
      chave_q  <= {NUM_CTX{1'b0}};
      cread_q  <= {NUM_CTX{1'b0}};
    end else begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        // entries in flight
        ccnt_q[c] <= ccnt_q[c] + {{(CNT_W - 1) {1'b0}}, ctx_req[c]} -
            {{(CNT_W - 1) {1'b0}}, rp_leave && rp_ctx == c[CTX_W-1:0]};
        if (cst_q[c] == CST_DRAIN && ccnt_q[c] == {CNT_W{1'b0}}) begin
          cst_q[c] <= CST_FREE;
        end

        // head sequence number, counted back from expected
        if (cpend_q[c] == 2'd1) begin
          cpend_q[c] <= 2'd2;
          cdelta_q[c] <= {
            (cbase_q[c][SFH_SLOT_W-1:0] == cnext_q[c]), cbase_q[c][SFH_SLOT_W-1:0] - cnext_q[c]
          };
        end else if (cpend_q[c] == 2'd2) begin
          cpend_q[c] <= 2'd0;
          cnext_seq_q[c] <= cbase_q[c] - {{(HIGH_W - 1) {1'b0}}, cdelta_q[c]};
          chave_q[c] <= 1'b1;
        end

        // a returning link not read at once is kept
        if (arrive[c] && !rollback) begin
          chave_q[c] <= 1'b1;
          cnext_q[c] <= chase_rdata;
          cnext_seq_q[c] <= arr_seq;
        end

        // a read request of this context
        if (row_load[c]) begin
          chave_q[c] <= 1'b0;
          cread_q[c] <= 1'b1;
          crow_q[c] <= row_slot[c];
          crow_seq_q[c] <= row_seq[c];
        end else if (ctx_req[c] && start_ok[c]) begin
          cstart_q[c] <= 1'b1;
        end else if (ctx_req[c]) begin
          cfin_q[c] <= 1'b1;
        end

        // a row past the last one read may belong to the rejected frame, so it is read again
        if (rollback && cread_q[c]) begin
          chave_q[c] <= 1'b0;
        end

        // appends and undo entries move the tail
        if (tail_we && tail_sym == csym_q[c]) begin
          ctail_q[c] <= tail_slot;
        end

        // decisions
        if (d_walk && rp_ctx == c[CTX_W-1:0]) begin
          if (rp_src == SFH_SPC_SRC_FIN) begin
            cfin_q[c] <= 1'b0;
          end
          case (d_op)
            SFH_SPC_CTX_FREE: cst_q[c] <= CST_DRAIN;
            SFH_SPC_CTX_ROW: begin
              cbuilt_q[c] <= 1'b1;
              clast_seq_q[c] <= rp_seq;
              cdone_q[c] <= rp_slot;
            end
            SFH_SPC_CTX_HEAD: begin
              cst_q[c] <= CST_RUN;
              cnext_q[c] <= d_head;
              chead_q[c] <= d_head;
              ctail_q[c] <= d_tail;
              cpend_q[c] <= 2'd1;
              cbase_q[c] <= expected;
              cbuilt_q[c] <= 1'b0;
              chave_q[c] <= 1'b0;
              cread_q[c] <= 1'b0;
            end
            SFH_SPC_CTX_KEEP: ;
            default: ;
          endcase
        end

        // A rewind drops the entries in flight and resumes after the last decided row, or at the
        // head when none was decided. The context keeps its closing order and what it built.
        if (rewind) begin
          ccnt_q[c]   <= {CNT_W{1'b0}};
          cstart_q[c] <= 1'b0;
          cfin_q[c]   <= 1'b0;
          chave_q[c]  <= 1'b0;
          if (cbuilt_q[c]) begin
            cread_q[c] <= 1'b1;
            crow_q[c] <= cdone_q[c];
            crow_seq_q[c] <= clast_seq_q[c];
          end else begin
            cread_q[c] <= 1'b0;
            cnext_q[c] <= chead_q[c];
            cpend_q[c] <= (cst_q[c] == CST_RUN) ? 2'd1 : 2'd0;
          end
        end

        if (assign_ctx && free_ctx == c[CTX_W-1:0]) begin
          cst_q[c] <= CST_START;
          csym_q[c] <= pick_sym;
          cstart_q[c] <= 1'b0;
          cfin_q[c] <= 1'b0;
          chave_q[c] <= 1'b0;
          cread_q[c] <= 1'b0;
        end
        if (clear) begin
          cst_q[c]   <= CST_FREE;
          ccnt_q[c]  <= {CNT_W{1'b0}};
          cpend_q[c] <= 2'd0;
        end
      end
    end
  end

  assign ctx_busy = (cst_q[0] != CST_FREE) || (cst_q[1] != CST_FREE) || (cst_q[2] != CST_FREE) ||
      (cst_q[3] != CST_FREE);

  // closing walks: set at a frame end that finds them caught up, cleared when the walk ends
  reg [NUM_CTX-1:0] close_q;
  reg live_take_q;
  wire close_now = frame_end && !rollback && !clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_q <= {NUM_CTX{1'b0}};
      clate <= {NUM_CTX{1'b0}};
      live_take_q <= 1'b0;
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        colder[c] <= {NUM_CTX{1'b0}};
      end
    end else begin
      live_take_q <= live_take;
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if (close_now && caught[c] && !close_q[c]) begin
          close_q[c] <= 1'b1;
          colder[c]  <= close_q;
        end

        // a relink still pending at a frame end may now point below expected
        if (relink_go && relink_ctx == c[CTX_W-1:0]) begin
          clate[c] <= 1'b0;
        end else if (close_now && relink_ok[c]) begin
          clate[c] <= 1'b1;
        end

        // a rewound walk that was behind may lie far behind, so it is not caught up before its relink
        if (rewind && cbuilt_q[c] && !caught[c]) begin
          clate[c] <= 1'b1;
        end

        if (clear || (d_walk && rp_ctx == c[CTX_W-1:0] && d_op == SFH_SPC_CTX_FREE) ||
            cst_q[c] != CST_RUN) begin
          close_q[c] <= 1'b0;
          clate[c]   <= 1'b0;
        end
      end
    end
  end

  assign closing = close_q;

  // a live message of a closing symbol waits, and live items leave every other slot to replay
  reg hold_sym;

  always @(*) begin
    hold_sym = 1'b0;
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      if (close_q[c] && cst_q[c] == CST_RUN && csym_q[c] == live_sym) begin
        hold_sym = 1'b1;
      end
    end
  end

  assign walk_hold = (!live_marker && hold_sym) ||
      (|close_q && live_take_q && rp_valid_q && !rp_dead);

  // lowest row a running walk may still read, registered
  reg [SFH_SEQ_W-1:0] low_c;

  always @(*) begin
    low_c = expected;
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      if (cst_q[c] == CST_RUN && cbuilt_q[c] && clast_seq_q[c] < low_c) begin
        low_c = clast_seq_q[c];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_low <= {SFH_SEQ_W{1'b0}};
    end else begin
      ctx_low <= low_c;
    end
  end

endmodule

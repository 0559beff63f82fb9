module sfh_cov_spc (
    clk,
    rst_n,
    st_q,
    cv_q,
    wk_q,
    wr_en,
    wr_sym,
    wr_st,
    flip_spec,
    spec_any,
    make_stale,
    scan_end,
    l_load,
    l_addr
);

  `include "sfh_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [SFH_SST_W*SFH_NUM_SYMBOLS-1:0] st_q;
  input logic [SFH_NUM_SYMBOLS-1:0] cv_q;
  input logic [SFH_NUM_SYMBOLS-1:0] wk_q;
  input logic wr_en;
  input logic [SFH_SYM_W-1:0] wr_sym;
  input logic [SFH_SST_W-1:0] wr_st;
  input logic flip_spec;
  input logic spec_any;
  input logic make_stale;
  input logic scan_end;
  input logic l_load;
  input logic [SFH_SYM_W-1:0] l_addr;

  // transition codes are from * 8 + to
  logic [5:0] move_now;
  logic live_walk_now;

  covergroup cg_sym_move;
    cp_move: coverpoint move_now {
      bins clean_to_spec = {1};
      bins clean_to_poisoned = {2};
      bins clean_to_lagging = {3};
      bins clean_to_restoring = {4};
      bins clean_to_stale = {5};
      bins spec_to_clean = {8};
      bins spec_to_poisoned = {10};
      bins spec_to_lagging = {11};
      bins spec_to_restoring = {12};
      bins spec_to_stale = {13};
      bins poisoned_to_clean = {16};
      bins poisoned_to_spec = {17};
      bins poisoned_to_lagging = {19};
      bins poisoned_to_restoring = {20};
      bins poisoned_to_stale = {21};
      bins lagging_to_clean = {24};
      bins lagging_to_spec = {25};
      bins lagging_to_poisoned = {26};
      bins lagging_to_restoring = {28};
      bins lagging_to_stale = {29};
      bins restoring_to_clean = {32};
      bins restoring_to_spec = {33};
      bins restoring_to_poisoned = {34};
      bins restoring_to_lagging = {35};
      bins restoring_to_stale = {37};
      bins stale_to_clean = {40};
      bins stale_to_spec = {41};
      bins stale_to_poisoned = {42};
      bins stale_to_lagging = {43};
      bins stale_to_restoring = {44};
    }
  endgroup

  covergroup cg_live_walk;
    cp_live: coverpoint live_walk_now {bins live_for_walking_symbol = {1'b1};}
  endgroup

  cg_sym_move sym_move = new();
  cg_live_walk live_walk = new();

  logic [63:0] seen;
  logic [SFH_SST_W-1:0] from_st;
  logic [SFH_SST_W-1:0] to_st;

  task automatic note(input logic [SFH_SST_W-1:0] from, input logic [SFH_SST_W-1:0] to);
    if (from != to && !seen[from*8+to]) begin
      seen[from*8+to] = 1'b1;
      move_now = {from, to};
      sym_move.sample();
    end
  endtask

  // bulk changes walk every symbol, but only in the rare cycles that make them
  always @(posedge clk) begin
    if (rst_n) begin
      seen = '0;
      if (make_stale) begin
        for (int s = 0; s < SFH_NUM_SYMBOLS; s++) begin
          note(st_q[s*SFH_SST_W+:SFH_SST_W], SFH_SST_STALE);
        end
      end else begin
        if (wr_en) begin
          note(st_q[wr_sym*SFH_SST_W+:SFH_SST_W], wr_st);
        end
        if (flip_spec && spec_any) begin
          note(SFH_SST_SPEC, SFH_SST_CLEAN);
        end
        if (scan_end) begin
          for (int s = 0; s < SFH_NUM_SYMBOLS; s++) begin
            from_st = st_q[s*SFH_SST_W+:SFH_SST_W];
            to_st   = cv_q[s] ? SFH_SST_LAGGING : SFH_SST_CLEAN;
            if (!(wr_en && wr_sym == s) &&
                (from_st == SFH_SST_POISONED || from_st == SFH_SST_RESTORING)) begin
              note(from_st, to_st);
            end
          end
        end
      end

      if (l_load && wk_q[l_addr] && st_q[l_addr*SFH_SST_W+:SFH_SST_W] == SFH_SST_LAGGING) begin
        live_walk_now = 1'b1;
        live_walk.sample();
      end
    end
  end

endmodule

module sfh_spc_state (
    clk,
    rst_n,
    l_sym,
    l_st,
    l_ver,
    l_prov,
    l_cv,
    r_sym,
    r_st,
    r_ver,
    r_cv,
    query_sym,
    query_clean,
    wr_en,
    wr_sym,
    wr_st,
    wr_ver,
    wr_prov,
    wr_cv,
    wk_set,
    wk_set_sym,
    wk_clr,
    wk_clr_sym,
    wk_clear,
    verdict_good,
    prov_clear,
    flip_spec,
    make_stale,
    scan_end,
    lag_vec,
    spec_any,
    prov_any,
    lag_any
);

  `include "sfh_params.vh"

  input wire clk;
  input wire rst_n;
  input wire [SFH_SYM_W-1:0] l_sym;
  output wire [SFH_SST_W-1:0] l_st;
  output wire l_ver;
  output wire l_prov;
  output wire l_cv;
  input wire [SFH_SYM_W-1:0] r_sym;
  output wire [SFH_SST_W-1:0] r_st;
  output wire r_ver;
  output wire r_cv;
  input wire [SFH_SYM_W-1:0] query_sym;
  output reg query_clean;
  input wire wr_en;
  input wire [SFH_SYM_W-1:0] wr_sym;
  input wire [SFH_SST_W-1:0] wr_st;
  input wire wr_ver;
  input wire wr_prov;
  input wire wr_cv;
  input wire wk_set;
  input wire [SFH_SYM_W-1:0] wk_set_sym;
  input wire wk_clr;
  input wire [SFH_SYM_W-1:0] wk_clr_sym;
  input wire wk_clear;
  input wire verdict_good;
  input wire prov_clear;
  input wire flip_spec;
  input wire make_stale;
  input wire scan_end;
  output wire [SFH_NUM_SYMBOLS-1:0] lag_vec;
  output wire spec_any;
  output wire prov_any;
  output reg lag_any;

  reg [SFH_SST_W*SFH_NUM_SYMBOLS-1:0] st_q;
  reg [SFH_NUM_SYMBOLS-1:0] ver_q;
  reg [SFH_NUM_SYMBOLS-1:0] prov_q;
`ifndef SFH_NO_SPEC
  reg [SFH_NUM_SYMBOLS-1:0] cv_q;
  reg [SFH_NUM_SYMBOLS-1:0] wk_q;
`endif
  wire [SFH_NUM_SYMBOLS-1:0] spec_vec;
  wire [SFH_NUM_SYMBOLS-1:0] lag_all;
  wire [SFH_NUM_SYMBOLS-1:0] clean_vec;

  // one process per symbol keeps the bulk changes cheap to elaborate
  genvar s;
  generate
    for (s = 0; s < SFH_NUM_SYMBOLS; s = s + 1) begin : g_symbol
      wire [SFH_SST_W-1:0] st = st_q[s*SFH_SST_W+:SFH_SST_W];
      wire write_here = wr_en && (wr_sym == s);
      wire poisoned_or_restoring = (st == SFH_SST_POISONED) || (st == SFH_SST_RESTORING);

      // bulk changes act on every symbol, the single write on one
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          st_q[s*SFH_SST_W+:SFH_SST_W] <= SFH_SST_CLEAN;
          ver_q[s] <= 1'b0;
          prov_q[s] <= 1'b0;
        end else begin
          if (make_stale) begin
            st_q[s*SFH_SST_W+:SFH_SST_W] <= SFH_SST_STALE;
            prov_q[s] <= 1'b0;
          end else if (write_here) begin
            st_q[s*SFH_SST_W+:SFH_SST_W] <= wr_st;
            ver_q[s] <= wr_ver;
            prov_q[s] <= wr_prov;
          end else begin
            if (verdict_good && prov_q[s]) begin
              ver_q[s] <= !ver_q[s];
            end
            if (verdict_good || prov_clear) begin
              prov_q[s] <= 1'b0;
            end
`ifndef SFH_NO_SPEC
            if (flip_spec && st == SFH_SST_SPEC) begin
              st_q[s*SFH_SST_W+:SFH_SST_W] <= SFH_SST_CLEAN;
              ver_q[s] <= !ver_q[s];
            end
            if (scan_end && poisoned_or_restoring) begin
              st_q[s*SFH_SST_W+:SFH_SST_W] <= cv_q[s] ? SFH_SST_LAGGING : SFH_SST_CLEAN;
            end
`else
            if (scan_end && poisoned_or_restoring) begin
              st_q[s*SFH_SST_W+:SFH_SST_W] <= SFH_SST_CLEAN;
            end
`endif
          end
        end
      end

`ifndef SFH_NO_SPEC
      // chain valid and walking bits
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cv_q[s] <= 1'b0;
          wk_q[s] <= 1'b0;
        end else begin
          if (make_stale) begin
            cv_q[s] <= 1'b0;
            wk_q[s] <= 1'b0;
          end else begin
            if (write_here) begin
              cv_q[s] <= wr_cv;
            end else if (flip_spec && st == SFH_SST_SPEC) begin
              cv_q[s] <= 1'b0;
            end
            if (wk_clear || (wk_clr && wk_clr_sym == s)) begin
              wk_q[s] <= 1'b0;
            end else if (wk_set && wk_set_sym == s) begin
              wk_q[s] <= 1'b1;
            end
          end
        end
      end
`endif

      assign spec_vec[s]  = st == SFH_SST_SPEC;
      assign lag_all[s]   = st == SFH_SST_LAGGING;
      assign clean_vec[s] = st == SFH_SST_CLEAN;
    end
  endgenerate

  // read ports
  assign l_st     = st_q[l_sym*SFH_SST_W+:SFH_SST_W];
  assign l_ver    = ver_q[l_sym];
  assign l_prov   = prov_q[l_sym];
  assign r_st     = st_q[r_sym*SFH_SST_W+:SFH_SST_W];
  assign r_ver    = ver_q[r_sym];
  assign spec_any = |spec_vec;
  assign prov_any = |prov_q;

`ifndef SFH_NO_SPEC
  assign l_cv    = cv_q[l_sym];
  assign r_cv    = cv_q[r_sym];
  assign lag_vec = lag_all & ~wk_q;
`else
  // no chains, and nothing is ever lagging or walking
  assign l_cv    = 1'b0;
  assign r_cv    = 1'b0;
  assign lag_vec = {SFH_NUM_SYMBOLS{1'b0}};

  wire unused_walk = &{1'b0, wr_cv, wk_set, wk_set_sym, wk_clr, wk_clr_sym, wk_clear, flip_spec};
`endif

  // query and walk summary
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_clean <= 1'b0;
      lag_any <= 1'b0;
    end else begin
      query_clean <= clean_vec[query_sym];
      lag_any <= |lag_all;
    end
  end

endmodule

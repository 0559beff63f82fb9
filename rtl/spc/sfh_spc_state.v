module sfh_spc_state (
    clk,
    rst_n,
    l_addr,
    l_load,
    l_st,
    l_ver,
    l_prov,
    l_cv,
    r_addr,
    r_load,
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
  input wire [SFH_SYM_W-1:0] l_addr;
  input wire l_load;
  output wire [SFH_SST_W-1:0] l_st;
  output wire l_ver;
  output wire l_prov;
  output wire l_cv;
  input wire [SFH_SYM_W-1:0] r_addr;
  input wire r_load;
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

  localparam integer BITS_W = SFH_SST_W + 3;

  reg [SFH_SST_W*SFH_NUM_SYMBOLS-1:0] st_q;
  reg [SFH_NUM_SYMBOLS-1:0] ver_q;
  reg [SFH_NUM_SYMBOLS-1:0] prov_q;
`ifndef SFH_NO_SPEC
  reg [SFH_NUM_SYMBOLS-1:0] cv_q;
  reg [SFH_NUM_SYMBOLS-1:0] wk_q;
`else
  wire [SFH_NUM_SYMBOLS-1:0] cv_q = {SFH_NUM_SYMBOLS{1'b0}};
`endif
  wire [SFH_NUM_SYMBOLS-1:0] spec_vec;
  wire [SFH_NUM_SYMBOLS-1:0] lag_all;
  wire [SFH_NUM_SYMBOLS-1:0] clean_vec;
  wire stale = make_stale;
  wire [BITS_W-1:0] wr_bits = {wr_st, wr_ver, wr_prov, wr_cv};

  // next state of one symbol, shared by the flops and the read-ahead copies
  function [BITS_W-1:0] next_bits;
    input [BITS_W-1:0] cur;
    input write_here;
    reg [SFH_SST_W-1:0] st;
    reg ver;
    reg prov;
    reg cv;
    begin
      {st, ver, prov, cv} = cur;
      if (stale) begin
        st   = SFH_SST_STALE;
        prov = 1'b0;
        cv   = 1'b0;
      end else if (write_here) begin
        {st, ver, prov, cv} = wr_bits;
      end else begin
        if (flip_spec && cur[BITS_W-1-:SFH_SST_W] == SFH_SST_SPEC) begin
          st  = SFH_SST_CLEAN;
          ver = !cur[2];
          cv  = 1'b0;
        end else if (verdict_good && cur[1]) begin
          ver = !cur[2];
        end
        if (verdict_good || prov_clear) begin
          prov = 1'b0;
        end
        if (scan_end && (cur[BITS_W-1-:SFH_SST_W] == SFH_SST_POISONED ||
                         cur[BITS_W-1-:SFH_SST_W] == SFH_SST_RESTORING)) begin
          st = cur[0] ? SFH_SST_LAGGING : SFH_SST_CLEAN;
        end
      end
      next_bits = {st, ver, prov, cv};
    end
  endfunction

  // one process per symbol keeps the bulk changes cheap to elaborate
  genvar s;
  generate
    for (s = 0; s < SFH_NUM_SYMBOLS; s = s + 1) begin : g_symbol
      wire [SFH_SST_W-1:0] st = st_q[s*SFH_SST_W+:SFH_SST_W];
      wire write_here = wr_en && (wr_sym == s);
      wire [BITS_W-1:0] next = next_bits({st, ver_q[s], prov_q[s], cv_q[s]}, write_here);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          st_q[s*SFH_SST_W+:SFH_SST_W] <= SFH_SST_CLEAN;
          ver_q[s] <= 1'b0;
          prov_q[s] <= 1'b0;
        end else begin
          {st_q[s*SFH_SST_W+:SFH_SST_W], ver_q[s], prov_q[s]} <= next[BITS_W-1:1];
        end
      end

`ifndef SFH_NO_SPEC
      // chain valid and walking bits
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cv_q[s] <= 1'b0;
          wk_q[s] <= 1'b0;
        end else begin
          cv_q[s] <= next[0];
          if (make_stale || wk_clear || (wk_clr && wk_clr_sym == s)) begin
            wk_q[s] <= 1'b0;
          end else if (wk_set && wk_set_sym == s) begin
            wk_q[s] <= 1'b1;
          end
        end
      end
`else
      wire unused_cv = next[0];
`endif

      assign spec_vec[s]  = st == SFH_SST_SPEC;
      assign lag_all[s]   = st == SFH_SST_LAGGING;
      assign clean_vec[s] = st == SFH_SST_CLEAN;
    end
  endgenerate

  // read-ahead copies: the flops' next value at the address, or the kept copy's next value
  reg [BITS_W-1:0] l_q;
  reg [SFH_SYM_W-1:0] l_sym_q;
  reg [BITS_W-1:0] r_q;
  reg [SFH_SYM_W-1:0] r_sym_q;
  wire [BITS_W-1:0] l_read = {
    st_q[l_addr*SFH_SST_W+:SFH_SST_W], ver_q[l_addr], prov_q[l_addr], cv_q[l_addr]
  };
  wire [BITS_W-1:0] r_read = {
    st_q[r_addr*SFH_SST_W+:SFH_SST_W], ver_q[r_addr], prov_q[r_addr], cv_q[r_addr]
  };
  wire [BITS_W-1:0] l_next = l_load ? next_bits(
      l_read, wr_en && wr_sym == l_addr
  ) : next_bits(
      l_q, wr_en && wr_sym == l_sym_q
  );
  wire [BITS_W-1:0] r_next = r_load ? next_bits(
      r_read, wr_en && wr_sym == r_addr
  ) : next_bits(
      r_q, wr_en && wr_sym == r_sym_q
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l_q <= {BITS_W{1'b0}};
      l_sym_q <= {SFH_SYM_W{1'b0}};
      r_q <= {BITS_W{1'b0}};
      r_sym_q <= {SFH_SYM_W{1'b0}};
    end else begin
      l_q <= l_next;
      r_q <= r_next;
      if (l_load) begin
        l_sym_q <= l_addr;
      end
      if (r_load) begin
        r_sym_q <= r_addr;
      end
    end
  end

  assign {l_st, l_ver, l_prov, l_cv} = l_q;
  assign {r_st, r_ver, r_cv} = {r_q[BITS_W-1:2], r_q[0]};

`ifndef SFH_NO_SPEC
  assign lag_vec = lag_all & ~wk_q;
`else
  // nothing is ever lagging or walking
  assign lag_vec = {SFH_NUM_SYMBOLS{1'b0}};

  wire unused_walk = &{1'b0, wk_set, wk_set_sym, wk_clr, wk_clr_sym, wk_clear, lag_all};
`endif
  assign spec_any = |spec_vec;
  assign prov_any = |prov_q;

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

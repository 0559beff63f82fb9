module sfh_spc_ahead (
    clk,
    rst_n,
    in_data,
    load,
    l_take,
    frame_busy,
    burst_tail_q,
    b_next_sym,
    ptr_we,
    ptr_sym,
    ptr_head,
    ptr_tail,
    sweep_active,
    sweep_addr,
    r_next_sym,
    cand_load,
    cand_seq,
    rp_seq,
    commit_q,
    scan_q,
    scan_to_q,
    restore_low_q,
    gap_open_q,
    gap_first,
    s1_valid,
    s1_q,
    s1_end_q,
    s1_next_q,
    s1_back_q,
    l_addr,
    l_load,
    l_head,
    l_tail,
    r_head,
    r_tail,
    c_off_q,
    s_off_q,
    r_off_q,
    t_off_q,
    lag_q,
    late_bound_q,
    late_back_q,
    late_first_q,
    beyond_q
);

  `include "sfh_params.vh"

  localparam [SFH_SEQ_W-1:0] ONE = 1;
  localparam [SFH_SEQ_W:0] HELD_BACK = {{(SFH_SEQ_W + 1 - 32) {1'b0}}, SFH_REPLAY_DEPTH - 1};

  input wire clk, rst_n;
  input wire [SFH_ITEM_W-1:0] in_data;
  input wire load, l_take, frame_busy, burst_tail_q;
  input wire [SFH_SYM_W-1:0] b_next_sym;
  input wire ptr_we;
  input wire [SFH_SYM_W-1:0] ptr_sym;
  input wire [SFH_SLOT_W-1:0] ptr_head, ptr_tail;
  input wire sweep_active;
  input wire [SFH_SYM_W-1:0] sweep_addr, r_next_sym;
  input wire cand_load;
  input wire [SFH_SEQ_W-1:0] cand_seq, rp_seq, commit_q, scan_q, scan_to_q, restore_low_q;
  input wire [SFH_NUM_GAPS-1:0] gap_open_q;
  input wire [SFH_NUM_GAPS*SFH_SEQ_W-1:0] gap_first;
  output reg s1_valid;
  output reg [SFH_ITEM_W-1:0] s1_q;
  output reg [SFH_SEQ_W-1:0] s1_end_q, s1_next_q, s1_back_q;
  output wire [SFH_SYM_W-1:0] l_addr;
  output wire l_load;
  output wire [SFH_SLOT_W-1:0] l_head, l_tail, r_head, r_tail;
  output reg [2:0] c_off_q, s_off_q, t_off_q, lag_q;
  output wire [2:0] r_off_q;
  output reg late_bound_q, late_back_q, late_first_q, beyond_q;

  // input register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (load) begin
      s1_valid <= 1'b1;
    end else if (l_take) begin
      s1_valid <= 1'b0;
    end
  end

  // end of a marker interval and the sequence after a message, one add each
  wire in_marker = in_data[SFH_ITEM_KIND_BIT];
  wire [SFH_SYM_W-1:0] in_sym = in_data[SFH_ITEM_SYM_LSB+:SFH_SYM_W];
  wire [SFH_SEQ_W-1:0] in_mk_seq = in_data[SFH_ITEM_MARKER_LSB+SFH_MK_SEQ_LSB+:SFH_SEQ_W];
  wire [SFH_MK_SPAN_W-1:0] in_mk_span = in_data[SFH_ITEM_MARKER_LSB+SFH_MK_COUNT_LSB+:SFH_MK_SPAN_W];
  wire [SFH_SEQ_W-1:0] in_seq = in_data[SFH_ITEM_SEQ_LSB+:SFH_SEQ_W];
  wire [SFH_SEQ_W:0] in_back = {1'b0, in_seq} - HELD_BACK;

  always @(posedge clk) begin
    if (load) begin
      s1_q <= in_data;
      s1_end_q <= in_mk_seq + {{(SFH_SEQ_W - SFH_MK_SPAN_W) {1'b0}}, in_mk_span};
      s1_next_q <= in_seq + ONE;
      s1_back_q <= in_back[SFH_SEQ_W] ? {SFH_SEQ_W{1'b0}} : in_back[SFH_SEQ_W-1:0];
    end
  end

  wire s1_marker = s1_q[SFH_ITEM_KIND_BIT];
  wire [SFH_SYM_W-1:0] s1_sym = s1_q[SFH_ITEM_SYM_LSB+:SFH_SYM_W];
  wire [SFH_SEQ_W-1:0] s1_seq = s1_q[SFH_ITEM_SEQ_LSB+:SFH_SEQ_W];
  wire [SFH_SEQ_W-1:0] mk_seq = s1_q[SFH_ITEM_MARKER_LSB+SFH_MK_SEQ_LSB+:SFH_SEQ_W];

  // state read address of the input copy, which never depends on the decision
  assign l_addr = frame_busy ? b_next_sym : (burst_tail_q && s1_valid) ? s1_sym : in_sym;
  assign l_load = frame_busy || burst_tail_q || load;

`ifndef SFH_NO_SPEC
  localparam integer PTR_W = 2 * SFH_SLOT_W;

  // chain pointers, one copy read for the input item and one for the replay candidate
  wire [PTR_W-1:0] ptr_l_rdata;
  wire [PTR_W-1:0] ptr_r_rdata;
  wire [SFH_SYM_W-1:0] ptr_l_raddr = frame_busy ? b_next_sym : (load ? in_sym : s1_sym);
  wire ptr_wen = ptr_we || sweep_active;
  wire [SFH_SYM_W-1:0] ptr_waddr = sweep_active ? sweep_addr : ptr_sym;
  wire [PTR_W-1:0] ptr_wdata = sweep_active ? {PTR_W{1'b0}} : {ptr_head, ptr_tail};

  sfh_ram_1r1w #(
      .DEPTH (SFH_NUM_SYMBOLS),
      .WIDTH (PTR_W),
      .ADDR_W(SFH_SYM_W)
  ) u_ptr_l (
      .clk  (clk),
      .re   (1'b1),
      .raddr(ptr_l_raddr),
      .rdata(ptr_l_rdata),
      .we   (ptr_wen),
      .waddr(ptr_waddr),
      .wdata(ptr_wdata)
  );

  sfh_ram_1r1w #(
      .DEPTH (SFH_NUM_SYMBOLS),
      .WIDTH (PTR_W),
      .ADDR_W(SFH_SYM_W)
  ) u_ptr_r (
      .clk  (clk),
      .re   (1'b1),
      .raddr(r_next_sym),
      .rdata(ptr_r_rdata),
      .we   (ptr_wen),
      .waddr(ptr_waddr),
      .wdata(ptr_wdata)
  );

  // a write in the read cycle is not seen by the read, so it is forwarded
  reg ptr_l_hit_q;
  reg ptr_r_hit_q;
  reg [PTR_W-1:0] ptr_fwd_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_l_hit_q <= 1'b0;
      ptr_r_hit_q <= 1'b0;
      ptr_fwd_data_q <= {PTR_W{1'b0}};
    end else begin
      ptr_l_hit_q <= ptr_wen && ptr_waddr == ptr_l_raddr;
      ptr_r_hit_q <= ptr_wen && ptr_waddr == r_next_sym;
      ptr_fwd_data_q <= ptr_wdata;
    end
  end

  wire [PTR_W-1:0] ptr_l = ptr_l_hit_q ? ptr_fwd_data_q : ptr_l_rdata;
  wire [PTR_W-1:0] ptr_r = ptr_r_hit_q ? ptr_fwd_data_q : ptr_r_rdata;
  assign l_head = ptr_l[SFH_SLOT_W+:SFH_SLOT_W];
  assign l_tail = ptr_l[0+:SFH_SLOT_W];
  assign r_head = ptr_r[SFH_SLOT_W+:SFH_SLOT_W];
  assign r_tail = ptr_r[0+:SFH_SLOT_W];
`else
  // no chains without speculation
  assign l_head = {SFH_SLOT_W{1'b0}};
  assign l_tail = {SFH_SLOT_W{1'b0}};
  assign r_head = {SFH_SLOT_W{1'b0}};
  assign r_tail = {SFH_SLOT_W{1'b0}};

  wire unused_ptr = &{1'b0, ptr_we, ptr_sym, ptr_head, ptr_tail, sweep_active, sweep_addr, r_next_sym};
`endif

  // offsets for the next decision, saturated to -4..3
  function [2:0] sat_diff;
    input [SFH_SEQ_W-1:0] a;
    input [SFH_SEQ_W-1:0] b;
    reg [SFH_SEQ_W:0] d;
    begin
      d = {1'b0, a} - {1'b0, b};
      if (!d[SFH_SEQ_W]) begin
        sat_diff = (|d[SFH_SEQ_W-1:2]) ? 3'd3 : {1'b0, d[1:0]};
      end else begin
        sat_diff = (&d[SFH_SEQ_W-1:2]) ? d[2:0] : 3'b100;
      end
    end
  endfunction

  function below_two;
    input [2:0] off;
    below_two = off[2] && off != 3'b111;
  endfunction

  // beyond the oldest gap, compared with every open gap at once
  integer g;
  reg cand_beyond;
  reg rp_beyond;

  always @(*) begin
    cand_beyond = &cand_seq;
    rp_beyond   = &rp_seq;
    for (g = 0; g < SFH_NUM_GAPS; g = g + 1) begin
      if (gap_open_q[g] && cand_seq >= gap_first[g*SFH_SEQ_W+:SFH_SEQ_W]) begin
        cand_beyond = 1'b1;
      end
      if (gap_open_q[g] && rp_seq >= gap_first[g*SFH_SEQ_W+:SFH_SEQ_W]) begin
        rp_beyond = 1'b1;
      end
    end
  end

  wire [SFH_SEQ_W-1:0] in_at_seq = in_marker ? in_mk_seq : in_seq;
  wire [SFH_SEQ_W-1:0] s1_at_seq = s1_marker ? mk_seq : s1_seq;

  // both operands are taken for the item and the candidate held next, and the decision chooses
  wire [2:0] c_off_d = load ? sat_diff(in_at_seq, commit_q) : sat_diff(s1_at_seq, commit_q);
  wire [2:0] s_off_d = load ? sat_diff(in_seq, scan_q) : sat_diff(s1_seq, scan_q);
  wire late_bound_d = load ? below_two(
      sat_diff(in_seq, restore_low_q)
  ) : below_two(
      sat_diff(s1_seq, restore_low_q)
  );
  wire late_back_d = below_two(sat_diff(in_seq, s1_back_q));
  wire late_first_d = below_two(sat_diff(in_seq, s1_seq));
  wire [2:0] r_off_cand_d = sat_diff(cand_seq, scan_q);
  wire [2:0] r_off_rp_d = sat_diff(rp_seq, scan_q);
  wire beyond_d = cand_load ? cand_beyond : rp_beyond;
  wire [2:0] t_off_d = sat_diff(scan_q, scan_to_q);
  wire [2:0] lag_d = sat_diff(commit_q, scan_q);

  // Both offsets of rp are registered and the load chooses after the flops. Synthesis otherwise
  // moves the choice ahead of the subtract, and cand_load, which follows out_accept, runs through it.
  reg [2:0] r_off_cand_q;
  reg [2:0] r_off_rp_q;
  reg r_cand_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_off_q <= 3'd0;
      s_off_q <= 3'd0;
      r_off_cand_q <= 3'd0;
      r_off_rp_q <= 3'd0;
      r_cand_q <= 1'b0;
      t_off_q <= 3'd0;
      lag_q <= 3'd0;
      late_bound_q <= 1'b0;
      late_back_q <= 1'b0;
      late_first_q <= 1'b0;
      beyond_q <= 1'b0;
    end else begin
      c_off_q <= c_off_d;
      s_off_q <= s_off_d;
      late_bound_q <= late_bound_d;
      late_back_q <= late_back_d;
      late_first_q <= late_first_d;
      r_off_cand_q <= r_off_cand_d;
      r_off_rp_q <= r_off_rp_d;
      r_cand_q <= cand_load;
      beyond_q <= beyond_d;
      t_off_q <= t_off_d;
      lag_q <= lag_d;
    end
  end

  assign r_off_q = r_cand_q ? r_off_cand_q : r_off_rp_q;

endmodule

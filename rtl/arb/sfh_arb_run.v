module sfh_arb_run (
    clk,
    rst_n,
    invalidate,
    decide,
    sel_valid,
    sel_line,
    sel_slot,
    sel_count,
    mix_any,
    mix_lo,
    mix_hi,
    mix_more,
    pop,
    d_dispatch,
    d_again,
    d_advance,
    search,
    search_from,
    search_set,
    search_dist,
    cursor,
    sent,
    run_ready,
    run_lo,
    run_hi,
    run_again,
    run_skip
);

  `include "sfh_params.vh"

  input wire clk;
  input wire rst_n;
  input wire invalidate;
  input wire decide;
  input wire sel_valid;
  input wire [SFH_LINE_W-1:0] sel_line;
  input wire [SFH_MAP_INDEX_W-1:0] sel_slot;
  input wire [SFH_COUNT_W-1:0] sel_count;
  input wire mix_any;
  input wire [SFH_MSG_INDEX_W-1:0] mix_lo;
  input wire [SFH_MSG_INDEX_W-1:0] mix_hi;
  input wire mix_more;
  input wire [SFH_NUM_LINES-1:0] pop;
  input wire d_dispatch;
  input wire d_again;
  input wire d_advance;

  output reg search;
  output reg [SFH_MAP_INDEX_W-1:0] search_from;
  output reg search_set;
  input wire [SFH_MAP_LEN_W-1:0] search_dist;

  output wire [SFH_MSG_INDEX_W-1:0] cursor;
  output wire sent;
  output wire run_ready;
  output wire [SFH_MSG_INDEX_W-1:0] run_lo;
  output wire [SFH_MSG_INDEX_W-1:0] run_hi;
  output wire run_again;
  output wire [SFH_MAP_LEN_W-1:0] run_skip;

  localparam integer SUM_W = SFH_MSG_INDEX_W + 1;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_FIRST = 3'd1;
  localparam [2:0] ST_FIRST_END = 3'd2;
  localparam [2:0] ST_SET = 3'd3;
  localparam [2:0] ST_SET_END = 3'd4;
  localparam [2:0] ST_NEXT = 3'd5;
  localparam [2:0] ST_NEXT_END = 3'd6;
  localparam [2:0] ST_READY = 3'd7;

  integer l;

  // progress through the frame at the head of every line
  reg [SFH_MSG_INDEX_W-1:0] cursor_q[0:SFH_NUM_LINES-1];
  reg [SFH_NUM_LINES-1:0] sent_q;

  assign cursor = cursor_q[sel_line];
  assign sent = sent_q[sel_line];

  // search state of the selected frame
  reg [2:0] state_q;
  reg [SFH_LINE_W-1:0] line_q;
  reg [SFH_MSG_INDEX_W-1:0] start_q;
  reg [SFH_MSG_INDEX_W-1:0] gap_lo_q;
  reg [SFH_MSG_INDEX_W-1:0] gap_hi_q;
  reg more_q;
  reg [SFH_MSG_INDEX_W-1:0] lo_q;
  reg [SFH_MSG_INDEX_W-1:0] hi_q;
  reg found_q;
  reg [SFH_MSG_INDEX_W-1:0] next_q;
  reg [SFH_MAP_LEN_W-1:0] skip_q;

  wire restart = invalidate || !sel_valid || (state_q != ST_IDLE && sel_line != line_q);

  // start of each search, and the distance found added to it
  wire [SFH_MSG_INDEX_W-1:0] from_first = (start_q < gap_lo_q) ? gap_lo_q : start_q;
  wire [SFH_MSG_INDEX_W-1:0] from_set = (lo_q < gap_lo_q) ? gap_lo_q : lo_q;
  reg [SFH_MSG_INDEX_W-1:0] from;

  always @(*) begin
    search = 1'b0;
    search_set = 1'b0;
    from = from_first;
    case (state_q)
      ST_FIRST: begin
        search = 1'b1;
      end
      ST_SET: begin
        search = 1'b1;
        search_set = 1'b1;
        from = from_set;
      end
      ST_NEXT: begin
        search = 1'b1;
        from = hi_q;
      end
      default: begin
      end
    endcase
    search_from = sel_slot + from[SFH_MAP_INDEX_W-1:0];
  end

  reg [SFH_MSG_INDEX_W-1:0] from_q;
  wire none = search_dist[SFH_MAP_LEN_W-1];
  wire [SUM_W-1:0] reach = {1'b0, from_q} +
      {{(SUM_W - SFH_MAP_LEN_W) {1'b0}}, search_dist};
  wire below_hi = !none && (reach < {1'b0, gap_hi_q});
  wire [SFH_MSG_INDEX_W-1:0] reach_cut = below_hi ? reach[SFH_MSG_INDEX_W-1:0] : gap_hi_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else if (restart) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (decide && mix_any) begin
            state_q <= ST_FIRST;
          end
        end
        ST_READY: begin
        end
        default: begin
          state_q <= state_q + 3'd1;
        end
      endcase
    end
  end

  // first undelivered message of the part, the first delivered one above it, and the first
  // undelivered one after that
  always @(posedge clk) begin
    if (search) begin
      from_q <= from;
    end
    case (state_q)
      ST_IDLE: begin
        line_q <= sel_line;
        start_q <= cursor;
        gap_lo_q <= mix_lo;
        gap_hi_q <= mix_hi;
        more_q <= mix_more;
      end
      ST_FIRST_END: begin
        lo_q <= (start_q < gap_lo_q) ? start_q : reach_cut;
      end
      ST_SET_END: begin
        found_q <= below_hi;
        hi_q <= below_hi ? reach_cut : (more_q ? gap_hi_q : sel_count);
      end
      ST_NEXT_END: begin
        next_q <= found_q ? reach_cut : hi_q;
        skip_q <= search_dist;
      end
      default: begin
      end
    endcase
  end

  assign run_ready = state_q == ST_READY;
  assign run_lo = lo_q;
  assign run_hi = hi_q;
  assign run_again = next_q < sel_count;
  assign run_skip = mix_any ? skip_q : {SFH_MAP_LEN_W{1'b0}};

  // A frame taken in parts stays at the head of its line until its last part, and its messages
  // already taken are skipped from then on.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (l = 0; l < SFH_NUM_LINES; l = l + 1) begin
        cursor_q[l] <= {SFH_MSG_INDEX_W{1'b0}};
      end
      sent_q <= {SFH_NUM_LINES{1'b0}};
    end else begin
      for (l = 0; l < SFH_NUM_LINES; l = l + 1) begin
        if (pop[l]) begin
          cursor_q[l] <= {SFH_MSG_INDEX_W{1'b0}};
          sent_q[l]   <= 1'b0;
        end
      end
      if ((d_dispatch && d_again) || d_advance) begin
        cursor_q[sel_line] <= next_q;
      end
      if (d_dispatch && d_again) begin
        sent_q[sel_line] <= 1'b1;
      end
    end
  end

endmodule

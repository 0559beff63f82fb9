module sfh_out_walk (
    clk,
    rst_n,
    set_valid,
    set_sym,
    clear_valid,
    clear_sym,
    refresh,
    walk_enable,
    gate_idle,
    pick_valid_s1,
    pick_sym_s1,
    lookup_sym,
    lookup_pending_s1
);

  `include "sfh_params.vh"

  // a pick is forced when this many cycles have passed without one
  parameter integer SHARE = 16;

  input wire clk;
  input wire rst_n;
  input wire set_valid;
  input wire [SFH_SYM_W-1:0] set_sym;
  input wire clear_valid;
  input wire [SFH_SYM_W-1:0] clear_sym;
  input wire refresh;
  input wire walk_enable;
  input wire gate_idle;
  output reg pick_valid_s1;
  output reg [SFH_SYM_W-1:0] pick_sym_s1;
  input wire [SFH_SYM_W-1:0] lookup_sym;
  output reg lookup_pending_s1;

  localparam integer GROUP_W = 64;
  localparam integer GROUP_BITS = 6;
  localparam integer NUM_GROUPS = SFH_NUM_SYMBOLS / GROUP_W;
  localparam integer SHARE_W = 5;
  localparam [SHARE_W-1:0] SHARE_LAST = SHARE[SHARE_W-1:0] - 1'b1;

  reg [SFH_NUM_SYMBOLS-1:0] pending_q;
  reg [SFH_NUM_SYMBOLS-1:0] todo_q;
  reg [NUM_GROUPS-1:0] group_any_q;
  reg next_valid_q;
  reg [GROUP_BITS-1:0] next_group_q;
  reg [GROUP_W-1:0] word_q;
  reg [GROUP_BITS-1:0] word_group_q;
  reg [SHARE_W-1:0] since_pick_q;

  reg [SFH_NUM_SYMBOLS-1:0] pending_next;
  reg [SFH_NUM_SYMBOLS-1:0] todo_next;
  reg [NUM_GROUPS-1:0] group_any_next;

  // lowest set bit of a group-sized vector
  function [GROUP_BITS-1:0] first_set;
    input [GROUP_W-1:0] bits;
    reg [GROUP_W-1:0] lowest;
    integer i;
    begin
      lowest    = bits & (~bits + 1'b1);
      first_set = {GROUP_BITS{1'b0}};
      for (i = 0; i < GROUP_W; i = i + 1) begin
        if (lowest[i]) begin
          first_set = first_set | i[GROUP_BITS-1:0];
        end
      end
    end
  endfunction

  // pick from the loaded group word, one bit per cycle
  wire word_any = |word_q;
  wire [GROUP_BITS-1:0] word_bit = first_set(word_q);
  wire share_due = (since_pick_q == SHARE_LAST);
  wire pick = walk_enable && word_any && (gate_idle || share_due);
  wire [GROUP_W-1:0] word_rest = pick ? (word_q & (word_q - 1'b1)) : word_q;

  // load the next group when the word runs out, and clear its todo bits
  wire load = next_valid_q && (word_rest == {GROUP_W{1'b0}});
  wire [GROUP_W-1:0] load_word = todo_q[next_group_q*GROUP_W+:GROUP_W];

  // round-robin group choice after the last chosen group, from registered summaries
  wire [NUM_GROUPS-1:0] held_mask =
      next_valid_q ? ({{(NUM_GROUPS - 1) {1'b0}}, 1'b1} << next_group_q) : {NUM_GROUPS{1'b0}};
  wire [NUM_GROUPS-1:0] eligible = group_any_q & ~held_mask;
  wire [NUM_GROUPS-1:0] above_mask = ~({NUM_GROUPS{1'b1}} >> ~next_group_q);
  wire [NUM_GROUPS-1:0] eligible_above = eligible & above_mask;
  wire [GROUP_BITS-1:0] first_above = first_set(eligible_above);
  wire [GROUP_BITS-1:0] first_any = first_set(eligible);
  wire [GROUP_BITS-1:0] choose_group = (|eligible_above) ? first_above : first_any;
  wire choose = (!next_valid_q || load) && (|eligible);

  // pending lookup one stage ahead of its use, with the set or clear of that cycle forwarded
  wire lookup_set = set_valid && (set_sym == lookup_sym);
  wire lookup_clear = clear_valid && (clear_sym == lookup_sym);
  wire lookup_next = lookup_set || (!lookup_clear && pending_q[lookup_sym]);

  // a set and a clear of one symbol in one cycle leave it pending
  always @(*) begin
    pending_next = pending_q;
    if (clear_valid) begin
      pending_next[clear_sym] = 1'b0;
    end
    if (set_valid) begin
      pending_next[set_sym] = 1'b1;
    end
  end

  integer g;
  always @(*) begin
    todo_next = todo_q;
    if (load) begin
      todo_next[next_group_q*GROUP_W+:GROUP_W] = {GROUP_W{1'b0}};
    end
    if (refresh) begin
      todo_next = todo_next | pending_q;
    end
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      group_any_next[g] = |todo_next[g*GROUP_W+:GROUP_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= {SFH_NUM_SYMBOLS{1'b0}};
      todo_q <= {SFH_NUM_SYMBOLS{1'b0}};
      group_any_q <= {NUM_GROUPS{1'b0}};
      next_valid_q <= 1'b0;
      next_group_q <= {GROUP_BITS{1'b0}};
      word_q <= {GROUP_W{1'b0}};
      word_group_q <= {GROUP_BITS{1'b0}};
      since_pick_q <= {SHARE_W{1'b0}};
      pick_valid_s1 <= 1'b0;
      pick_sym_s1 <= {SFH_SYM_W{1'b0}};
      lookup_pending_s1 <= 1'b0;
    end else begin
      pending_q <= pending_next;
      todo_q <= todo_next;
      group_any_q <= group_any_next;

      if (choose) begin
        next_valid_q <= 1'b1;
        next_group_q <= choose_group;
      end else if (load) begin
        next_valid_q <= 1'b0;
      end

      if (load) begin
        word_q <= load_word;
        word_group_q <= next_group_q;
      end else begin
        word_q <= word_rest;
      end

      if (pick) begin
        since_pick_q <= {SHARE_W{1'b0}};
      end else if (!share_due) begin
        since_pick_q <= since_pick_q + 1'b1;
      end

      pick_valid_s1 <= pick;
      if (pick) begin
        pick_sym_s1 <= {word_group_q, word_bit};
      end

      lookup_pending_s1 <= lookup_next;
    end
  end

endmodule

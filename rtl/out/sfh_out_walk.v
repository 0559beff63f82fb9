module sfh_out_walk (
    clk,
    rst_n,
    set_valid,
    set_sym,
    clear_valid,
    clear_sym,
    retry_valid,
    retry_sym,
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
  input wire retry_valid;
  input wire [SFH_SYM_W-1:0] retry_sym;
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
  reg word_fresh_q;
  reg [SHARE_W-1:0] since_pick_q;
  reg set_valid_q;
  reg [SFH_SYM_W-1:0] set_sym_q;
  reg clear_valid_q;
  reg [SFH_SYM_W-1:0] clear_sym_q;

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

  function [NUM_GROUPS-1:0] group_bit;
    input [GROUP_BITS-1:0] group;
    begin
      group_bit = {{(NUM_GROUPS - 1) {1'b0}}, 1'b1} << group;
    end
  endfunction

  function [GROUP_W-1:0] bit_hot;
    input [GROUP_BITS-1:0] index;
    begin
      bit_hot = {{(GROUP_W - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  // pick from the loaded word, one bit per cycle
  wire word_any = |word_q;
  wire [GROUP_BITS-1:0] word_bit = first_set(word_q);
  wire [GROUP_W-1:0] word_after = word_q & (word_q - 1'b1);
  wire word_last = (word_after == {GROUP_W{1'b0}});
  wire share_due = (since_pick_q == SHARE_LAST);
  wire pick = walk_enable && word_any && (gate_idle || share_due);
  wire word_done = !word_any || (word_last && pick);

  // Symbols are decoded into a group and a bit within it, and every 4,096-bit vector is built group
  // by group with constant indices. With the vectors indexed by symbol number, the flow's ABC step
  // did not finish this module in over ten minutes.
  wire [GROUP_BITS-1:0] set_group = set_sym_q[SFH_SYM_W-1:GROUP_BITS];
  wire [GROUP_BITS-1:0] clear_group = clear_sym_q[SFH_SYM_W-1:GROUP_BITS];
  wire [GROUP_BITS-1:0] retry_group = retry_sym[SFH_SYM_W-1:GROUP_BITS];
  wire [GROUP_BITS-1:0] lookup_group = lookup_sym[SFH_SYM_W-1:GROUP_BITS];
  wire [NUM_GROUPS-1:0] set_group_hot = {NUM_GROUPS{set_valid_q}} & group_bit(set_group);
  wire [NUM_GROUPS-1:0] clear_group_hot = {NUM_GROUPS{clear_valid_q}} & group_bit(clear_group);
  wire [NUM_GROUPS-1:0] retry_group_hot = {NUM_GROUPS{retry_valid}} & group_bit(retry_group);
  wire [NUM_GROUPS-1:0] fresh_group_hot = {NUM_GROUPS{word_fresh_q}} & group_bit(word_group_q);
  wire [GROUP_W-1:0] set_bit_hot = bit_hot(set_sym_q[GROUP_BITS-1:0]);
  wire [GROUP_W-1:0] clear_bit_hot = bit_hot(clear_sym_q[GROUP_BITS-1:0]);
  wire [GROUP_W-1:0] retry_bit_hot = bit_hot(retry_sym[GROUP_BITS-1:0]);
  wire [NUM_GROUPS-1:0] next_group_hot = group_bit(next_group_q);
  wire [NUM_GROUPS-1:0] lookup_group_hot = group_bit(lookup_group);
  wire [GROUP_W-1:0] lookup_bit_hot = bit_hot(lookup_sym[GROUP_BITS-1:0]);

  // load the chosen group when the word runs out
  wire load = next_valid_q && word_done;
  reg [GROUP_W-1:0] load_word;
  reg [GROUP_W-1:0] lookup_word;

  // round-robin group choice after the last chosen group, from registered summaries; the group
  // loaded in the previous cycle still shows its bits until its clear lands
  wire [NUM_GROUPS-1:0] held_mask = next_valid_q ? next_group_hot : {NUM_GROUPS{1'b0}};
  wire [NUM_GROUPS-1:0] eligible = group_any_q & ~held_mask & ~fresh_group_hot;
  wire [NUM_GROUPS-1:0] above_mask = ~({NUM_GROUPS{1'b1}} >> ~next_group_q);
  wire [NUM_GROUPS-1:0] eligible_above = eligible & above_mask;
  wire [GROUP_BITS-1:0] first_above = first_set(eligible_above);
  wire [GROUP_BITS-1:0] first_any = first_set(eligible);
  wire [GROUP_BITS-1:0] choose_group = (|eligible_above) ? first_above : first_any;
  wire choose = (!next_valid_q || load) && (|eligible);

  // Sets and clears land one cycle after they are made, and a set and a clear of one symbol in one
  // cycle leave it pending. The loaded bits leave the walk bits one cycle after the load, taken from
  // the word register. A retried symbol returns to the walk only while it is still pending.
  reg [GROUP_W-1:0] pending_group;
  reg [GROUP_W-1:0] todo_group;
  integer g;
  always @(*) begin
    load_word   = {GROUP_W{1'b0}};
    lookup_word = {GROUP_W{1'b0}};
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      pending_group = (pending_q[g*GROUP_W+:GROUP_W] &
          ~({GROUP_W{clear_group_hot[g]}} & clear_bit_hot)) |
          ({GROUP_W{set_group_hot[g]}} & set_bit_hot);
      todo_group = todo_q[g*GROUP_W+:GROUP_W] & ~({GROUP_W{fresh_group_hot[g]}} & word_q);
      todo_group = todo_group | ({GROUP_W{refresh}} & pending_group) |
          ({GROUP_W{retry_group_hot[g]}} & retry_bit_hot & pending_group);
      pending_next[g*GROUP_W+:GROUP_W] = pending_group;
      todo_next[g*GROUP_W+:GROUP_W] = todo_group;
      group_any_next[g] = |todo_group;
      load_word = load_word | ({GROUP_W{next_group_hot[g]}} & todo_q[g*GROUP_W+:GROUP_W]);
      lookup_word = lookup_word | ({GROUP_W{lookup_group_hot[g]}} & pending_q[g*GROUP_W+:GROUP_W]);
    end
  end

  // pending lookup one stage ahead of its use, with the sets and clears not yet landed forwarded
  wire lookup_set = set_valid && (set_sym == lookup_sym);
  wire lookup_clear = clear_valid && (clear_sym == lookup_sym);
  wire lookup_set_q = set_valid_q && (set_sym_q == lookup_sym);
  wire lookup_clear_q = clear_valid_q && (clear_sym_q == lookup_sym);
  wire lookup_stored = lookup_set_q || (!lookup_clear_q && (|(lookup_word & lookup_bit_hot)));
  wire lookup_next = lookup_set || (!lookup_clear && lookup_stored);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= {SFH_NUM_SYMBOLS{1'b0}};
      todo_q <= {SFH_NUM_SYMBOLS{1'b0}};
      group_any_q <= {NUM_GROUPS{1'b0}};
      next_valid_q <= 1'b0;
      next_group_q <= {GROUP_BITS{1'b0}};
      word_q <= {GROUP_W{1'b0}};
      word_group_q <= {GROUP_BITS{1'b0}};
      word_fresh_q <= 1'b0;
      since_pick_q <= {SHARE_W{1'b0}};
      set_valid_q <= 1'b0;
      set_sym_q <= {SFH_SYM_W{1'b0}};
      clear_valid_q <= 1'b0;
      clear_sym_q <= {SFH_SYM_W{1'b0}};
      pick_valid_s1 <= 1'b0;
      pick_sym_s1 <= {SFH_SYM_W{1'b0}};
      lookup_pending_s1 <= 1'b0;
    end else begin
      pending_q <= pending_next;
      todo_q <= todo_next;
      group_any_q <= group_any_next;
      set_valid_q <= set_valid;
      set_sym_q <= set_sym;
      clear_valid_q <= clear_valid;
      clear_sym_q <= clear_sym;

      if (choose) begin
        next_valid_q <= 1'b1;
        next_group_q <= choose_group;
      end else if (load) begin
        next_valid_q <= 1'b0;
      end

      word_fresh_q <= load;
      if (load) begin
        word_q <= load_word;
        word_group_q <= next_group_q;
      end else if (pick) begin
        word_q <= word_after;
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

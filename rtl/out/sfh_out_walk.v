module sfh_out_walk (
    clk,
    rst_n,
    set_valid,
    set_sym,
    clear_valid,
    clear_sym,
    refresh,
    pick_enable,
    pick_valid_s1,
    pick_sym_s1,
    lookup_sym,
    lookup_pending
);

  `include "sfh_params.vh"

  input wire clk;
  input wire rst_n;
  input wire set_valid;
  input wire [SFH_SYM_W-1:0] set_sym;
  input wire clear_valid;
  input wire [SFH_SYM_W-1:0] clear_sym;
  input wire refresh;
  input wire pick_enable;
  output reg pick_valid_s1;
  output reg [SFH_SYM_W-1:0] pick_sym_s1;
  input wire [SFH_SYM_W-1:0] lookup_sym;
  output wire lookup_pending;


  localparam integer GROUP_W = 64;
  localparam integer GROUP_BITS = 6;
  localparam integer NUM_GROUPS = SFH_NUM_SYMBOLS / GROUP_W;

  reg  [SFH_NUM_SYMBOLS-1:0] pending_q;
  reg  [SFH_NUM_SYMBOLS-1:0] todo_q;
  reg  [SFH_NUM_SYMBOLS-1:0] pending_next;
  reg  [SFH_NUM_SYMBOLS-1:0] todo_next;
  wire [     NUM_GROUPS-1:0] group_any;

  // isolate the lowest set bit, then encode it with or-trees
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

  // two-level priority pick over the todo bits
  genvar g;
  generate
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin : gen_group
      assign group_any[g] = |todo_q[g*GROUP_W+:GROUP_W];
    end
  endgenerate

  wire [GROUP_BITS-1:0] pick_group = first_set(group_any);
  wire [   GROUP_W-1:0] pick_word = todo_q[pick_group*GROUP_W+:GROUP_W];
  wire [ SFH_SYM_W-1:0] pick_sym = {pick_group, first_set(pick_word)};
  wire                  todo_any = |group_any;
  wire                  pick = pick_enable && todo_any;

  assign lookup_pending = pending_q[lookup_sym];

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

  always @(*) begin
    todo_next = todo_q;
    if (pick) begin
      todo_next[pick_sym] = 1'b0;
    end
    if (refresh) begin
      todo_next = todo_next | pending_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q     <= {SFH_NUM_SYMBOLS{1'b0}};
      todo_q        <= {SFH_NUM_SYMBOLS{1'b0}};
      pick_valid_s1 <= 1'b0;
      pick_sym_s1   <= {SFH_SYM_W{1'b0}};
    end else begin
      pending_q     <= pending_next;
      todo_q        <= todo_next;
      pick_valid_s1 <= pick;
      if (pick) begin
        pick_sym_s1 <= pick_sym;
      end
    end
  end

endmodule

module sfh_arb_map (
    clk,
    rst_n,
    change,
    change_set,
    change_first,
    change_len,
    search,
    search_from,
    search_set,
    search_dist
);

  `include "sfh_params.vh"

  input wire clk;
  input wire rst_n;

  input wire change;
  input wire change_set;
  input wire [SFH_MAP_INDEX_W-1:0] change_first;
  input wire [SFH_MAP_LEN_W-1:0] change_len;

  input wire search;
  input wire [SFH_MAP_INDEX_W-1:0] search_from;
  input wire search_set;
  output reg [SFH_MAP_LEN_W-1:0] search_dist;

  localparam integer WORDS = SFH_MAP_WORDS;
  localparam integer WORD_W = SFH_MAP_WORD_W;
  localparam integer WORD_IX_W = SFH_MAP_WORD_INDEX_W;
  localparam integer BIT_IX_W = SFH_MAP_BIT_INDEX_W;
  localparam [WORD_W-1:0] WORD_ONES = {WORD_W{1'b1}};
  localparam [SFH_MAP_LEN_W-1:0] MAP_ALL = {1'b1, {(SFH_MAP_LEN_W - 1) {1'b0}}};
  localparam [SFH_MAP_LEN_W-1:0] WORD_LEN = {
    {(SFH_MAP_LEN_W - BIT_IX_W - 1) {1'b0}}, 1'b1, {BIT_IX_W{1'b0}}
  };
  localparam [SFH_MAP_INDEX_W-1:0] MAP_ONE = 1;

  reg [SFH_MAP_ROWS-1:0] map_q;
  reg [WORDS-1:0] any_q;
  reg [WORDS-1:0] open_q;

  integer w;

  function automatic [BIT_IX_W-1:0] lowest_one;
    input [WORD_W-1:0] bits;
    integer b;
    begin
      lowest_one = {BIT_IX_W{1'b0}};
      for (b = WORD_W - 1; b >= 0; b = b - 1) begin
        if (bits[b]) begin
          lowest_one = b[BIT_IX_W-1:0];
        end
      end
    end
  endfunction

  // The change is applied one cycle after its cause, which takes the frame decision off the path
  // into the map. No search reads the map in that cycle, because every change also invalidates
  // the selection.
  reg change_q;
  reg change_set_q;
  reg [SFH_MAP_INDEX_W-1:0] change_first_q;
  reg [SFH_MAP_LEN_W-1:0] change_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_q <= 1'b0;
    end else begin
      change_q <= change;
    end
  end

  always @(posedge clk) begin
    change_set_q   <= change_set;
    change_first_q <= change_first;
    change_len_q   <= change_len;
  end

  // shared terms of the range being changed
  wire [SFH_MAP_INDEX_W-1:0] change_last =
      change_first_q + change_len_q[SFH_MAP_INDEX_W-1:0] - MAP_ONE;
  wire [WORD_IX_W-1:0] first_word = change_first_q[SFH_MAP_INDEX_W-1:BIT_IX_W];
  wire [WORD_IX_W-1:0] last_word = change_last[SFH_MAP_INDEX_W-1:BIT_IX_W];
  wire [WORD_W-1:0] edge_low = WORD_ONES << change_first_q[BIT_IX_W-1:0];
  wire [WORD_W-1:0] edge_high = WORD_ONES >> ({BIT_IX_W{1'b1}} - change_last[BIT_IX_W-1:0]);
  wire change_empty = change_len_q == {SFH_MAP_LEN_W{1'b0}};
  wire change_whole = change_len_q[SFH_MAP_LEN_W-1];
  wire same_word = first_word == last_word;

  // a range that starts and ends in one word but is longer than a word runs round the whole map
  wire around_same = same_word && (change_len_q > WORD_LEN);
  wire circular = (last_word < first_word) || around_same;
  wire within_word = same_word && !around_same;
  wire change_on = change_q && !change_empty;
  wire [WORD_W-1:0] edge_first = within_word ? (edge_low & edge_high) : edge_low;
  wire [WORD_W-1:0] edge_last = within_word ? {WORD_W{1'b0}} : edge_high;

  // range term of every word, from its own compares and the shared edge masks
  reg [SFH_MAP_ROWS-1:0] map_d;
  reg [WORDS-1:0] any_d;
  reg [WORDS-1:0] open_d;
  reg [WORD_W-1:0] term;
  reg is_first;
  reg is_last;
  reg full;

  always @(*) begin
    for (w = 0; w < WORDS; w = w + 1) begin
      is_first = w[WORD_IX_W-1:0] == first_word;
      is_last = w[WORD_IX_W-1:0] == last_word;
      full = change_whole || (circular ?
          (w[WORD_IX_W-1:0] > first_word || w[WORD_IX_W-1:0] < last_word) :
          (w[WORD_IX_W-1:0] > first_word && w[WORD_IX_W-1:0] < last_word));
      term = {WORD_W{change_on}} & ({WORD_W{full}} | ({WORD_W{is_first}} & edge_first) |
          ({WORD_W{is_last}} & edge_last));
      map_d[w*WORD_W+:WORD_W] = (map_q[w*WORD_W+:WORD_W] & ~(term & {WORD_W{!change_set_q}})) |
          (term & {WORD_W{change_set_q}});
      any_d[w] = |map_d[w*WORD_W+:WORD_W];
      open_d[w] = ~&map_d[w*WORD_W+:WORD_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_q  <= {SFH_MAP_ROWS{1'b0}};
      any_q  <= {WORDS{1'b0}};
      open_q <= {WORDS{1'b1}};
    end else begin
      map_q  <= map_d;
      any_q  <= any_d;
      open_q <= open_d;
    end
  end

  // search, first stage: the start word above the start bit and the next word from the summary
  wire [WORD_IX_W-1:0] from_word = search_from[SFH_MAP_INDEX_W-1:BIT_IX_W];
  wire [BIT_IX_W-1:0] from_bit = search_from[BIT_IX_W-1:0];
  wire [WORD_W-1:0] from_word_bits = map_q[from_word*WORD_W+:WORD_W];
  wire [WORD_W-1:0] from_row = search_set ? from_word_bits : ~from_word_bits;
  wire [WORD_W-1:0] from_hits = from_row & (WORD_ONES << from_bit);
  wire [WORDS-1:0] summary = search_set ? any_q : open_q;
  wire [2*WORDS-1:0] turned = {summary, summary} >> from_word;

  reg [WORD_IX_W-1:0] step;
  reg step_found;

  always @(*) begin
    step = {WORD_IX_W{1'b0}};
    step_found = 1'b0;
    for (w = WORDS - 1; w >= 1; w = w - 1) begin
      if (turned[w]) begin
        step = w[WORD_IX_W-1:0];
        step_found = 1'b1;
      end
    end
  end

  reg s1_here;
  reg [BIT_IX_W-1:0] s1_here_bit;
  reg [BIT_IX_W-1:0] s1_from_bit;
  reg [WORD_IX_W-1:0] s1_step;
  reg s1_step_found;
  reg [WORD_IX_W-1:0] s1_word;
  reg s1_set;

  always @(posedge clk) begin
    if (search) begin
      s1_here <= |from_hits;
      s1_here_bit <= lowest_one(from_hits);
      s1_from_bit <= from_bit;
      s1_step <= step;
      s1_step_found <= step_found;
      s1_word <= from_word + step;
      s1_set <= search_set;
    end
  end

  // second stage, the lowest match in the word found
  wire [WORD_W-1:0] found_word_bits = map_q[s1_word*WORD_W+:WORD_W];
  wire [WORD_W-1:0] found_row = s1_set ? found_word_bits : ~found_word_bits;
  wire [BIT_IX_W-1:0] found_bit = lowest_one(found_row);

  always @(*) begin
    if (s1_here) begin
      search_dist = {{(SFH_MAP_LEN_W - BIT_IX_W) {1'b0}}, s1_here_bit - s1_from_bit};
    end else if (s1_step_found) begin
      search_dist = {1'b0, s1_step, found_bit} -
          {{(SFH_MAP_LEN_W - BIT_IX_W) {1'b0}}, s1_from_bit};
    end else begin
      search_dist = MAP_ALL;
    end
  end

endmodule

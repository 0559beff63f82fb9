module sfh_sym_chk (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    loc_wr_valid,
    loc_wr_done,
    sweep_active,
    lookup,
    host_read,
    host_write,
    stash_write,
    stash_hit_vec,
    lookup_s1,
    way_hit0,
    way_hit1,
    stash_hit_s1,
    stash_sym_s1,
    row0,
    row1,
    found_sym,
    fifo_push,
    fifo_pop,
    fifo_full,
    fifo_empty
);

  `include "sfh_params.vh"

  input logic clk;
  input logic rst_n;
  input logic in_valid;
  input logic in_ready;
  input logic [SFH_ITEM_W-1:0] in_data;
  input logic out_valid;
  input logic out_ready;
  input logic [SFH_ITEM_W-1:0] out_data;
  input logic loc_wr_valid;
  input logic loc_wr_done;
  input logic sweep_active;
  input logic lookup;
  input logic host_read;
  input logic host_write;
  input logic stash_write;
  input logic [SFH_LOC_STASH-1:0] stash_hit_vec;
  input logic lookup_s1;
  input logic [SFH_LOC_WAYS-1:0] way_hit0;
  input logic [SFH_LOC_WAYS-1:0] way_hit1;
  input logic stash_hit_s1;
  input logic [SFH_SYM_W-1:0] stash_sym_s1;
  input logic [SFH_LOC_ROW_W-1:0] row0;
  input logic [SFH_LOC_ROW_W-1:0] row1;
  input logic [SFH_SYM_W-1:0] found_sym;
  input logic fifo_push;
  input logic fifo_pop;
  input logic fifo_full;
  input logic fifo_empty;

  // handshakes
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  a_no_input_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_active |-> !in_ready);

  // bank ports
  a_bank_read_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(lookup && host_read));

  a_bank_write_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(lookup && host_write));

  a_host_not_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_active |-> !host_read && !host_write && !stash_write);

  // host writes
  a_done_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) loc_wr_done |-> loc_wr_valid);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) loc_wr_done |=> !loc_wr_done);

  // output fifo
  a_fifo_push :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full);

  a_fifo_pop :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> !fifo_empty);

  // a locator found in two places must give one symbol, or software broke the placement rule
  logic [SFH_LOC_WAYS-1:0] way_agree0;
  logic [SFH_LOC_WAYS-1:0] way_agree1;

  always_comb begin
    for (int w = 0; w < SFH_LOC_WAYS; w++) begin
      way_agree0[w] = !way_hit0[w] || (row0[w*SFH_LOC_ENTRY_W+:SFH_SYM_W] == found_sym);
      way_agree1[w] = !way_hit1[w] || (row1[w*SFH_LOC_ENTRY_W+:SFH_SYM_W] == found_sym);
    end
  end

  a_stash_single :
  assert property (@(posedge clk) disable iff (!rst_n) lookup |-> $onehot0(stash_hit_vec));

  a_places_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_s1 |-> (&way_agree0) && (&way_agree1) &&
      (!stash_hit_s1 || (stash_sym_s1 == found_sym)));

  a_ways_single :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_s1 |-> $onehot0(
      way_hit0
  ) && $onehot0(
      way_hit1
  ));

endmodule

`timescale 1ns / 1ps

module tb_sfh_msx;

  `include "sfh_params.vh"

  localparam integer BODY_BYTES = 10;
  localparam integer MSG_BYTES = BODY_BYTES + 2;
  localparam integer WORD_BYTES = SFH_WORD_W / 8;
  localparam integer CYCLE_LIMIT = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic frm_valid = 1'b0;
  logic frm_ready;
  logic frm_marker = 1'b0;
  logic frm_first = 1'b0;
  logic frm_last = 1'b0;
  logic [SFH_WORD_W-1:0] frm_data = '0;
  logic [SFH_WORD_BYTES_W-1:0] frm_bytes = '0;
  logic [SFH_LINE_W-1:0] frm_line = '0;
  logic [SFH_SEQ_W-1:0] frm_first_seq = '0;
  logic [SFH_COUNT_W-1:0] frm_count = '0;
  logic [SFH_KEEP_W-1:0] frm_keep = '0;
  logic out_valid;
  logic out_ready = 1'b1;
  logic [SFH_ITEM_W-1:0] out_data;
  logic [SFH_NUM_LINES*SFH_LINE_CNT-1:0] line_evt;

  always #1 clk = !clk;

  // an empty type table makes every kept message a NOOP item that still carries its sequence number
  sfh_msx u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .frm_valid     (frm_valid),
      .frm_ready     (frm_ready),
      .frm_marker    (frm_marker),
      .frm_first     (frm_first),
      .frm_last      (frm_last),
      .frm_data      (frm_data),
      .frm_bytes     (frm_bytes),
      .frm_line      (frm_line),
      .frm_first_seq (frm_first_seq),
      .frm_count     (frm_count),
      .frm_keep      (frm_keep),
      .cfg_type_ctrl ('0),
      .cfg_type_cond ('0),
      .cfg_type_field('0),
      .cfg_type_off  ('0),
      .cfg_ts_shift  ('0),
      .out_valid     (out_valid),
      .out_ready     (out_ready),
      .out_data      (out_data),
      .line_evt      (line_evt)
  );

  int unsigned errors = 0;
  int unsigned cut_closes = 0;
  longint unsigned cycle = 0;
  string test_name = "cut_short";
  int seed = 1;
  bit debug = 1'b0;

  // expected items: a marker kind and its FRAME_END good bit, or a message sequence number
  typedef struct {
    bit marker;
    bit good;
    longint unsigned seq;
  } item_t;

  item_t expect_q[$];

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR %s: %s", test_name, msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && u_dut.u_walk.cut_close) cut_closes++;
    if (debug && frm_valid && frm_ready)
      $display(
          "%0d beat marker %0b first %0b last %0b bytes %0d",
          cycle,
          frm_marker,
          frm_first,
          frm_last,
          frm_bytes
      );
    if (rst_n && out_valid && out_ready) begin
      item_t seen;
      item_t want;
      seen.marker = out_data[SFH_ITEM_KIND_BIT];
      seen.good = out_data[SFH_ITEM_MARKER_LSB+SFH_MK_GOOD_BIT];
      seen.seq = out_data[SFH_ITEM_SEQ_LSB+:SFH_SEQ_W];
      if (debug) $display("%0d item marker %0b seq %0d", cycle, seen.marker, seen.seq);
      if (expect_q.size() == 0) begin
        fail($sformatf("unexpected item, marker %0b, seq %0d", seen.marker, seen.seq));
      end else begin
        want = expect_q.pop_front();
        if (seen.marker != want.marker)
          fail($sformatf(
               "item marker %0b, expected %0b (seq %0d)", seen.marker, want.marker, want.seq));
        else if (want.marker && seen.good != want.good)
          fail($sformatf("FRAME_END good bit %0b, expected %0b", seen.good, want.good));
        else if (!want.marker && seen.seq != want.seq)
          fail($sformatf("message seq %0d, expected %0d", seen.seq, want.seq));
      end
    end
  end

  function automatic logic [SFH_KEEP_W-1:0] keep_all(input int unsigned count,
                                                     input logic [SFH_CLASS_W-1:0] cls);
    logic [SFH_KEEP_W-1:0] keep = '0;
    int unsigned base = (SFH_KEEP_INTERVALS - 1) * SFH_KEEP_IV_W;
    keep[base+SFH_KIV_LO_LSB+:SFH_MSG_INDEX_W] = '0;
    keep[base+SFH_KIV_HI_LSB+:SFH_MSG_INDEX_W] = SFH_MSG_INDEX_W'(count);
    keep[base+SFH_KIV_CLASS_LSB+:SFH_CLASS_W]  = cls;
    return keep;
  endfunction

  // driven at the falling edge, and frm_ready depends on registers only
  task automatic beat(input bit marker, input bit first, input bit last,
                      input logic [SFH_WORD_W-1:0] data, input int unsigned bytes);
    @(negedge clk);
    frm_valid  = 1'b1;
    frm_marker = marker;
    frm_first  = first;
    frm_last   = last;
    frm_data   = data;
    frm_bytes  = SFH_WORD_BYTES_W'(bytes);
    while (!frm_ready) @(negedge clk);
    @(posedge clk);
    frm_valid <= 1'b0;
  endtask

  function automatic logic [SFH_MARKER_W-1:0] frame_end(input bit good, input bit cut,
                                                        input longint unsigned next_seq);
    logic [SFH_MARKER_W-1:0] mk = '0;
    mk[SFH_MK_KIND_LSB+:SFH_MK_KIND_W] = SFH_MK_FRAME_END;
    mk[SFH_MK_GOOD_BIT] = good;
    mk[SFH_MK_CUT_BIT] = cut;
    mk[SFH_MK_SEQ_LSB+:SFH_SEQ_W] = next_seq;
    return mk;
  endfunction

  // A frame of equal messages. Only its first sent_bytes are sent, and a frame cut short
  // has no word flagged last, as a bad cut-through frame that stopped early.
  task automatic send_frame(input longint unsigned first_seq, input int unsigned count,
                            input int unsigned sent_bytes, input bit good);
    byte unsigned area[$];
    int unsigned total;
    int unsigned sent;
    int unsigned words;
    bit cut_short;
    item_t want;

    total = count * MSG_BYTES;
    sent = sent_bytes < total ? sent_bytes : total;
    words = (sent + WORD_BYTES - 1) / WORD_BYTES;
    cut_short = sent < total;
    if (debug)
      $display(
          "frame %0d: %0d messages, %0d of %0d bytes in %0d words",
          first_seq,
          count,
          sent,
          total,
          words
      );
    for (int m = 0; m < count; m++) begin
      area.push_back(8'(BODY_BYTES >> 8));
      area.push_back(8'(BODY_BYTES));
      for (int b = 0; b < BODY_BYTES; b++) area.push_back(8'($urandom));
    end

    // every message wholly inside the words sent is issued, the cut one is dropped
    for (int m = 0; m < count; m++) begin
      if ((m + 1) * MSG_BYTES > sent) continue;
      want.marker = 1'b0;
      want.good = 1'b0;
      want.seq = first_seq + m;
      expect_q.push_back(want);
    end
    want.marker = 1'b1;
    want.good = good;
    want.seq = 0;
    expect_q.push_back(want);

    frm_line = '0;
    frm_first_seq = first_seq;
    frm_count = SFH_COUNT_W'(count);
    frm_keep = keep_all(count, SFH_CLASS_PROV);
    for (int w = 0; w < words; w++) begin
      logic [SFH_WORD_W-1:0] data = '0;
      int unsigned bytes = 0;
      for (int b = 0; b < WORD_BYTES && w * WORD_BYTES + b < sent; b++) begin
        data[8*b+:8] = area[w*WORD_BYTES+b];
        bytes++;
      end
      beat(1'b0, w == 0, !cut_short && w == words - 1, data, bytes);
    end
    beat(1'b1, 1'b0, 1'b0, frame_end(good, 1'b1, first_seq + count), 0);
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    debug = $test$plusargs("debug");
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // cut inside a message, inside a length prefix, and at a message boundary, each followed
    // by a whole frame whose messages must not be read as the rest of the cut one
    send_frame(100, 4, 16, 1'b0);
    send_frame(104, 3, 3 * MSG_BYTES, 1'b1);
    send_frame(200, 6, 2 * MSG_BYTES + 1, 1'b0);
    send_frame(206, 2, 2 * MSG_BYTES, 1'b1);
    send_frame(300, 5, 2 * WORD_BYTES, 1'b0);
    send_frame(305, 4, 4 * MSG_BYTES, 1'b1);
    send_frame(400, 8, 3 * MSG_BYTES, 1'b0);
    send_frame(408, 1, MSG_BYTES, 1'b1);

    while (expect_q.size() != 0 && cycle < CYCLE_LIMIT) @(posedge clk);
    repeat (20) @(posedge clk);
    if (expect_q.size() != 0) fail($sformatf("%0d items never came out", expect_q.size()));
    if (cut_closes != 4)
      fail($sformatf("%0d frames closed by their FRAME_END, 4 sent cut short", cut_closes));
    if (errors == 0)
      $display(
          "PASS unit_msx_%s: seed %0d, %0d frames closed at FRAME_END", test_name, seed, cut_closes
      );
    else $display("FAIL unit_msx_%s: seed %0d, %0d errors", test_name, seed, errors);
    $finish;
  end

endmodule

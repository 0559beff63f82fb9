`timescale 1ps / 1ps

module sfh_tb;
  import sfh_dpi_pkg::*;
  import sfh_tb_pkg::*;
  `include "sfh_params.vh"
  `include "sfh_regs.vh"

  localparam int unsigned HALF_PERIOD = 1280;
  localparam longint unsigned LATENCY_LIMIT = 48;
  localparam real REPLAY_RATE_LIMIT = 0.6;
  localparam longint signed RESUME_LIMIT = 16;
  localparam int unsigned SWEEP_CYCLES = 4096;

  // venue plans and corruption kinds of sfh_venue.h
  localparam int PLAN_DROP = 4;
  localparam int PLAN_CORRUPT_A = 5;
  localparam int CORRUPT_FCS = 0;
  localparam int CORRUPT_MSGLEN = 6;
  localparam int CORRUPT_COUNT = 7;
  localparam int CORRUPT_SEQ = 16;
  localparam int PLAN_A_ONLY = 2;
  localparam int PLAN_B_ONLY = 3;
  localparam longint unsigned SESSION_Y = 64'h0000_3030_3030_3032;
  localparam int unsigned SUPPRESSION_SLACK = 32;
  localparam int unsigned BWAIT_SLACK = 64;
`ifdef SFH_NO_SPEC
  localparam string BUILD_NAME = "no_spec";
`elsif SFH_NO_LINEB
  localparam string BUILD_NAME = "no_lineb";
`else
  localparam string BUILD_NAME = "default";
`endif

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #(HALF_PERIOD) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // dut ports
  logic [63:0] s_a_tdata = '0;
  logic [7:0] s_a_tkeep = '0;
  logic s_a_tvalid = 1'b0;
  logic s_a_tlast = 1'b0;
  logic s_a_tuser = 1'b0;
  logic [63:0] s_b_tdata = '0;
  logic [7:0] s_b_tkeep = '0;
  logic s_b_tvalid = 1'b0;
  logic s_b_tlast = 1'b0;
  logic s_b_tuser = 1'b0;
  logic [63:0] s_r_tdata = '0;
  logic [7:0] s_r_tkeep = '0;
  logic s_r_tvalid = 1'b0;
  logic s_r_tready;
  logic s_r_tlast = 1'b0;
  logic [1:0] s_r_tuser = '0;
  logic [159:0] m_gap_tdata;
  logic m_gap_tvalid;
  logic m_gap_tready = 1'b0;
  logic [127:0] m_rec_tdata;
  logic m_rec_tvalid;
  logic m_rec_tready = 1'b0;
  logic [63:0] m_hdg_tdata;
  logic m_hdg_tvalid;
  logic irq;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  sfh_top u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_a_tdata   (s_a_tdata),
      .s_a_tkeep   (s_a_tkeep),
      .s_a_tvalid  (s_a_tvalid),
      .s_a_tlast   (s_a_tlast),
      .s_a_tuser   (s_a_tuser),
`ifndef SFH_NO_LINEB
      .s_b_tdata   (s_b_tdata),
      .s_b_tkeep   (s_b_tkeep),
      .s_b_tvalid  (s_b_tvalid),
      .s_b_tlast   (s_b_tlast),
      .s_b_tuser   (s_b_tuser),
`endif
      .s_r_tdata   (s_r_tdata),
      .s_r_tkeep   (s_r_tkeep),
      .s_r_tvalid  (s_r_tvalid),
      .s_r_tready  (s_r_tready),
      .s_r_tlast   (s_r_tlast),
      .s_r_tuser   (s_r_tuser),
      .m_gap_tdata (m_gap_tdata),
      .m_gap_tvalid(m_gap_tvalid),
      .m_gap_tready(m_gap_tready),
      .m_rec_tdata (m_rec_tdata),
      .m_rec_tvalid(m_rec_tvalid),
      .m_rec_tready(m_rec_tready),
      .m_hdg_tdata (m_hdg_tdata),
      .m_hdg_tvalid(m_hdg_tvalid),
      .irq         (irq),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr)
  );

  logic monitors_on = 1'b0;

  sfh_tb_scoreboard u_sb (
      .clk       (clk),
      .cycle     (cycle),
      .active    (monitors_on),
      .rec_tdata (m_rec_tdata),
      .rec_tvalid(m_rec_tvalid),
      .rec_tready(m_rec_tready),
      .hdg_tdata (m_hdg_tdata),
      .hdg_tvalid(m_hdg_tvalid),
      .gap_tdata (m_gap_tdata),
      .gap_tvalid(m_gap_tvalid),
      .gap_tready(m_gap_tready)
  );

  sfh_tb_agent u_agent (
      .clk       (clk),
      .cycle     (cycle),
      .active    (monitors_on),
      .gap_tdata (m_gap_tdata),
      .gap_tvalid(m_gap_tvalid),
      .gap_tready(m_gap_tready),
      .rec_tdata (m_rec_tdata),
      .rec_tvalid(m_rec_tvalid),
      .rec_tready(m_rec_tready)
  );

  // run control
  string test_name;
  int unsigned seed;
  longint unsigned max_cycles;
  int unsigned errors;
  string first_error;
  longint unsigned first_error_cycle;
  bit finished;

  function automatic void fail(input string msg);
    errors++;
    if (errors == 1) begin
      first_error = msg;
      first_error_cycle = cycle;
    end
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  task automatic finish_test();
    string reason = "";
    longint unsigned at = ~64'd0;
    if (finished) return;
    finished = 1'b1;

    // earliest failure first
    if (errors != 0 && first_error_cycle < at) begin
      reason = first_error;
      at = first_error_cycle;
    end
    if (u_sb.errors != 0 && u_sb.first_error_cycle < at) begin
      reason = u_sb.first_error;
      at = u_sb.first_error_cycle;
    end
    if (u_agent.errors != 0 && u_agent.first_error_cycle < at) reason = u_agent.first_error;
    write_committed(1'b0);
    if (errors + u_sb.errors + u_agent.errors == 0) $display("PASS %s", test_name);
    else
      $display(
          "FAIL %s: %s (%0d errors)", test_name, reason, errors + u_sb.errors + u_agent.errors
      );
    $finish;
  endtask

  bit apb_trace;
  always @(posedge clk)
    if (apb_trace && psel)
      $display(
          "[%0d] apb sel %b en %b wr %b addr %h ready %b",
          cycle,
          psel,
          penable,
          pwrite,
          paddr,
          pready
      );

  always @(posedge clk)
    if (cycle >= max_cycles && !finished) begin
      fail($sformatf("watchdog at cycle %0d", cycle));
      finish_test();
    end

  // line drivers
  bit lines_on = 1'b0;
  bit r_on = 1'b0;
  bit poke_ports = 1'b0;
  bit r_junk = 1'b0;
  bit r_counters_known = 1'b1;
  longint unsigned traffic_start = 0;
  int unsigned r_idle_ppm = 0;
  int unsigned rec_ready_ppm = 1000000;
  int unsigned gap_ready_ppm = 1000000;
  bit frame_open[3];
  longint unsigned frame_first_beat[3];
  longint unsigned r_last_cycle = 0;
  byte unsigned frame_bytes[3][$];
  int unsigned a_frames_started = 0;

  // locator swap on one line A frame, with a bad fcs
  int unsigned corrupt_a_frame = 0;
  int unsigned corrupt_symbol = 0;
  bit corrupting = 1'b0;
  int unsigned corrupt_byte = 0;
  int unsigned corrupt_body = 0;
  int unsigned corrupt_loc_lo = 0;
  int unsigned corrupt_loc_len = 0;
  bit corrupt_loc_le = 1'b0;
  int unsigned corrupt_done = 0;

  function automatic void corrupt_beat(inout longint unsigned tdata, input byte unsigned tkeep);
    for (int i = 0; i < 8; i++) begin
      int unsigned pos = corrupt_byte + i;
      logic [7:0] b = tdata[8*i+:8];
      if (!tkeep[i]) continue;
      if (pos == 13)
        corrupt_body = (tdata[8*(i-1)+:8] == 8'h81 && b == 8'h00 ? 18 : 14) + 28 + sfh_dpi_cfg_read(
            SFH_REG_HDR_LEN
        ) + 2;
      if (corrupt_body != 0 && pos == corrupt_body + sfh_dpi_cfg_read(SFH_REG_TYPE_OFF)) begin
        for (int t = 0; t < SFH_NUM_TYPES; t++) begin
          logic [31:0] type_ctrl = sfh_dpi_cfg_read(SFH_REG_TYPE_BASE + 16'(64 * t));
          logic [31:0] field = sfh_dpi_cfg_read(SFH_REG_TYPE_BASE + 16'(64 * t + 8));
          if (type_ctrl[31] && type_ctrl[7:0] == b && field[9]) begin
            corrupt_loc_lo  = corrupt_body + field[8:3];
            corrupt_loc_len = field[2:0] + 1;
            corrupt_loc_le  = type_ctrl[11];
            break;
          end
        end
      end
      if (corrupt_loc_len != 0 && pos >= corrupt_loc_lo && pos < corrupt_loc_lo + corrupt_loc_len) begin
        logic [63:0] key = 64'(sfh_dpi_venue_locator(int'(corrupt_symbol)));
        int unsigned k = corrupt_loc_le ? pos - corrupt_loc_lo : corrupt_loc_lo + corrupt_loc_len - 1 - pos;
        tdata[8*i+:8] = key[8*k+:8];
      end
    end
    corrupt_byte += 8;
  endfunction

  function automatic void capture(input int line, input longint unsigned tdata,
                                  input byte unsigned tkeep);
    for (int i = 0; i < 8; i++) if (tkeep[i]) frame_bytes[line].push_back(tdata[8*i+:8]);
  endfunction

  // sequence number and count of a frame as its header says, zero when the headers are cut short
  function automatic void parse_header(input int line, output longint unsigned first,
                                       output longint unsigned count);
    int unsigned ip = 14, payload;
    first = 0;
    count = 0;
    if (frame_bytes[line].size() > 14 && frame_bytes[line][12] == 8'h81 && frame_bytes[line][13] == 8'h00)
      ip = 18;
    payload = ip + 28;
    if (frame_bytes[line].size() < payload + sfh_dpi_cfg_read(SFH_REG_HDR_LEN)) return;
    for (int i = 0; i < 8; i++)
    first = first << 8 | frame_bytes[line][payload+sfh_dpi_cfg_read(SFH_REG_SEQ_OFF)+i];
    for (int i = 0; i < 2; i++)
    count = count << 8 | frame_bytes[line][payload+sfh_dpi_cfg_read(SFH_REG_COUNT_OFF)+i];
  endfunction

  task automatic frame_end(input int line, input int verdict, input longint unsigned first_beat,
                           input longint unsigned last_beat);
    longint unsigned first, count;
    parse_header(line, first, count);
    frame_bytes[line].delete();
    u_sb.frame_seen(line, verdict, first_beat, last_beat, first, count);
  endtask

  task automatic drive_line(input int line);
    longint unsigned tdata = 0;
    byte unsigned tkeep = 0;
    bit tvalid = 1'b0, tlast = 1'b0, tuser = 1'b0;
    int verdict;
    if (lines_on && cycle >= traffic_start)
      sfh_dpi_venue_line_beat(line, cycle - traffic_start, tdata, tkeep, tvalid, tlast, tuser);
    if (poke_ports) begin
      tdata  = 64'h0123_4567_89AB_CDEF;
      tkeep  = 8'hFF;
      tvalid = 1'b1;
      tlast  = 1'b1;
    end
`ifdef SFH_NO_LINEB
    if (tvalid && line == 1 && !poke_ports) fail("the test drives line B in a build without it");
`endif
    if (tvalid && line == 0) begin
      if (!frame_open[0]) begin
        a_frames_started++;
        if (corrupt_a_frame != 0 && a_frames_started == corrupt_a_frame) begin
          corrupting = 1'b1;
          corrupt_byte = 0;
          corrupt_body = 0;
          corrupt_loc_len = 0;
        end
      end
      if (corrupting) begin
        corrupt_beat(tdata, tkeep);
        if (tlast) begin
          tuser = 1'b1;
          corrupting = 1'b0;
          corrupt_done++;
        end
      end
    end
    if (line == 0) begin
      s_a_tvalid <= tvalid;
      s_a_tdata  <= tdata;
      s_a_tkeep  <= tkeep;
      s_a_tlast  <= tlast;
      s_a_tuser  <= tuser;
    end else begin
      s_b_tvalid <= tvalid;
      s_b_tdata  <= tdata;
      s_b_tkeep  <= tkeep;
      s_b_tlast  <= tlast;
      s_b_tuser  <= tuser;
    end
    if (tvalid && !poke_ports) begin
      if (!frame_open[line]) begin
        frame_open[line] = 1'b1;
        frame_first_beat[line] = cycle + 1;
      end
      capture(line, tdata, tkeep);
      verdict = sfh_dpi_frame_beat(line, tdata, tkeep, tlast, {1'b0, tuser}, 1'b1);
      if (tlast) begin
        frame_open[line] = 1'b0;
        frame_end(line, verdict, frame_first_beat[line], cycle + 1);
      end
    end
  endtask

  task automatic drive_recovery();
    longint unsigned tdata;
    byte unsigned tkeep;
    bit tlast;
    bit [1:0] tuser;
    int verdict;
    bit accepted = s_r_tvalid && s_r_tready;
    if (r_junk) begin
      if (accepted) begin
        if (poke_ports) fail("recovery beat accepted during the sweep");
        r_junk = 1'b0;
        s_r_tvalid <= 1'b0;
        return;
      end
      if (!s_r_tvalid) begin
        s_r_tvalid <= 1'b1;
        s_r_tlast  <= 1'b1;
        s_r_tkeep  <= 8'hFF;
        s_r_tdata  <= 64'hFEDC_BA98_7654_3210;
        s_r_tuser  <= 2'b00;
      end
      return;
    end
    if (accepted) begin
      if (!frame_open[2]) begin
        frame_open[2] = 1'b1;
        frame_first_beat[2] = cycle;
      end
      capture(2, s_r_tdata, s_r_tkeep);
      verdict = sfh_dpi_frame_beat(2, s_r_tdata, s_r_tkeep, s_r_tlast, s_r_tuser, 1'b1);
      if (s_r_tlast) begin
        frame_open[2] = 1'b0;
        frame_end(2, verdict, frame_first_beat[2], cycle);
        r_last_cycle = cycle;
      end
      sfh_dpi_venue_r_next(cycle);
    end
    if (!s_r_tvalid || accepted) begin
      if (r_on && $urandom_range(
              999999
          ) >= r_idle_ppm && sfh_dpi_venue_r_peek(
              tdata, tkeep, tlast, tuser
          ) != 0) begin
        s_r_tvalid <= 1'b1;
        s_r_tdata  <= tdata;
        s_r_tkeep  <= tkeep;
        s_r_tlast  <= tlast;
        s_r_tuser  <= tuser;
      end else s_r_tvalid <= 1'b0;
    end
  endtask

  always @(posedge clk) begin
    drive_line(0);
    drive_line(1);
    drive_recovery();
    m_rec_tready <= $urandom_range(999999) < rec_ready_ppm;
    m_gap_tready <= $urandom_range(999999) < gap_ready_ppm;
  end

  // apb master
  // driven between edges with blocking assignments and sampled at the rising edge
  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int unsigned waits = 0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      @(posedge clk);
      if (pready === 1'b1) break;
      if (++waits > 64) begin
        fail($sformatf("apb access to %h waits more than 64 cycles", addr));
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb_access(1'b1, addr, data, 4'hF, rdata, err);
    if (err) fail($sformatf("apb write %h to %h completed with pslverr", data, addr));
    sfh_dpi_apb_write(addr, data);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    apb_access(1'b0, addr, 32'h0, 4'h0, data, err);
    if (err) fail($sformatf("apb read of %h completed with pslverr", addr));
  endtask

  task automatic apb_expect_error(input bit write, input logic [15:0] addr, input logic [3:0] strb);
    logic [31:0] rdata;
    bit err;
    apb_access(write, addr, 32'h0, strb, rdata, err);
    if (!err)
      fail($sformatf(
           "apb %s of %h with strobes %b completed without pslverr",
           write ? "write" : "read",
           addr,
           strb
           ));
  endtask

  // reset, sweep and configuration
  task automatic assert_reset();
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    monitors_on = 1'b0;
    lines_on = 1'b0;
    r_on = 1'b0;
  endtask

  task automatic release_reset();
    @(posedge clk);
    #(HALF_PERIOD / 3);
    rst_n = 1'b1;
    sfh_dpi_model_reset();
    u_sb.clear();
    u_agent.clear();
    foreach (frame_open[l]) begin
      frame_open[l] = 1'b0;
      frame_bytes[l].delete();
    end
    a_frames_started = 0;
    corrupting = 1'b0;
    corrupt_done = 0;
    monitors_on = 1'b1;
  endtask

  task automatic wait_sweep();
    logic [31:0] status;
    longint unsigned limit = cycle + SWEEP_CYCLES + 256;
    do begin
      repeat (64) @(posedge clk);
      apb_read(SFH_REG_STATUS, status);
    end while (!status[SFH_STATUS_SWEEP_DONE] && cycle < limit);
    if (!status[SFH_STATUS_SWEEP_DONE]) fail("sweep not done within 4,096 cycles and a margin");
  endtask

  // venue set-up, with ctrl written after the test's own registers
  task automatic configure(input logic [15:0] extra_addr[$], input logic [31:0] extra_data[$]);
    int unsigned addr, data;
    int unsigned ctrl = 0;
    int n = sfh_dpi_venue_apb_count();
    for (int i = 0; i < n; i++) begin
      sfh_dpi_venue_apb_get(i, addr, data);
      if (addr == SFH_REG_CTRL) ctrl = data;
      else apb_write(16'(addr), data);
    end
    foreach (extra_addr[i]) apb_write(extra_addr[i], extra_data[i]);
    apb_write(SFH_REG_CTRL, ctrl);
  endtask

  task automatic start_traffic();
    @(posedge clk);
    traffic_start = cycle + 2;
    lines_on = 1'b1;
    r_on = 1'b1;
  endtask

  // quiet: venue drained, no answer pending, no record for a while, no gap and no walk
  // gives up at cycle limit with quiet clear
  task automatic wait_quiet_until(input longint unsigned quiet_cycles, input longint unsigned limit,
                                  output bit quiet);
    logic [31:0] status;
    longint unsigned last_records = 0, last_change = cycle;
    quiet = 1'b0;
    forever begin
      repeat (128) @(posedge clk);
      if (cycle >= limit) return;
      if (u_sb.n_records != last_records) begin
        last_records = u_sb.n_records;
        last_change  = cycle;
      end
      if (!sfh_dpi_venue_idle() || s_r_tvalid || u_agent.pending.size() > 0) continue;
      if (cycle - last_change < quiet_cycles) continue;
      apb_read(SFH_REG_STATUS, status);
      if (!status[SFH_STATUS_GAP_ACTIVE] && !status[SFH_STATUS_WALKS] && status[SFH_STATUS_OPEN_GAPS_LSB+:3] == 0)
        break;
    end
    quiet = 1'b1;
  endtask

  task automatic wait_quiet(input longint unsigned quiet_cycles);
    bit quiet;
    wait_quiet_until(quiet_cycles, {64{1'b1}}, quiet);
  endtask

  // end of run checks against the model and the counters
  bit exact_line_a;
  bit overflow_ok;
  bit expect_tail;
  bit check_late_counts = 1'b0;
  bit final_checked = 1'b0;
  int unsigned expect_window = 0;

  task automatic end_checks();
    logic [31:0] value, lo, hi;
    int unsigned frames;
    int late_fills, late_snaps, restores_due, undecided;
    longint unsigned next_seq = sfh_dpi_venue_next_seq();
    $display("run: %0d cycles, venue %0d frames up to seq %0d", cycle - traffic_start,
             sfh_dpi_venue_frames(), next_seq);
    for (int line = 0; line < 3; line++)
      $display("line %0d frames by verdict: %p", line, u_sb.line_verdicts[line]);
    $display("records by kind: %p, hedges %0d, requests %0d, retries %0d", u_sb.kind_count,
             u_sb.n_hedges, u_sb.n_requests, u_sb.n_retries);
    u_sb.final_check(next_seq);
    final_checked = 1'b1;
    sfh_dpi_recovery_counts(late_fills, late_snaps, restores_due, undecided);
    if (undecided != 0)
      fail($sformatf("%0d snapshot records too close to the replay buffer limit to predict", undecided));
    if (check_late_counts && restores_due != 0)
      fail($sformatf("%0d snapshot records must restore but no RESTORE record came", restores_due));

    apb_read(SFH_REG_ID, value);
    if (value != SFH_ID_VALUE) fail($sformatf("ID reads %h", value));
    apb_read(SFH_REG_STATUS, value);
    if (!value[SFH_STATUS_SWEEP_DONE] || value[SFH_STATUS_GAP_ACTIVE] || value[SFH_STATUS_WALKS] ||
        value[SFH_STATUS_TABLE_BUSY])
      fail($sformatf("STATUS at the end reads %h", value));
    apb_read(SFH_REG_EXPECTED_LO, lo);
    apb_read(SFH_REG_EXPECTED_HI, hi);
    if (expect_tail && {hi, lo} != next_seq)
      fail($sformatf("EXPECTED reads %0d, venue ends at %0d", {hi, lo}, next_seq));
    apb_read(SFH_REG_COMMIT_LO, value);
    if (value != lo)
      fail($sformatf("COMMIT_LO reads %0d with no gap and no walk, EXPECTED_LO %0d", value, lo));
    apb_read(SFH_REG_COMMIT_HI, value);
    if (value != hi) fail($sformatf("COMMIT_HI reads %0d, EXPECTED_HI %0d", value, hi));

    for (int line = 0; line < 3; line++) begin
      frames = 0;
      for (int c = 0; c < 16; c++) frames += u_sb.line_verdicts[line][c];
      for (int c = 0; c < 16; c++) begin
        logic [31:0] expect_value;
        bit known = 1'b1;
        apb_read(SFH_REG_LINE_CNT_BASE + 16'(64 * line + 4 * c), value);
        case (c)
          SFH_LC_FRAMES: expect_value = frames;
          SFH_LC_FIFO_OVF: begin
            expect_value = 0;
            known = !overflow_ok;
          end
          SFH_LC_UNKNOWN_TYPE: begin
            expect_value = u_sb.line_unknown_type[line];
            known = exact_line_a;
          end
          SFH_LC_UNKNOWN_LOC: begin
            expect_value = u_sb.line_unknown_loc[line];
            known = exact_line_a;
          end
          SFH_LC_MESSAGES: begin
            expect_value = u_sb.line_messages[line];
            known = exact_line_a;
          end
          SFH_LC_DUPLICATE, SFH_LC_RETIRED, SFH_LC_DROPPED: begin
            expect_value = 0;
            known = exact_line_a;
          end
          default: begin
            expect_value = u_sb.line_verdicts[line][c];
            known = !overflow_ok || (c >= SFH_LC_IP_HDR && c <= SFH_LC_GROUP_MISS);
          end
        endcase
        if (line == 2 && !r_counters_known) known = 1'b0;
        if (known && value != expect_value)
          fail($sformatf(
               "line %0d counter %0d reads %0d, expected %0d", line, c, value, expect_value));
      end
    end

    for (int c = 0; c < 16; c++) begin
      logic [31:0] expect_value;
      bit known = 1'b1;
      apb_read(SFH_REG_BLOCK_CNT_BASE + 16'(4 * c), value);
      case (c)
        SFH_BC_RECORDS: expect_value = u_sb.n_records;
        SFH_BC_HEDGES: expect_value = u_sb.n_hedges;
        SFH_BC_SUPPRESSED: begin
          expect_value = 0;
          known = u_sb.exact_hedges;
        end
        SFH_BC_GAPS: begin
          expect_value = 0;
          known = exact_line_a;
          if (value < u_sb.n_requests)
            fail($sformatf("GAPS reads %0d below %0d requests", value, u_sb.n_requests));
        end
        SFH_BC_REQUESTS: expect_value = u_sb.n_requests;
        SFH_BC_RETRIES: expect_value = u_sb.n_retries;
        // a session change is a lost interval too
        SFH_BC_LOST: expect_value = u_sb.kind_count[SFH_RK_LOST] + u_sb.kind_count[SFH_RK_SESSION];
        SFH_BC_LATE_SNAPS: expect_value = late_snaps;
        SFH_BC_LATE_FILLS: begin
          expect_value = late_fills;
          known = check_late_counts;
        end
        SFH_BC_REPLAYED: begin
          expect_value = 0;
          known = 1'b0;
          if (value < u_sb.kind_count[SFH_RK_MSG_REPLAY])
            fail($sformatf(
                 "REPLAYED reads %0d below %0d REPLAY records",
                 value,
                 u_sb.kind_count[SFH_RK_MSG_REPLAY]
                 ));
        end
        SFH_BC_CORRECTIONS: expect_value = u_sb.kind_count[SFH_RK_CORRECTION];
        SFH_BC_FLIPS: expect_value = u_sb.kind_count[SFH_RK_COMMIT];
        SFH_BC_WALKS: expect_value = u_sb.kind_count[SFH_RK_SYM_COMMIT];
        SFH_BC_WINDOW: expect_value = expect_window;
        SFH_BC_SESSIONS: expect_value = u_sb.kind_count[SFH_RK_SESSION];
        default: known = 1'b0;
      endcase
      if (known && value != expect_value)
        fail($sformatf("block counter %0d reads %0d, expected %0d", c, value, expect_value));
    end
  endtask

  // Committed records for the comparison of builds, in the log folder unless +committed names a
  // file. The file is emptied at the start, so a run that dies leaves no closing line.
  function automatic string committed_path();
    string path = {"build/tb/", BUILD_NAME, "/logs/", test_name, ".committed"};
    void'($value$plusargs("committed=%s", path));
    return path;
  endfunction

  function automatic void write_committed(input bit start);
    if (!u_sb.write_committed(committed_path(), start, final_checked))
      $display("cannot write the committed records to %s", committed_path());
  endfunction

  // measurements
  task automatic measure_latency();
    longint unsigned worst = 0, total = 0, worst_seq = 0, worst_beat = 0;
    int unsigned n = 0;
    int unsigned histogram[8];
    foreach (histogram[b]) histogram[b] = 0;
    foreach (u_sb.frames[i]) begin
      longint unsigned lat;
      if (u_sb.frames[i].line != 0 || u_sb.frames[i].verdict != 0 || u_sb.frames[i].count == 0)
        continue;
      if (!u_sb.record_cycle.exists(u_sb.frames[i].first)) continue;
      if (u_sb.entries[u_sb.frames[i].first].kind != SFH_RK_MSG_PROVISIONAL) continue;
      lat = u_sb.record_cycle[u_sb.frames[i].first] - u_sb.frames[i].first_beat;
      if (lat > worst) begin
        worst = lat;
        worst_seq = u_sb.frames[i].first;
        worst_beat = u_sb.frames[i].first_beat;
      end
      histogram[lat/16>7?7 : lat/16]++;
      total += lat;
      n++;
    end
    if (n == 0) fail("latency: no frame with a record for its first message");
    else begin
      $display(
          "latency: %0d frames, worst %0d cycles (seq %0d, first beat at %0d), mean %0.1f cycles, limit %0d",
          n, worst, worst_seq, worst_beat, real'(total) / n, LATENCY_LIMIT);
      $display("latency: frames per 16-cycle bin %p", histogram);
      if (worst > LATENCY_LIMIT)
        fail($sformatf("latency %0d cycles over the limit of %0d", worst, LATENCY_LIMIT));
    end
  endtask

  task automatic measure_replay_rate();
    real rate;
    longint unsigned span = u_sb.replay_last_cycle - u_sb.replay_first_cycle + 1;
    if (u_sb.replay_records < 100) begin
      fail($sformatf("replay rate: only %0d REPLAY records, too few to measure", u_sb.replay_records
           ));
      return;
    end
    rate = real'(u_sb.replay_records) / real'(span);
    $display("replay rate: %0d symbols walked, %0d SYM_COMMIT records", u_sb.first_replay_count,
             u_sb.kind_count[SFH_RK_SYM_COMMIT]);
    $display("replay rate: %0d REPLAY records over %0d cycles, %0.3f per cycle, limit %0.1f",
             u_sb.replay_records, span, rate, REPLAY_RATE_LIMIT);
    if (rate < REPLAY_RATE_LIMIT)
      fail($sformatf("replay rate %0.3f below %0.1f", rate, REPLAY_RATE_LIMIT));
  endtask

  task automatic measure_resume(input longint unsigned fill_first,
                                input longint unsigned fill_count,
                                input longint unsigned request_cycle);
    longint unsigned fill_record = 0, hedge_cycle = 0;
    longint signed to_commit, to_hedge;
    for (longint unsigned s = fill_first; s < fill_first + fill_count; s++)
      if (u_sb.record_cycle.exists(s) && u_sb.record_cycle[s] > fill_record)
        fill_record = u_sb.record_cycle[s];
    foreach (u_sb.hedges[i])
      if (u_sb.hedges[i].cycle > request_cycle) begin
        hedge_cycle = u_sb.hedges[i].cycle;
        break;
      end
    if (fill_record == 0 || u_sb.commit_cycles.size() == 0 || hedge_cycle == 0) begin
      fail("resume: no fill record, COMMIT record or hedge after the gap to measure from");
      return;
    end
    to_commit = longint'(u_sb.commit_cycles[0]) - longint'(fill_record);
    to_hedge  = longint'(hedge_cycle) - longint'(fill_record);
    $display(
        "resume: last fill beat accepted at %0d, last fill record at %0d, COMMIT record at %0d, first hedge at %0d",
        r_last_cycle, fill_record, u_sb.commit_cycles[0], hedge_cycle);
    $display(
        "resume: fill record to COMMIT record %0d cycles, to first hedge %0d cycles, limit %0d",
        to_commit, to_hedge, RESUME_LIMIT);
    if (to_commit > RESUME_LIMIT)
      fail($sformatf("COMMIT record %0d cycles after the fill record", to_commit));
    if (to_hedge > RESUME_LIMIT)
      fail($sformatf("first hedge %0d cycles after the fill record", to_hedge));
  endtask

  // common run skeleton
  logic [15:0] extra_addr[$];
  logic [31:0] extra_data[$];

  task automatic knob(input string name, input longint unsigned value);
    if (sfh_dpi_venue_knob(name, value) != 0) fail($sformatf("venue refuses knob %s", name));
  endtask

  task automatic venue_directed(input int unsigned symbols, input bit line_b);
    void'($value$plusargs("symbols=%d", symbols));
    sfh_dpi_venue_init(seed, int'(symbols));
    knob("loss_a_ppm", 0);
    knob("loss_b_ppm", 0);
    knob("drop_both_ppm", 0);
    knob("corrupt_a_ppm", 0);
    knob("corrupt_b_ppm", 0);
    knob("line_b_enable", line_b);
    u_sb.symbols = symbols;
  endtask

  longint unsigned plan_frame[$];
  int plan_kind[$];
  int plan_corrupt[$];

  task automatic plan(input longint unsigned frame, input int kind, input int corrupt);
    plan_frame.push_back(frame);
    plan_kind.push_back(kind);
    plan_corrupt.push_back(corrupt);
  endtask

  task automatic bring_up();
    assert_reset();
    repeat (8) @(posedge clk);
    release_reset();
    sfh_dpi_venue_start();
    foreach (plan_frame[i]) sfh_dpi_venue_plan(plan_frame[i], plan_kind[i], plan_corrupt[i]);
    wait_sweep();
    configure(extra_addr, extra_data);
    u_sb.req_timeout  = sfh_dpi_cfg_read(SFH_REG_REQ_TIMEOUT);
    u_sb.retry_limit  = sfh_dpi_cfg_read(SFH_REG_RETRY_LIMIT);
    u_agent.seq_floor = 0;
  endtask

  localparam int COUNT_REQUESTS = 0;
  localparam int COUNT_REPLAYS = 1;
  localparam int COUNT_SWAPS = 2;
  localparam int COUNT_LOST = 3;

  function automatic int unsigned count_of(input int which);
    case (which)
      COUNT_REQUESTS: return u_sb.n_requests;
      COUNT_REPLAYS: return u_sb.replay_records;
      COUNT_LOST: return u_sb.kind_count[SFH_RK_LOST];
      default: return corrupt_done;
    endcase
  endfunction

  task automatic wait_for(input string what, input int which, input int unsigned target,
                          input longint unsigned limit);
    longint unsigned deadline = cycle + limit;
    while (count_of(which) < target && cycle < deadline) @(posedge clk);
    if (count_of(which) < target)
      fail($sformatf("%s did not happen within %0d cycles", what, limit));
  endtask

  task automatic finish_run(input longint unsigned frames);
    sfh_dpi_venue_set_limit(frames);
    wait_quiet(2000);
    end_checks();
  endtask

  task automatic require_kind(input int kind, input string name);
    if (u_sb.kind_count[kind] == 0) fail($sformatf("the run produced no %s record", name));
  endtask

  // tests
  task automatic test_smoke();
    logic [31:0] value;
    venue_directed(16, 1'b0);
    exact_line_a = 1'b1;
    expect_tail = 1'b1;
    u_sb.exact_hedges = 1'b1;
    bring_up();
    apb_expect_error(1'b0, 16'h0030, 4'h0);
    apb_expect_error(1'b1, SFH_REG_BWAIT, 4'h3);
    apb_read(SFH_REG_BWAIT, value);
    if (value != sfh_dpi_cfg_read(SFH_REG_BWAIT))
      fail($sformatf("BWAIT reads %0d after a refused write", value));
    start_traffic();
    finish_run(40);
    require_kind(SFH_RK_VERDICT, "VERDICT");
  endtask

  task automatic test_random_a();
    venue_directed(64, 1'b0);
    knob("idle_ppm", 100000);
    exact_line_a = 1'b1;
    expect_tail = 1'b1;
    u_sb.exact_hedges = 1'b1;
    rec_ready_ppm = 700000;
    bring_up();
    start_traffic();
    finish_run(400);
  endtask

  task automatic test_latency();
    venue_directed(16, 1'b0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("cond_miss_ppm", 0);
    knob("idle_ppm", 1000000);
    knob("idle_max", 100);
    exact_line_a = 1'b1;
    expect_tail = 1'b1;
    u_sb.exact_hedges = 1'b1;
    bring_up();
    start_traffic();
    finish_run(80);
    measure_latency();
  endtask

  task automatic gap_setup(input int unsigned symbols, input int unsigned drop_frame);
    venue_directed(symbols, 1'b0);
    plan(drop_frame, PLAN_DROP, 0);
    expect_tail = 1'b1;
  endtask

  task automatic test_gap_fill();
    gap_setup(6, 10);
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 300;
    u_agent.delay_max = 300;
    bring_up();
    start_traffic();
    finish_run(80);
    require_kind(SFH_RK_MSG_SPECULATIVE, "SPECULATIVE");
    require_kind(SFH_RK_COMMIT, "COMMIT");
    require_kind(SFH_RK_MSG_REPLAY, "REPLAY");
    require_kind(SFH_RK_SYM_COMMIT, "SYM_COMMIT");
  endtask

  task automatic test_replay_live();
    gap_setup(2, 10);
    u_agent.mode = AG_SPLIT;
    u_agent.delay_min = 500;
    u_agent.delay_max = 500;
    bring_up();
    start_traffic();
    finish_run(300);
    require_kind(SFH_RK_MSG_REPLAY, "REPLAY");
    require_kind(SFH_RK_SYM_COMMIT, "SYM_COMMIT");
  endtask

  task automatic test_replay_rate();
    gap_setup(4, 8);
    knob("idle_ppm", 0);
    knob("max_msgs", 40);
    knob("unknown_type_ppm", 0);
    knob("heartbeat_ppm", 0);
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 1500;
    u_agent.delay_max = 1500;
    bring_up();
    start_traffic();
    finish_run(400);
    measure_replay_rate();
  endtask

  task automatic test_fill_commit_latency();
    longint unsigned first, count;
    gap_setup(64, 10);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("cond_miss_ppm", 0);
    knob("band", 0);
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 300;
    u_agent.delay_max = 300;
    bring_up();
    start_traffic();
    wait_for("gap request", COUNT_REQUESTS, 1, 20000);
    first = u_sb.request_first;
    count = u_sb.request_count;
    finish_run(120);
    measure_resume(first, count, u_sb.request_cycle);
  endtask

  task automatic test_half_dup();
    gap_setup(8, 10);
    u_agent.mode = AG_OVERLAP;
    u_agent.delay_min = 200;
    u_agent.delay_max = 200;
    bring_up();
    u_agent.seq_floor = 1;
    start_traffic();
    finish_run(60);
    require_kind(SFH_RK_COMMIT, "COMMIT");
  endtask

  task automatic test_bad_fcs_cut();
    venue_directed(16, 1'b1);
    knob("lag_b", 150);
    plan(10, PLAN_CORRUPT_A, CORRUPT_FCS);
    plan(25, PLAN_CORRUPT_A, CORRUPT_FCS);
    expect_tail = 1'b1;
    bring_up();
    start_traffic();
    finish_run(60);
    require_kind(SFH_RK_CORRECTION, "CORRECTION");
  endtask

  task automatic test_bad_fcs_single();
    venue_directed(16, 1'b1);
    knob("lag_b", 150);
    knob("max_msgs", 1);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    plan(10, PLAN_CORRUPT_A, CORRUPT_FCS);
    plan(30, PLAN_CORRUPT_A, CORRUPT_FCS);
    plan(50, PLAN_CORRUPT_A, CORRUPT_FCS);
    expect_tail = 1'b1;
    bring_up();
    start_traffic();
    finish_run(80);
    require_kind(SFH_RK_CORRECTION, "CORRECTION");
  endtask

  task automatic test_bad_length_cut();
    venue_directed(16, 1'b1);
    knob("lag_b", 150);
    plan(10, PLAN_CORRUPT_A, CORRUPT_MSGLEN);
    plan(25, PLAN_CORRUPT_A, CORRUPT_COUNT);
    plan(40, PLAN_CORRUPT_A, CORRUPT_MSGLEN);
    expect_tail = 1'b1;
    bring_up();
    start_traffic();
    finish_run(60);
  endtask

  task automatic test_dr01_postgap_bad_fcs();
    gap_setup(6, 10);
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 60;
    u_agent.delay_max = 60;
    bring_up();
    start_traffic();
    wait_for("gap request", COUNT_REQUESTS, 1, 20000);
    sfh_dpi_venue_plan(sfh_dpi_venue_frames() + 1, PLAN_CORRUPT_A, CORRUPT_FCS);
    finish_run(80);
    require_kind(SFH_RK_COMMIT, "COMMIT");
    if (u_sb.n_requests < 2) fail("the bad post-gap frame opened no second gap");
  endtask

  task automatic test_dr02_reverse_fill();
    gap_setup(3, 10);
    plan(14, PLAN_DROP, 0);
    u_agent.mode = AG_REVERSE;
    u_agent.delay_min = 100;
    u_agent.delay_max = 400;
    bring_up();
    start_traffic();
    finish_run(80);
    if (u_sb.n_requests < 2) fail("the run opened fewer than two gaps");
    require_kind(SFH_RK_MSG_REPLAY, "REPLAY");
  endtask

  task automatic test_dr06_bad_locator();
    gap_setup(4, 10);
    knob("heartbeat_ppm", 0);
    knob("unknown_type_ppm", 0);
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 400;
    u_agent.delay_max = 400;
    corrupt_symbol = 1;
    corrupt_a_frame = 13;
    bring_up();
    start_traffic();
    wait_for("locator swap on a post-gap frame", COUNT_SWAPS, 1, 50000);
    wait_for("REPLAY record", COUNT_REPLAYS, 1, 50000);
    corrupt_a_frame = a_frames_started + 1;
    wait_for("locator swap on a cut-through frame", COUNT_SWAPS, 2, 50000);
    finish_run(140);
    require_kind(SFH_RK_VERDICT, "VERDICT");
  endtask

  task automatic test_dr08_walk_live();
    gap_setup(3, 10);
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 600;
    u_agent.delay_max = 600;
    bring_up();
    start_traffic();
    wait_for("REPLAY record", COUNT_REPLAYS, 1, 50000);
    sfh_dpi_venue_plan(sfh_dpi_venue_frames() + 1, PLAN_DROP, 0);
    finish_run(200);
    if (u_sb.n_requests < 2) fail("the loss during the walk opened no gap");
  endtask

  task automatic test_dr15_row_layout();
    int unsigned top = 0;
    int unsigned lsb[7] = '{
        SFH_ROW_TICK_LSB,
        SFH_ROW_SIZE_LSB,
        SFH_ROW_PRICE_LSB,
        SFH_ROW_ACTION_LSB,
        SFH_ROW_SYM_LSB,
        SFH_ROW_FILL_LSB,
        SFH_ROW_TAG_LSB
    };
    int unsigned width[7] = '{
        SFH_ROW_TICK_W,
        SFH_QTY_W,
        SFH_PRICE_W,
        SFH_ACTION_W,
        SFH_SYM_W,
        1,
        SFH_TAG_W
    };
    for (int f = 0; f < 7; f++) begin
      if (lsb[f] != top)
        fail($sformatf(
             "row field %0d starts at bit %0d, the previous one ends at %0d", f, lsb[f], top));
      top = lsb[f] + width[f];
    end
    if (top > 128 || top > SFH_ROW_W) fail($sformatf("replay row needs %0d bits", top));
    if (SFH_REPLAY_DEPTH != 1 << SFH_SLOT_W) fail("replay depth is not 2 to the slot width");
    if (SFH_SLOT_W + SFH_TAG_W != 29) fail("row tag does not hold sequence bits 28:13");
    $display("replay row: %0d bits of %0d", top, SFH_ROW_W);
  endtask

  task automatic test_reset_mid();
    logic [31:0] value;
    venue_directed(32, 1'b1);
    knob("loss_a_ppm", 10000);
    knob("loss_b_ppm", 10000);
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 200;
    u_agent.delay_max = 400;
    bring_up();
    start_traffic();
    sfh_dpi_venue_set_limit(100);
    repeat (1500 + $urandom_range(500)) @(posedge clk);

    // reset in mid-traffic, asserted between edges
    assert_reset();
    repeat (5) @(posedge clk);
    if (s_r_tready !== 1'b0 || m_rec_tvalid !== 1'b0 || m_gap_tvalid !== 1'b0 || m_hdg_tvalid !== 1'b0)
      fail("an output handshake is active in reset");
    @(posedge clk);
    @(posedge clk);

    // junk on every input port from the release on, through the first cycle out of reset and into the sweep
    poke_ports = 1'b1;
    r_junk = 1'b1;
    r_counters_known = 1'b0;
    rec_ready_ppm = 1000000;
    gap_ready_ppm = 1000000;
    release_reset();
    repeat (2) @(posedge clk);
    apb_read(SFH_REG_ID, value);
    if (value != SFH_ID_VALUE) fail($sformatf("ID reads %h in the first cycle after reset", value));
    repeat (32) begin
      @(posedge clk);
      if (s_r_tready !== 1'b0) fail("s_r_tready high during the sweep");
      if (m_rec_tvalid !== 1'b0 || m_gap_tvalid !== 1'b0 || m_hdg_tvalid !== 1'b0)
        fail("an output stream is valid during the sweep");
    end
    poke_ports = 1'b0;
    @(posedge clk);

    // second run on a fresh venue
    venue_directed(32, 1'b1);
    knob("loss_a_ppm", 10000);
    knob("loss_b_ppm", 10000);
    sfh_dpi_venue_start();
    wait_sweep();
    for (int line = 0; line < 2; line++)
      for (int c = 0; c < 16; c++) begin
        apb_read(SFH_REG_LINE_CNT_BASE + 16'(64 * line + 4 * c), value);
        if (value != 0)
          fail($sformatf("line %0d counter %0d reads %0d after reset and sweep", line, c, value));
      end
    configure(extra_addr, extra_data);
    start_traffic();
    finish_run(100);
  endtask

  task automatic test_late_fill();
    logic [31:0] value;
    gap_setup(8, 10);
    u_agent.mode = AG_LATE;
    u_agent.delay_min = 50;
    u_agent.delay_max = 50;
    extra_addr = '{SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{2000, 1};
    bring_up();
    start_traffic();
    finish_run(160);
    require_kind(SFH_RK_LOST, "LOST");
    if (u_sb.n_retries != 1) fail($sformatf("%0d retries with RETRY_LIMIT 1", u_sb.n_retries));
    apb_read(SFH_REG_BLOCK_CNT_BASE + 16'(4 * SFH_BC_LATE_FILLS), value);
    if (value != u_sb.line_verdicts[2][0])
      fail($sformatf(
           "LATE_FILLS reads %0d after %0d late fill frames", value, u_sb.line_verdicts[2][0]));
    apb_read(SFH_REG_LINE_CNT_BASE + 16'(64 * 2 + 4 * SFH_LC_DROPPED), value);
    if (value != u_sb.line_verdicts[2][0])
      fail($sformatf(
           "recovery DROPPED reads %0d after %0d late fill frames", value, u_sb.line_verdicts[2][0]
           ));
    apb_read(SFH_REG_LOST_BASE, value);
    if (value != u_sb.request_first[31:0])
      fail($sformatf("LOST[0] first reads %0d, lost %0d", value, u_sb.request_first));
    apb_read(SFH_REG_LOST_BASE + 8, value);
    if (value != 32'(u_sb.request_first + u_sb.request_count - 1))
      fail($sformatf(
           "LOST[0] last reads %0d, lost %0d", value, u_sb.request_first + u_sb.request_count - 1));
  endtask

  task automatic test_snapshot_restore();
    logic [31:0] lo, hi;
    longint unsigned as_of;
    int shift;
    gap_setup(8, 10);
    u_agent.mode = AG_NEVER;
    extra_addr   = '{SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data   = '{2000, 1};
    bring_up();
    start_traffic();
    sfh_dpi_venue_set_limit(220);
    wait_for("LOST record", COUNT_LOST, 1, 30000);
    repeat (300) @(posedge clk);

    // a snapshot of every symbol as of the last delivered sequence number
    apb_read(SFH_REG_EXPECTED_LO, lo);
    apb_read(SFH_REG_EXPECTED_HI, hi);
    as_of = {hi, lo} - 1;
    if ($value$plusargs("snap_shift=%d", shift)) as_of = longint'(as_of) + shift;
    $display("snapshot as of %0d, EXPECTED %0d", as_of, {hi, lo});
    if (sfh_dpi_venue_build_snapshot(0, 8, as_of, 3) < 0) fail("venue cannot build the snapshot");
    finish_run(220);
    if (u_sb.kind_count[SFH_RK_RESTORE] != 8)
      fail($sformatf(
           "%0d RESTORE records for a snapshot of 8 symbols", u_sb.kind_count[SFH_RK_RESTORE]));
  endtask

  task automatic test_agent_random();
    venue_directed(64, 1'b1);
    knob("lag_b", 200);
    knob("loss_a_ppm", 10000);
    knob("loss_b_ppm", 10000);
    knob("drop_both_ppm", 10000);
    knob("corrupt_a_ppm", 5000);
    knob("corrupt_b_ppm", 5000);
    sfh_dpi_set_strict_lost(0);
    overflow_ok = 1'b1;
    rec_ready_ppm = 900000;
    gap_ready_ppm = 800000;
    r_idle_ppm = 200000;
    u_agent.mode = AG_MIX;
    u_agent.delay_min = 100;
    u_agent.delay_max = 1500;
    extra_addr = '{SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{6000, 2};
    bring_up();
    start_traffic();
    finish_run(500);
  endtask

  // counters and helpers of the tests below
  task automatic read_block_counter(input int c, output logic [31:0] value);
    apb_read(SFH_REG_BLOCK_CNT_BASE + 16'(4 * c), value);
  endtask

  task automatic read_line_counter(input int line, input int c, output logic [31:0] value);
    apb_read(SFH_REG_LINE_CNT_BASE + 16'(64 * line + 4 * c), value);
  endtask

  // a run of several phases resets the scoreboard between them, so its failures are kept here
  task automatic keep_phase_errors(input string phase);
    if (u_sb.errors != 0) fail($sformatf("%s: %s (%0d errors)", phase, u_sb.first_error, u_sb.errors));
    if (u_agent.errors != 0)
      fail($sformatf("%s: agent %s (%0d errors)", phase, u_agent.first_error, u_agent.errors));
  endtask

  // sequence ranges missing from the good line A frames, in order, with the first beat of the
  // frame that revealed each one; heartbeats reveal nothing
  longint unsigned hole_first[$];
  longint unsigned hole_end[$];
  longint unsigned hole_beat[$];
  longint unsigned hole_next_end[$];

  function automatic void find_line_a_holes();
    longint unsigned prev_end = 0;
    bit have_prev = 1'b0;
    hole_first.delete();
    hole_end.delete();
    hole_beat.delete();
    hole_next_end.delete();
    foreach (u_sb.frames[i]) begin
      if (u_sb.frames[i].line != 0 || u_sb.frames[i].verdict != 0 || u_sb.frames[i].count == 0)
        continue;
      if (have_prev && u_sb.frames[i].first > prev_end) begin
        hole_first.push_back(prev_end);
        hole_end.push_back(u_sb.frames[i].first);
        hole_beat.push_back(u_sb.frames[i].first_beat);
        hole_next_end.push_back(u_sb.frames[i].first + u_sb.frames[i].count);
      end
      if (!have_prev || u_sb.frames[i].first + u_sb.frames[i].count > prev_end)
        prev_end = u_sb.frames[i].first + u_sb.frames[i].count;
      have_prev = 1'b1;
    end
  endfunction

  // Hedge suppression of a line A loss that line B fills. It starts no earlier than the first beat
  // of the line A frame beyond the loss, and ends no later than the record of the last missing
  // message at the record port, so the measure is an upper bound.
  task automatic measure_suppression(input string phase, input int unsigned lag);
    longint signed worst = -1, sup;
    longint unsigned worst_seq = 0;
    int unsigned measured = 0, unmeasured = 0;
    find_line_a_holes();
    foreach (hole_first[h]) begin
      longint unsigned last_record = 0;
      for (longint unsigned q = hole_first[h]; q < hole_end[h]; q++)
        if (u_sb.record_cycle.exists(q) && u_sb.record_cycle[q] > last_record)
          last_record = u_sb.record_cycle[q];
      if (last_record == 0) begin
        unmeasured++;
        continue;
      end
      sup = longint'(last_record) - longint'(hole_beat[h]);
      if (sup < 0) sup = 0;
      measured++;
      if (sup > worst) begin
        worst = sup;
        worst_seq = hole_first[h];
      end
    end
    if (measured == 0) begin
      fail($sformatf("%s: no line A loss filled by line B to measure", phase));
      return;
    end
    $display(
        "%s: hedge suppression over %0d line A losses (%0d without a record), worst %0d cycles at seq %0d, lag %0d, limit %0d",
        phase, measured, unmeasured, worst, worst_seq, lag, lag + SUPPRESSION_SLACK);
    if (worst > longint'(lag + SUPPRESSION_SLACK))
      fail($sformatf(
           "%s: hedge suppression %0d cycles for the loss at seq %0d, limit lag %0d plus %0d",
           phase,
           worst,
           worst_seq,
           lag,
           SUPPRESSION_SLACK
           ));
  endtask

  task automatic lineb_setup(input int unsigned lag);
    venue_directed(64, 1'b1);
    knob("lag_b", lag);
    knob("max_payload", 1400);
    expect_tail = 1'b1;
  endtask

  task automatic test_lineb_loss();
    int unsigned lag = $urandom_range(390);
    lineb_setup(lag);
    knob("max_msgs", 60);
    knob("loss_a_ppm", 10000);
    knob("loss_b_ppm", 10000);
    knob("loss_exclusive", 1);
    u_agent.mode = AG_FULL;
    bring_up();
    start_traffic();
    finish_run(700);
    measure_suppression("lineb_loss", lag);
  endtask

  // full frames, four losses on line A and two on line B per lag
  task automatic test_lineb_lag_sweep();
    int unsigned lags[3] = '{100, 250, 390};
    foreach (lags[k]) begin
      lineb_setup(lags[k]);
      knob("max_msgs", 100);
      knob("heartbeat_ppm", 0);
      for (int f = 10; f < 90; f += 16) plan(f, PLAN_B_ONLY, 0);
      plan(18, PLAN_A_ONLY, 0);
      plan(50, PLAN_A_ONLY, 0);
      u_agent.mode = AG_FULL;
      bring_up();
      start_traffic();
      finish_run(100);
      measure_suppression($sformatf("lineb_lag_sweep lag %0d", lags[k]), lags[k]);
      keep_phase_errors($sformatf("lag %0d", lags[k]));
      plan_frame.delete();
      plan_kind.delete();
      plan_corrupt.delete();
    end
  endtask

  // rounds of two to four gaps open at once, answered in every order of three
  task automatic test_multi_gap();
    int unsigned perms[6][3] = '{'{0, 1, 2}, '{0, 2, 1}, '{1, 0, 2}, '{1, 2, 0}, '{2, 0, 1}, '{2, 1, 0}};
    answer_style_e styles[3] = '{AS_FULL, AS_PARTIAL, AS_SPAN};
    int unsigned round_base = 12;
    gap_setup(8, 0);
    plan_frame.delete();
    plan_kind.delete();
    plan_corrupt.delete();
    knob("heartbeat_ppm", 0);
    extra_addr = '{SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{2500, 2};
    u_agent.mode = AG_SCRIPT;
    u_agent.delay_min = 300;
    u_agent.script_step = 250;
    for (int r = 0; r < 6; r++) begin
      for (int j = 0; j < 3; j++) begin
        plan(round_base + 3 * j, PLAN_DROP, 0);
        u_agent.script_order.push_back(perms[r][j]);
        u_agent.script_styles.push_back(styles[(j+r)%3]);
      end
      u_agent.script_sizes.push_back(3);
      round_base += 100;
    end
    for (int j = 0; j < 4; j++) plan(round_base + 3 * j, PLAN_DROP, 0);
    u_agent.script_sizes.push_back(4);
    u_agent.script_order.push_back(2);
    u_agent.script_order.push_back(0);
    u_agent.script_order.push_back(3);
    u_agent.script_order.push_back(1);
    u_agent.script_styles.push_back(AS_SPLIT);
    u_agent.script_styles.push_back(AS_DUP);
    u_agent.script_styles.push_back(AS_SPAN);
    u_agent.script_styles.push_back(AS_PARTIAL);
    round_base += 100;
    for (int j = 0; j < 2; j++) plan(round_base + 3 * j, PLAN_DROP, 0);
    u_agent.script_sizes.push_back(2);
    u_agent.script_order.push_back(1);
    u_agent.script_order.push_back(0);
    u_agent.script_styles.push_back(AS_SPAN);
    u_agent.script_styles.push_back(AS_FULL);
    bring_up();
    u_agent.seq_floor = 1;
    start_traffic();
    finish_run(round_base + 60);
    $display("multi_gap: answer order per round %s", u_agent.order_log);
    $display("multi_gap: at most %0d gaps open at once, %0d requests, %0d retries",
             u_sb.max_open_gaps, u_sb.n_requests, u_sb.n_retries);
    if (u_agent.script_sizes.size() != 0)
      fail($sformatf("%0d rounds never had all their gaps requested", u_agent.script_sizes.size()));
    if (u_sb.max_open_gaps < 4)
      fail($sformatf("at most %0d gaps were open at once", u_sb.max_open_gaps));
    if (u_sb.n_retries == 0) fail("no partial answer led to a retry");
    require_kind(SFH_RK_COMMIT, "COMMIT");
  endtask

  // per-gap close or loss time against REQ_TIMEOUT x (RETRY_LIMIT + 1) + 64 after the first request
  task automatic measure_gap_lifetimes(output longint signed worst_margin);
    longint unsigned limit = longint'(sfh_dpi_cfg_read(SFH_REG_REQ_TIMEOUT)) *
        (sfh_dpi_cfg_read(SFH_REG_RETRY_LIMIT) + 1) + 64;
    worst_margin = longint'(limit);
    foreach (u_sb.closed_gaps[i]) begin
      longint signed life = longint'(u_sb.closed_gaps[i].closed) - longint'(u_sb.closed_gaps[i].opened) -
          longint'(u_sb.closed_gaps[i].stall);
      longint signed margin = longint'(limit) - life;
      $display("gap %0d+%0d: first request at %0d, %s at %0d, %0d cycles, margin %0d", u_sb.closed_gaps[i].first,
               u_sb.closed_gaps[i].count, u_sb.closed_gaps[i].opened,
               u_sb.closed_gaps[i].lost ? "LOST record" : "COMMIT record", u_sb.closed_gaps[i].closed, life, margin);
      if (margin < worst_margin) worst_margin = margin;
      if (margin < 0)
        fail($sformatf(
             "gap %0d+%0d open %0d cycles after its first request, limit %0d",
             u_sb.closed_gaps[i].first,
             u_sb.closed_gaps[i].count,
             life,
             limit
             ));
    end
    $display("gap lifetime: %0d gaps, worst margin %0d cycles under the limit of %0d",
             u_sb.closed_gaps.size(), worst_margin, limit);
  endtask

  task automatic test_timeout_retry();
    logic [31:0] value;
    longint signed margin;
    answer_style_e styles[6] = '{AS_SLOW, AS_PARTIAL, AS_FULL, AS_NEVER, AS_LATE, AS_PARTIAL_SILENT};
    gap_setup(8, 0);
    plan_frame.delete();
    plan_kind.delete();
    plan_corrupt.delete();
    extra_addr = '{SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{2000, 2};
    expect_tail = 1'b1;
    u_agent.mode = AG_SCRIPT;
    u_agent.delay_min = 1900;
    u_agent.slow_delay = 2600;
    foreach (styles[k]) begin
      plan(12 + 150 * k, PLAN_DROP, 0);
      u_agent.script_sizes.push_back(1);
      u_agent.script_order.push_back(0);
      u_agent.script_styles.push_back(styles[k]);
    end
    bring_up();
    start_traffic();
    finish_run(12 + 150 * 6 + 40);
    $display("timeout_retry: answers %s, %0d requests, %0d retries, %0d late fill frames",
             u_agent.order_log, u_sb.n_requests, u_sb.n_retries, u_agent.late_frames);
    measure_gap_lifetimes(margin);
    if (u_sb.kind_count[SFH_RK_LOST] != 3)
      fail($sformatf("%0d LOST records, the never, late and silent answers make 3",
                     u_sb.kind_count[SFH_RK_LOST]));
    if (u_agent.late_frames == 0) fail("no late retransmission went out after a LOST record");
    read_block_counter(SFH_BC_LATE_FILLS, value);
    if (value != u_agent.late_frames)
      fail($sformatf("LATE_FILLS reads %0d after %0d late fill frames", value, u_agent.late_frames));
    read_line_counter(2, SFH_LC_DROPPED, value);
    if (value != u_agent.late_frames)
      fail($sformatf("recovery DROPPED reads %0d after %0d late fill frames", value, u_agent.late_frames));
  endtask

  // the first gap is never answered, so traffic pushes expected to the window limit
  task automatic test_overflow_two_gaps();
    longint unsigned lost_first = 0, lost_count = 0;
    int rc;
    gap_setup(8, 10);
    plan(14, PLAN_DROP, 0);
    knob("idle_ppm", 0);
    knob("max_msgs", 40);
    knob("heartbeat_ppm", 0);
    extra_addr = '{SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{24'hFFFFFF, 0};
    expect_window = 1;
    u_agent.mode = AG_SCRIPT;
    u_agent.delay_min = 300;
    u_agent.script_sizes.push_back(2);
    u_agent.script_order.push_back(0);
    u_agent.script_order.push_back(1);
    u_agent.script_styles.push_back(AS_NEVER);
    u_agent.script_styles.push_back(AS_NEVER);
    bring_up();
    start_traffic();
    wait_for("LOST record", COUNT_LOST, 1, 200000);
    if (u_sb.request_log.size() < 2 || u_sb.max_open_gaps < 2) begin
      fail($sformatf("%0d gaps requested before the window limit, two needed", u_sb.request_log.size()));
      finish_run(sfh_dpi_venue_frames() + 2);
      return;
    end
    lost_first = u_sb.closed_gaps.size() > 0 ? u_sb.closed_gaps[0].first : 0;
    lost_count = u_sb.closed_gaps.size() > 0 ? u_sb.closed_gaps[0].count : 0;
    if (lost_first != u_sb.request_log[0].first)
      fail($sformatf("window limit lost the gap at %0d, the oldest is at %0d", lost_first,
                     u_sb.request_log[0].first));
    sfh_dpi_venue_set_limit(sfh_dpi_venue_frames() + 4);
    rc = sfh_dpi_venue_build_retx(u_sb.request_log[1].first, 32'(u_sb.request_log[1].count), 8);
    if (rc < 0) fail("venue cannot build the retransmission of the second gap");
    finish_run(sfh_dpi_venue_frames());
    $display("overflow_two_gaps: gap %0d+%0d lost by the window limit, gap %0d+%0d filled, EXPECTED ends at %0d",
             lost_first, lost_count, u_sb.request_log[1].first, u_sb.request_log[1].count,
             sfh_dpi_venue_next_seq());
  endtask

  // the old session is retired with a gap open, and its late retransmission must be dropped
  task automatic session_checks(input bit late_expected);
    logic [31:0] value, retired_b;
    if (u_sb.kind_count[SFH_RK_SESSION] != 1)
      fail($sformatf("%0d SESSION records for one session change", u_sb.kind_count[SFH_RK_SESSION]));
    if (u_sb.msgs_after_session != 0)
      fail($sformatf("%0d message records after the SESSION record, every symbol must be stale",
                     u_sb.msgs_after_session));
    read_line_counter(1, SFH_LC_RETIRED, retired_b);
    $display("session change at cycle %0d, line B RETIRED %0d, late retransmission frames %0d",
             u_sb.session_cycle, retired_b, u_agent.late_frames);
    if (late_expected) begin
      if (u_agent.late_frames == 0) fail("no retransmission of the old session went out");
      read_line_counter(2, SFH_LC_RETIRED, value);
      if (value != u_agent.late_frames)
        fail($sformatf("recovery RETIRED reads %0d after %0d old-session frames", value,
                       u_agent.late_frames));
      read_block_counter(SFH_BC_LATE_FILLS, value);
      if (value != u_agent.late_frames)
        fail($sformatf("LATE_FILLS reads %0d after %0d old-session frames", value,
                       u_agent.late_frames));
    end else if (retired_b == 0) fail("line B's copy of the old session's last frame was not retired");
  endtask

  task automatic test_session_reset_in_gap();
    venue_directed(16, 1'b1);
    knob("lag_b", 195);
    plan(20, PLAN_DROP, 0);
    expect_tail = 1'b1;
    u_agent.mode = AG_LATE;
    u_agent.delay_min = 100;
    bring_up();
    sfh_dpi_venue_session_at(26, SESSION_Y, 1);
    start_traffic();
    finish_run(80);
    if (u_sb.n_requests == 0) fail("no gap was requested before the session change");
    session_checks(1'b1);
  endtask

  task automatic test_session_change_no_gap();
    venue_directed(16, 1'b1);
    knob("lag_b", 390);
    plan(30, PLAN_B_ONLY, 0);
    expect_tail = 1'b1;
    bring_up();
    sfh_dpi_venue_session_at(31, SESSION_Y, 1);
    start_traffic();
    finish_run(60);
    session_checks(1'b0);
  endtask

  // four gaps held open, then a fifth loss whose next frame has no gap entry
  task automatic test_fifth_gap_dropped();
    logic [31:0] value;
    longint unsigned dropped_first, dropped_last, shut_from, shut_to = 0;
    bit requested = 1'b0;
    gap_setup(8, 10);
    plan(13, PLAN_DROP, 0);
    plan(16, PLAN_DROP, 0);
    plan(19, PLAN_DROP, 0);
    plan(22, PLAN_DROP, 0);
    u_agent.mode = AG_SCRIPT;
    u_agent.delay_min = 1200;
    u_agent.script_step = 100;
    u_agent.script_sizes.push_back(4);
    for (int j = 0; j < 4; j++) begin
      u_agent.script_order.push_back(j);
      u_agent.script_styles.push_back(AS_FULL);
    end
    bring_up();
    start_traffic();
    finish_run(120);
    read_block_counter(SFH_BC_NO_ENTRY, value);
    find_line_a_holes();
    if (value == 0 || hole_first.size() < 5) begin
      fail($sformatf("NO_ENTRY reads %0d with %0d losses on line A", value, hole_first.size()));
      return;
    end
    dropped_first = hole_first[4];
    dropped_last = hole_next_end[4] - 1;
    foreach (u_sb.request_log[i])
      if (u_sb.request_log[i].first <= dropped_first &&
          u_sb.request_log[i].first + u_sb.request_log[i].count > dropped_last)
        requested = 1'b1;
    if (!requested)
      fail($sformatf("no gap request covers the dropped range %0d to %0d", dropped_first, dropped_last));
    shut_from = u_sb.request_log[0].cycle;
    foreach (u_sb.commit_seqs[i])
      if (shut_to == 0 && u_sb.commit_seqs[i] > dropped_last) shut_to = u_sb.commit_cycles[i];
    if (shut_to == 0) fail($sformatf("no COMMIT record beyond the dropped range ending at %0d", dropped_last));

    // A COMMIT record at the first of the range commits only what lies below it. It goes out when
    // the last of the four gaps closes while the range still waits in B-wait.
    foreach (u_sb.commit_seqs[i])
      if (u_sb.commit_seqs[i] > dropped_first && u_sb.commit_seqs[i] <= dropped_last)
        fail($sformatf("COMMIT record at %0d inside the dropped range %0d to %0d",
                       u_sb.commit_seqs[i], dropped_first, dropped_last));
    for (longint unsigned q = dropped_first; q <= dropped_last; q++)
      if (shut_to != 0 && u_sb.record_cycle.exists(q) && u_sb.record_cycle[q] > shut_to)
        fail($sformatf("seq %0d of the dropped range recorded at cycle %0d, after the COMMIT record at %0d beyond it",
                       q, u_sb.record_cycle[q], shut_to));
    foreach (u_sb.hedges[i])
      if (u_sb.hedges[i].cycle >= shut_from && u_sb.hedges[i].cycle < shut_to)
        fail($sformatf("hedge sym %0d at cycle %0d before expected passed the dropped range (%0d to %0d)",
                       u_sb.hedges[i].symbol, u_sb.hedges[i].cycle, shut_from, shut_to));
    $display("fifth_gap_dropped: NO_ENTRY %0d, dropped range %0d to %0d, hedges shut from %0d to %0d",
             value, dropped_first, dropped_last, shut_from, shut_to);
  endtask

  // bad-fcs frames with rewritten sequence and count fields while a real gap waits for its answer
  task automatic test_dr07_corrupt_sequence();
    logic [31:0] value;
    int unsigned in_gap = 0;
    venue_directed(16, 1'b1);
    knob("lag_b", 100);
    plan(10, PLAN_DROP, 0);
    for (int f = 14; f <= 32; f += 6) plan(f, PLAN_CORRUPT_A, CORRUPT_SEQ);
    expect_tail = 1'b1;
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 2500;
    u_agent.delay_max = 2500;
    bring_up();
    start_traffic();
    finish_run(80);
    find_line_a_holes();
    foreach (u_sb.bad_frames[i])
      if (u_sb.bad_frames[i].line == 0 && hole_beat.size() > 0 && u_sb.commit_cycles.size() > 0 &&
          u_sb.bad_frames[i].last_beat > hole_beat[0] &&
          u_sb.bad_frames[i].last_beat < u_sb.commit_cycles[0])
        in_gap++;
    $display("dr07_corrupt_sequence: %0d corrupted frames while the gap was open", in_gap);
    if (in_gap < 2) fail($sformatf("only %0d corrupted frames arrived while the gap was open", in_gap));
    // a corrupted line A frame may reveal one gap that line B fills in b-wait, never more
    read_block_counter(SFH_BC_GAPS, value);
    if (value > 1 + u_sb.line_verdicts[0][SFH_LC_BAD_FCS])
      fail($sformatf("GAPS reads %0d for one loss and %0d corrupted frames", value,
                     u_sb.line_verdicts[0][SFH_LC_BAD_FCS]));
    if (u_sb.n_requests != 1) fail($sformatf("%0d gap requests for one loss", u_sb.n_requests));
    if (u_sb.kind_count[SFH_RK_LOST] != 0) fail("a LOST record after corrupted sequence fields");
  endtask

  // a loss on both lines while the walks of a long fill are running
  task automatic test_walk_then_new_gap();
    longint unsigned drop_at;
    longint signed delay = -1;
    longint unsigned last_sym_commit = 0, bwait;
    venue_directed(4, 1'b1);
    knob("lag_b", 200);
    knob("max_msgs", 24);
    knob("heartbeat_ppm", 0);
    plan(10, PLAN_DROP, 0);
    expect_tail = 1'b1;
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 12000;
    u_agent.delay_max = 12000;
    bring_up();
    bwait = sfh_dpi_cfg_read(SFH_REG_BWAIT);
    start_traffic();
    wait_for("REPLAY record", COUNT_REPLAYS, 1, 60000);
    drop_at = sfh_dpi_venue_frames() + 1;
    sfh_dpi_venue_plan(drop_at, PLAN_DROP, 0);
    u_agent.delay_min = 600;
    u_agent.delay_max = 600;
    finish_run(drop_at + 120);
    find_line_a_holes();
    if (hole_first.size() < 2) begin
      fail("the second loss revealed no gap on line A");
      return;
    end
    foreach (u_sb.request_log[i])
      if (u_sb.request_log[i].attempt == 0 && u_sb.request_log[i].first == hole_first[1])
        delay = longint'(u_sb.request_log[i].cycle) - longint'(hole_beat[1]);
    if (sfh_dpi_cfg_read(SFH_REG_BWAIT) != bwait) fail("BWAIT changed");
    $display("walk_then_new_gap: %0d REPLAY records, loss at %0d revealed at cycle %0d, request %0d cycles later, limit %0d",
             u_sb.replay_records, hole_first[1], hole_beat[1], delay, bwait + BWAIT_SLACK);
    if (delay < 0) fail($sformatf("no gap request for the loss at %0d", hole_first[1]));
    else if (delay > longint'(bwait + BWAIT_SLACK))
      fail($sformatf("gap request %0d cycles after the frame revealing the loss, limit %0d", delay,
                     bwait + BWAIT_SLACK));
    if (u_sb.replay_records < 1000)
      fail($sformatf("only %0d REPLAY records, the case needs long chains", u_sb.replay_records));
    foreach (u_sb.request_log[i])
      if (u_sb.request_log[i].first == hole_first[1] && u_sb.replay_last_cycle < u_sb.request_log[i].cycle)
        fail("every walk finished before the second gap was requested");
  endtask

  // one process per test keeps every generated coroutine small enough to compile quickly
  bit test_go = 1'b0;
  int unsigned tests_claimed = 0;

`define SFH_TOP_TEST(name) \
  initial begin \
    wait (test_go); \
    if (test_name == `"name`") begin \
      tests_claimed++; \
      void'($urandom(seed)); \
      test_``name(); \
      finish_test(); \
    end \
  end

  `include "sfh_tb_tests_recovery.svh"
  `include "sfh_tb_tests_load.svh"
  `include "sfh_tb_tests_operation.svh"
  `include "sfh_tb_tests_spc.svh"
  `include "sfh_tb_tests_review.svh"
  `include "sfh_tb_tests_mutants.svh"
  `include "sfh_tb_tests_cover.svh"
  `include "sfh_tb_tests_gate.svh"
  `include "sfh_tb_tests_gaps.svh"
  `include "sfh_tb_tests_window.svh"
  `include "sfh_tb_tests_split.svh"
  `include "sfh_tb_tests_edges.svh"
  `include "sfh_tb_tests_restore_hold.svh"
  `include "sfh_tb_tests_expiry.svh"

  `SFH_TOP_TEST(smoke)
  `SFH_TOP_TEST(random_a)
  `SFH_TOP_TEST(latency)
  `SFH_TOP_TEST(gap_fill)
  `SFH_TOP_TEST(replay_live)
  `SFH_TOP_TEST(replay_rate)
  `SFH_TOP_TEST(fill_commit_latency)
  `SFH_TOP_TEST(half_dup)
  `SFH_TOP_TEST(bad_fcs_cut)
  `SFH_TOP_TEST(bad_length_cut)
  `SFH_TOP_TEST(bad_fcs_single)
  `SFH_TOP_TEST(dr01_postgap_bad_fcs)
  `SFH_TOP_TEST(dr02_reverse_fill)
  `SFH_TOP_TEST(dr06_bad_locator)
  `SFH_TOP_TEST(dr08_walk_live)
  `SFH_TOP_TEST(dr15_row_layout)
  `SFH_TOP_TEST(reset_mid)
  `SFH_TOP_TEST(agent_random)
  `SFH_TOP_TEST(late_fill)
  `SFH_TOP_TEST(snapshot_restore)
  `SFH_TOP_TEST(lineb_loss)
  `SFH_TOP_TEST(lineb_lag_sweep)
  `SFH_TOP_TEST(multi_gap)
  `SFH_TOP_TEST(timeout_retry)
  `SFH_TOP_TEST(overflow_two_gaps)
  `SFH_TOP_TEST(session_reset_in_gap)
  `SFH_TOP_TEST(session_change_no_gap)
  `SFH_TOP_TEST(fifth_gap_dropped)
  `SFH_TOP_TEST(dr07_corrupt_sequence)
  `SFH_TOP_TEST(walk_then_new_gap)

  initial begin
    finished = 1'b0;
    errors = 0;
    exact_line_a = 1'b0;
    overflow_ok = 1'b0;
    expect_tail = 1'b0;
    apb_trace = $test$plusargs("apb_trace");
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 600000;
    void'($urandom(seed));
    write_committed(1'b1);
    sfh_dpi_set_strict_lost(1);
    test_go = 1'b1;
    @(posedge clk);
    if (tests_claimed == 0) begin
      fail($sformatf("unknown test %s", test_name));
      finish_test();
    end
  end

endmodule

  localparam int unsigned TRAFFIC_WINDOW = 256;
  localparam logic [15:0] UNMAPPED_ADDR = 16'h0030;
  localparam int unsigned RECORD_SLACK = 64;

  typedef struct {
    logic [15:0] addr;
    logic [31:0] probe;
  } reg_probe_t;

  // one write and one read back of a register against the model's register file
  task automatic check_rw(input logic [15:0] addr, input logic [31:0] value);
    logic [31:0] got;
    apb_write(addr, value);
    apb_read(addr, got);
    if (got != sfh_dpi_cfg_read(addr))
      fail($sformatf("register %h reads %h after a write of %h, the model holds %h", addr, got, value,
                     sfh_dpi_cfg_read(addr)));
  endtask

  // a write to a read-only register must leave it as it was
  task automatic check_ro(input logic [15:0] addr);
    logic [31:0] first_read, second_read;
    apb_read(addr, first_read);
    apb_write(addr, ~first_read);
    apb_read(addr, second_read);
    if (second_read != first_read)
      fail($sformatf("read-only register %h reads %h after a write, %h before it", addr, second_read, first_read));
  endtask

  task automatic check_reads(input logic [15:0] addr, input logic [31:0] expect_value);
    logic [31:0] got;
    apb_read(addr, got);
    if (got != expect_value)
      fail($sformatf("register %h reads %h, expected %h", addr, got, expect_value));
  endtask

  // A table entry is written again with the value the model holds, so the records must not change.
  // The write must land within 256 cycles of the end of a line frame.
  task automatic rewrite_under_traffic(input logic [15:0] addr);
    longint unsigned last_end = 0;
    foreach (u_sb.frames[i]) if (u_sb.frames[i].last_beat > last_end) last_end = u_sb.frames[i].last_beat;
    if (cycle > last_end + TRAFFIC_WINDOW)
      fail($sformatf("table write to %h at cycle %0d, no frame ended since %0d", addr, cycle, last_end));
    apb_write(addr, sfh_dpi_cfg_read(addr));
  endtask

  // Every register is read and written once. Values are legal for the register and taken back
  // before ENABLE is set again, and every table is written again under traffic.
  task automatic test_cover_register_map();
    logic [31:0] ctrl, value;
    reg_probe_t rw[$];
    logic [15:0] ro[$];
    longint unsigned deadline;
    venue_directed(16, 1'b0);
    knob("idle_ppm", 0);
    plan(30, PLAN_DROP, 0);
    expect_tail = 1'b1;
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 300;
    u_agent.delay_max = 300;
    bring_up();

    // configuration registers, with ENABLE clear
    ctrl = sfh_dpi_cfg_read(SFH_REG_CTRL);
    check_rw(SFH_REG_CTRL, ctrl & ~(32'h1 << SFH_CTRL_ENABLE));
    rw = '{
        '{SFH_REG_IRQ_ENABLE, 32'h55},
        '{SFH_REG_HDR_LEN, 32'd24},
        '{SFH_REG_SESSION_OFF, 32'd4},
        '{SFH_REG_SEQ_OFF, 32'd12},
        '{SFH_REG_COUNT_OFF, 32'd16},
        '{SFH_REG_TS_SHIFT, 32'd5},
        '{SFH_REG_TYPE_OFF, 32'd3},
        '{SFH_REG_BWAIT, 32'd300},
        '{SFH_REG_REQ_TIMEOUT, 32'd12345},
        '{SFH_REG_RETRY_LIMIT, 32'd3},
        '{SFH_REG_LOC_KEY, 32'hA5A5_1234},
        '{SFH_REG_LOC_DATA, 32'h8000_0ABC},
        '{SFH_REG_LOC_INDEX, 32'h0081_0A5D}
    };
    foreach (rw[i]) begin
      value = sfh_dpi_cfg_read(rw[i].addr);
      check_rw(rw[i].addr, rw[i].probe);
      check_rw(rw[i].addr, value);
    end

    // tables that read back
    check_rw(SFH_REG_GROUP_BASE, sfh_dpi_cfg_read(SFH_REG_GROUP_BASE));
    check_rw(SFH_REG_GROUP_BASE + 16'h4, sfh_dpi_cfg_read(SFH_REG_GROUP_BASE + 16'h4));
    check_rw(SFH_REG_TYPE_BASE, sfh_dpi_cfg_read(SFH_REG_TYPE_BASE));
    check_rw(SFH_REG_TYPE_BASE + 16'h8, sfh_dpi_cfg_read(SFH_REG_TYPE_BASE + 16'h8));

    // write-only registers and tables read as zero
    check_reads(SFH_REG_LOC_CMD, 32'h0);
    check_reads(SFH_REG_EXP0_BASE, 32'h0);
    check_reads(SFH_REG_EXP1_BASE, 32'h0);
    check_reads(SFH_REG_EXP2_BASE, 32'h0);
    check_reads(SFH_REG_BAND_BASE, 32'h0);
    apb_write(SFH_REG_LOC_CMD, 32'h0);

    // read-only registers ignore writes
    check_reads(SFH_REG_ID, sfh_dpi_cfg_read(SFH_REG_ID));
    ro = '{
        SFH_REG_ID,
        SFH_REG_STATUS,
        SFH_REG_SESSION_LO,
        SFH_REG_SESSION_HI,
        SFH_REG_EXPECTED_LO,
        SFH_REG_EXPECTED_HI,
        SFH_REG_COMMIT_LO,
        SFH_REG_COMMIT_HI,
        SFH_REG_LINE_CNT_BASE + 16'(64 * 2 + 4 * SFH_LC_BAD_FCS),
        SFH_REG_BLOCK_CNT_BASE + 16'(4 * SFH_BC_GAPS),
        SFH_REG_LOST_BASE + 16'h8
    };
    foreach (ro[i]) check_ro(ro[i]);
    apb_expect_error(1'b1, UNMAPPED_ADDR, 4'hF);

    // nothing has happened yet, and a write of ones clears nothing that is not set
    check_reads(SFH_REG_IRQ_STATUS, 32'h0);
    apb_write(SFH_REG_IRQ_STATUS, 32'h7F);
    check_reads(SFH_REG_IRQ_STATUS, 32'h0);
    check_rw(SFH_REG_IRQ_ENABLE, 32'h1 << SFH_IRQ_GAP_OPENED);
    check_rw(SFH_REG_CTRL, ctrl);
    if (irq !== 1'b0) fail("irq is set before any event");

    // the planned loss opens a gap, which sets the cause and the irq output
    start_traffic();
    wait_for("gap request", COUNT_REQUESTS, 1, 20000);
    deadline = cycle + RECORD_SLACK;
    while (irq !== 1'b1 && cycle < deadline) @(posedge clk);
    if (irq !== 1'b1) fail("irq not set after a gap opened with its cause enabled");
    apb_read(SFH_REG_IRQ_STATUS, value);
    if (!value[SFH_IRQ_GAP_OPENED]) fail($sformatf("IRQ_STATUS reads %h after a gap opened", value));
    apb_write(SFH_REG_IRQ_STATUS, 32'h1 << SFH_IRQ_GAP_OPENED);
    apb_read(SFH_REG_IRQ_STATUS, value);
    if (value[SFH_IRQ_GAP_OPENED])
      fail($sformatf("IRQ_STATUS reads %h after its gap cause was cleared", value));
    deadline = cycle + 8;
    while (irq !== 1'b0 && cycle < deadline) @(posedge clk);
    if (irq !== 1'b0) fail("irq still set after the only enabled cause was cleared");

    // every table again, unchanged, while frames flow
    rewrite_under_traffic(SFH_REG_GROUP_BASE + 16'h4);
    rewrite_under_traffic(SFH_REG_TYPE_BASE);
    rewrite_under_traffic(SFH_REG_EXP0_BASE + 16'h10);
    rewrite_under_traffic(SFH_REG_EXP1_BASE + 16'h10);
    rewrite_under_traffic(SFH_REG_EXP2_BASE + 16'h10);
    rewrite_under_traffic(SFH_REG_BAND_BASE + 16'h4);
    rewrite_locator(1);
    finish_run(80);
    require_kind(SFH_RK_COMMIT, "COMMIT");
  endtask

  // Four losses close together are never answered. Each gap is retried once and lost while the
  // others are still open.
  task automatic test_cover_gaps_retried_lost();
    gap_setup(8, 0);
    plan_frame.delete();
    plan_kind.delete();
    plan_corrupt.delete();
    for (int k = 0; k < SFH_NUM_GAPS; k++) plan(12 + 2 * k, PLAN_DROP, 0);
    knob("heartbeat_ppm", 0);
    extra_addr = '{SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{2000, 1};
    u_agent.mode = AG_NEVER;
    bring_up();
    start_traffic();
    wait_for("fourth LOST record", COUNT_LOST, SFH_NUM_GAPS, 100000);
    finish_run(120);
    $display("cover_gaps_retried_lost: at most %0d gaps open, %0d requests, %0d retries, %0d LOST records",
             u_sb.max_open_gaps, u_sb.n_requests, u_sb.n_retries, u_sb.kind_count[SFH_RK_LOST]);
    if (u_sb.max_open_gaps != SFH_NUM_GAPS)
      fail($sformatf("at most %0d gaps were open at once", u_sb.max_open_gaps));
    if (u_sb.n_retries != SFH_NUM_GAPS)
      fail($sformatf("%0d retries, one per gap makes %0d", u_sb.n_retries, SFH_NUM_GAPS));
    if (u_sb.kind_count[SFH_RK_LOST] != SFH_NUM_GAPS)
      fail($sformatf("%0d LOST records for %0d gaps", u_sb.kind_count[SFH_RK_LOST], SFH_NUM_GAPS));
  endtask

  // The gap request stream is held from before the retry is due, so the gap reaches its life
  // limit with the retry still waiting. The LOST record must follow the limit at once.
  task automatic test_cover_life_limit();
    longint unsigned accepted, limit, deadline;
    int unsigned timeout = 2000, retries = 1;
    gap_setup(8, 10);
    knob("heartbeat_ppm", 0);
    extra_addr = '{SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{timeout, retries};
    u_agent.mode = AG_NEVER;
    bring_up();
    start_traffic();
    while (!(m_gap_tvalid && m_gap_tready) && cycle < traffic_start + 20000) @(posedge clk);
    accepted = cycle;
    if (!(m_gap_tvalid && m_gap_tready)) fail("no gap request accepted within 20,000 cycles");
    limit = accepted + longint'(timeout) * (retries + 1) + SFH_GAP_LIFE_SLACK;

    while (cycle < accepted + timeout - TRAFFIC_WINDOW) @(posedge clk);
    gap_ready_ppm = 0;
    deadline = limit + RECORD_SLACK;
    while (u_sb.kind_count[SFH_RK_LOST] == 0 && cycle < deadline) @(posedge clk);
    $display("cover_life_limit: first request accepted at %0d, life limit at %0d, LOST record at %0d, %0d retries sent",
             accepted, limit, u_sb.lost_log.size() > 0 ? u_sb.lost_log[0].cycle : 0, u_sb.n_retries);
    if (u_sb.kind_count[SFH_RK_LOST] == 0)
      fail($sformatf("no LOST record within %0d cycles of the life limit", RECORD_SLACK));
    else if (u_sb.lost_log[0].cycle < limit)
      fail($sformatf("LOST record at %0d, before the life limit at %0d", u_sb.lost_log[0].cycle, limit));
    if (u_sb.n_retries != 0) fail("the retry was accepted while the request stream was held");
    gap_ready_ppm = 1000000;
    finish_run(80);
  endtask

  // record stalls while a REPLAY record waits and while a symbol is between its first REPLAY
  // record and its SYM_COMMIT record
  int unsigned replay_stalls = 0;
  int unsigned walk_stalls = 0;

  always @(posedge clk)
    if (monitors_on && m_rec_tvalid && !m_rec_tready) begin
      if (m_rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W] == SFH_RK_MSG_REPLAY) replay_stalls++;
      foreach (walking_now[s])
        if (walking_now[s]) begin
          walk_stalls++;
          break;
        end
    end

  task automatic test_cover_record_stall();
    gap_setup(6, 10);
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 300;
    u_agent.delay_max = 300;
    rec_ready_ppm = 600000;
    bring_up();
    start_traffic();
    finish_run(80);
    $display("cover_record_stall: %0d stalled cycles with a REPLAY record waiting, %0d during walks",
             replay_stalls, walk_stalls);
    require_kind(SFH_RK_MSG_REPLAY, "REPLAY");
    require_kind(SFH_RK_SYM_COMMIT, "SYM_COMMIT");
    if (replay_stalls == 0) fail("the record stream never stalled with a REPLAY record waiting");
    if (walk_stalls == 0) fail("the record stream never stalled during a walk");
  endtask

  // A long record stall at full rate fills the FIFOs of lines A and B. The frames they cut are
  // recovered as ordinary gaps.
  task automatic test_cover_fifo_overflow();
    logic [31:0] cut_a, cut_b;
    venue_directed(16, 1'b1);
    knob("lag_b", 100);
    knob("idle_ppm", 0);
    knob("heartbeat_ppm", 0);
    overflow_ok = 1'b1;
    expect_tail = 1'b1;
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 300;
    u_agent.delay_max = 300;
    bring_up();
    start_traffic();
    repeat (2000) @(posedge clk);
    rec_ready_ppm = 0;
    repeat (4000) @(posedge clk);
    rec_ready_ppm = 1000000;
    finish_run(sfh_dpi_venue_frames() + 60);
    read_line_counter(0, SFH_LC_FIFO_OVF, cut_a);
    read_line_counter(1, SFH_LC_FIFO_OVF, cut_b);
    $display("cover_fifo_overflow: FIFO_OVF %0d on line A, %0d on line B, %0d requests", cut_a, cut_b,
             u_sb.n_requests);
    if (cut_a == 0) fail("no line A frame was cut by a full FIFO");
    if (cut_b == 0) fail("no line B frame was cut by a full FIFO");
    if (u_sb.n_requests == 0) fail("the cut frames were not requested as a gap");
  endtask

  `SFH_TOP_TEST(cover_register_map)
  `SFH_TOP_TEST(cover_gaps_retried_lost)
  `SFH_TOP_TEST(cover_life_limit)
  `SFH_TOP_TEST(cover_record_stall)
  `SFH_TOP_TEST(cover_fifo_overflow)

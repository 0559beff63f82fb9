module sfh_cov_out (
    clk,
    rst_n,
    m_rec_tdata,
    m_rec_tvalid,
    m_rec_tready,
    spc_walks_pending,
    psel,
    penable,
    pready,
    pwrite,
    paddr,
    pwdata,
    line_evt
);

  `include "sfh_params.vh"
  `include "sfh_regs.vh"

  localparam integer TRAFFIC_CYCLES = 256;

  input logic clk;
  input logic rst_n;
  input logic [SFH_REC_W-1:0] m_rec_tdata;
  input logic m_rec_tvalid;
  input logic m_rec_tready;
  input logic spc_walks_pending;
  input logic psel;
  input logic penable;
  input logic pready;
  input logic pwrite;
  input logic [SFH_APB_ADDR_W-1:0] paddr;
  input logic [SFH_APB_DATA_W-1:0] pwdata;
  input logic [SFH_NUM_LINES*SFH_LINE_CNT-1:0] line_evt;

  typedef enum logic [5:0] {
    REG_ID,
    REG_CTRL,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_SESSION_LO,
    REG_SESSION_HI,
    REG_EXPECTED_LO,
    REG_EXPECTED_HI,
    REG_COMMIT_LO,
    REG_COMMIT_HI,
    REG_HDR_LEN,
    REG_SESSION_OFF,
    REG_SEQ_OFF,
    REG_COUNT_OFF,
    REG_TS_SHIFT,
    REG_TYPE_OFF,
    REG_BWAIT,
    REG_REQ_TIMEOUT,
    REG_RETRY_LIMIT,
    REG_LOC_KEY,
    REG_LOC_DATA,
    REG_LOC_INDEX,
    REG_LOC_CMD,
    REG_GROUP,
    REG_LINE_CNT,
    REG_BLOCK_CNT,
    REG_LOST,
    REG_TYPE,
    REG_EXP0,
    REG_EXP1,
    REG_EXP2,
    REG_BAND,
    REG_UNMAPPED
  } reg_t;

  typedef enum logic [2:0] {
    TABLE_GROUP,
    TABLE_LOC,
    TABLE_TYPE,
    TABLE_EXP0,
    TABLE_EXP1,
    TABLE_EXP2,
    TABLE_BAND
  } table_t;

  function automatic reg_t reg_of(input logic [SFH_APB_ADDR_W-1:0] addr);
    reg_of = REG_UNMAPPED;
    case (addr)
      SFH_REG_ID: reg_of = REG_ID;
      SFH_REG_CTRL: reg_of = REG_CTRL;
      SFH_REG_STATUS: reg_of = REG_STATUS;
      SFH_REG_IRQ_STATUS: reg_of = REG_IRQ_STATUS;
      SFH_REG_IRQ_ENABLE: reg_of = REG_IRQ_ENABLE;
      SFH_REG_SESSION_LO: reg_of = REG_SESSION_LO;
      SFH_REG_SESSION_HI: reg_of = REG_SESSION_HI;
      SFH_REG_EXPECTED_LO: reg_of = REG_EXPECTED_LO;
      SFH_REG_EXPECTED_HI: reg_of = REG_EXPECTED_HI;
      SFH_REG_COMMIT_LO: reg_of = REG_COMMIT_LO;
      SFH_REG_COMMIT_HI: reg_of = REG_COMMIT_HI;
      SFH_REG_HDR_LEN: reg_of = REG_HDR_LEN;
      SFH_REG_SESSION_OFF: reg_of = REG_SESSION_OFF;
      SFH_REG_SEQ_OFF: reg_of = REG_SEQ_OFF;
      SFH_REG_COUNT_OFF: reg_of = REG_COUNT_OFF;
      SFH_REG_TS_SHIFT: reg_of = REG_TS_SHIFT;
      SFH_REG_TYPE_OFF: reg_of = REG_TYPE_OFF;
      SFH_REG_BWAIT: reg_of = REG_BWAIT;
      SFH_REG_REQ_TIMEOUT: reg_of = REG_REQ_TIMEOUT;
      SFH_REG_RETRY_LIMIT: reg_of = REG_RETRY_LIMIT;
      SFH_REG_LOC_KEY: reg_of = REG_LOC_KEY;
      SFH_REG_LOC_DATA: reg_of = REG_LOC_DATA;
      SFH_REG_LOC_INDEX: reg_of = REG_LOC_INDEX;
      SFH_REG_LOC_CMD: reg_of = REG_LOC_CMD;
      default: begin
        if (addr[15:6] == SFH_REG_GROUP_BASE[15:6]) reg_of = REG_GROUP;
        else if (addr[15:8] == SFH_REG_LINE_CNT_BASE[15:8]) reg_of = REG_LINE_CNT;
        else if (addr[15:6] == SFH_REG_BLOCK_CNT_BASE[15:6]) reg_of = REG_BLOCK_CNT;
        else if (addr[15:6] == SFH_REG_LOST_BASE[15:6]) reg_of = REG_LOST;
        else if (addr[15:10] == SFH_REG_TYPE_BASE[15:10]) reg_of = REG_TYPE;
        else if (addr[15:12] == SFH_REG_EXP0_BASE[15:12]) reg_of = REG_EXP0;
        else if (addr[15:12] == SFH_REG_EXP1_BASE[15:12]) reg_of = REG_EXP1;
        else if (addr[15:12] == SFH_REG_EXP2_BASE[15:12]) reg_of = REG_EXP2;
        else if (addr[15:14] == SFH_REG_BAND_BASE[15:14]) reg_of = REG_BAND;
      end
    endcase
  endfunction

  logic [SFH_RK_W-1:0] kind_now;
  logic [1:0] line_now;
  logic [3:0] drop_now;
  reg_t reg_now;
  logic write_now;
  table_t table_now;
  logic traffic_now;
  logic [1:0] stall_now;

  covergroup cg_record_kind;
    cp_kind: coverpoint kind_now {
      bins msg_committed = {SFH_RK_MSG_COMMITTED};
      bins msg_provisional = {SFH_RK_MSG_PROVISIONAL};
      bins msg_speculative = {SFH_RK_MSG_SPECULATIVE};
      bins msg_replay = {SFH_RK_MSG_REPLAY};
      bins verdict = {SFH_RK_VERDICT};
      bins correction = {SFH_RK_CORRECTION};
      bins commit = {SFH_RK_COMMIT};
      bins sym_commit = {SFH_RK_SYM_COMMIT};
      bins lost = {SFH_RK_LOST};
      bins stale = {SFH_RK_STALE};
      bins restore = {SFH_RK_RESTORE};
      bins session = {SFH_RK_SESSION};
    }
  endgroup

  covergroup cg_drop;
    cp_line: coverpoint line_now {
      bins line_a = {SFH_LINE_A}; bins line_b = {SFH_LINE_B}; bins line_r = {SFH_LINE_R};
    }
    cp_reason: coverpoint drop_now {
      bins bad_fcs = {SFH_LC_BAD_FCS};
      bins ip_hdr = {SFH_LC_IP_HDR};
      bins ip_csum = {SFH_LC_IP_CSUM};
      bins udp_len = {SFH_LC_UDP_LEN};
      bins group_miss = {SFH_LC_GROUP_MISS};
      bins trunc = {SFH_LC_TRUNC};
      bins overrun = {SFH_LC_OVERRUN};
      bins count = {SFH_LC_COUNT};
      bins fifo_ovf = {SFH_LC_FIFO_OVF};
      bins unknown_type = {SFH_LC_UNKNOWN_TYPE};
      bins unknown_loc = {SFH_LC_UNKNOWN_LOC};
      bins duplicate = {SFH_LC_DUPLICATE};
      bins retired = {SFH_LC_RETIRED};
      bins dropped = {SFH_LC_DROPPED};
    }
    x_line_reason: cross cp_line, cp_reason;
  endgroup

  covergroup cg_register;
    cp_reg: coverpoint reg_now {
      bins id = {REG_ID};
      bins ctrl = {REG_CTRL};
      bins status = {REG_STATUS};
      bins irq_status = {REG_IRQ_STATUS};
      bins irq_enable = {REG_IRQ_ENABLE};
      bins session_lo = {REG_SESSION_LO};
      bins session_hi = {REG_SESSION_HI};
      bins expected_lo = {REG_EXPECTED_LO};
      bins expected_hi = {REG_EXPECTED_HI};
      bins commit_lo = {REG_COMMIT_LO};
      bins commit_hi = {REG_COMMIT_HI};
      bins hdr_len = {REG_HDR_LEN};
      bins session_off = {REG_SESSION_OFF};
      bins seq_off = {REG_SEQ_OFF};
      bins count_off = {REG_COUNT_OFF};
      bins ts_shift = {REG_TS_SHIFT};
      bins type_off = {REG_TYPE_OFF};
      bins bwait = {REG_BWAIT};
      bins req_timeout = {REG_REQ_TIMEOUT};
      bins retry_limit = {REG_RETRY_LIMIT};
      bins loc_key = {REG_LOC_KEY};
      bins loc_data = {REG_LOC_DATA};
      bins loc_index = {REG_LOC_INDEX};
      bins loc_cmd = {REG_LOC_CMD};
      bins group = {REG_GROUP};
      bins line_cnt = {REG_LINE_CNT};
      bins block_cnt = {REG_BLOCK_CNT};
      bins lost = {REG_LOST};
      bins type_table = {REG_TYPE};
      bins exp0 = {REG_EXP0};
      bins exp1 = {REG_EXP1};
      bins exp2 = {REG_EXP2};
      bins band = {REG_BAND};
      bins unmapped = {REG_UNMAPPED};
    }
    cp_dir: coverpoint write_now {bins read = {1'b0}; bins write = {1'b1};}
    x_reg_dir: cross cp_reg, cp_dir;
  endgroup

  covergroup cg_table_write;
    cp_table: coverpoint table_now {
      bins group = {TABLE_GROUP};
      bins loc = {TABLE_LOC};
      bins type_table = {TABLE_TYPE};
      bins exp0 = {TABLE_EXP0};
      bins exp1 = {TABLE_EXP1};
      bins exp2 = {TABLE_EXP2};
      bins band = {TABLE_BAND};
    }
    cp_traffic: coverpoint traffic_now {bins under_traffic = {1'b1};}
    x_table_traffic: cross cp_table, cp_traffic;
  endgroup

  covergroup cg_record_stall;
    cp_stall: coverpoint stall_now {bins during_replay = {2'd1}; bins during_walk = {2'd2};}
  endgroup

  cg_record_kind record_kind = new();
  cg_drop drop = new();
  cg_register register = new();
  cg_table_write table_write = new();
  cg_record_stall record_stall = new();

  // traffic means a frame ended on some line in the last TRAFFIC_CYCLES cycles
  logic [8:0] quiet_q;
  logic frame_end;

  always_comb begin
    frame_end = 1'b0;
    for (int l = 0; l < SFH_NUM_LINES; l++) begin
      frame_end = frame_end | line_evt[l*SFH_LINE_CNT+SFH_LC_FRAMES];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= TRAFFIC_CYCLES[8:0];
    end else if (frame_end) begin
      quiet_q <= 9'd0;
    end else if (quiet_q != TRAFFIC_CYCLES[8:0]) begin
      quiet_q <= quiet_q + 9'd1;
    end
  end

  wire apb_done = psel && penable && pready;
  wire [SFH_RK_W-1:0] rec_kind = m_rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W];

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_rec_tvalid && m_rec_tready) begin
        kind_now = rec_kind;
        record_kind.sample();
      end

      if (m_rec_tvalid && !m_rec_tready && rec_kind == SFH_RK_MSG_REPLAY) begin
        stall_now = 2'd1;
        record_stall.sample();
      end
      if (m_rec_tvalid && !m_rec_tready && spc_walks_pending) begin
        stall_now = 2'd2;
        record_stall.sample();
      end

      for (int l = 0; l < SFH_NUM_LINES; l++) begin
        for (int r = SFH_LC_BAD_FCS; r <= SFH_LC_DROPPED; r++) begin
          if (line_evt[l*SFH_LINE_CNT+r]) begin
            line_now = l[1:0];
            drop_now = r[3:0];
            drop.sample();
          end
        end
      end

      if (apb_done) begin
        reg_now   = reg_of(paddr);
        write_now = pwrite;
        register.sample();
      end

      if (apb_done && pwrite) begin
        traffic_now = quiet_q != TRAFFIC_CYCLES[8:0];
        if (paddr == SFH_REG_LOC_CMD && pwdata[0]) begin
          table_now = TABLE_LOC;
          table_write.sample();
        end else begin
          case (reg_of(
              paddr
          ))
            REG_GROUP: begin
              table_now = TABLE_GROUP;
              table_write.sample();
            end
            REG_TYPE: begin
              table_now = TABLE_TYPE;
              table_write.sample();
            end
            REG_EXP0: begin
              table_now = TABLE_EXP0;
              table_write.sample();
            end
            REG_EXP1: begin
              table_now = TABLE_EXP1;
              table_write.sample();
            end
            REG_EXP2: begin
              table_now = TABLE_EXP2;
              table_write.sample();
            end
            REG_BAND: begin
              table_now = TABLE_BAND;
              table_write.sample();
            end
            default: ;
          endcase
        end
      end
    end
  end

endmodule

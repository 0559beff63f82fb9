module sfh_out_regs (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,
    sweep_done,
    gap_active,
    arb_open_gaps,
    spc_walks_pending,
    arb_session_valid,
    arb_session,
    arb_expected,
    spc_commit,
    arb_lost_first,
    arb_lost_last,
    irq_evt,
    irq,
    cnt_index,
    cnt_value,
    cfg_enable,
    cfg_hedge_en,
    cfg_init_stale,
    cfg_hdr_len,
    cfg_session_off,
    cfg_seq_off,
    cfg_count_off,
    cfg_ts_shift,
    cfg_type_off,
    cfg_bwait,
    cfg_req_timeout,
    cfg_retry_limit,
    cfg_group_ip,
    cfg_group_port,
    cfg_group_valid,
    cfg_type_ctrl,
    cfg_type_cond,
    cfg_type_field,
    loc_wr_valid,
    loc_wr_key,
    loc_wr_data,
    loc_wr_index,
    loc_wr_done,
    exp_wr_valid,
    exp_wr_table,
    exp_wr_addr,
    exp_wr_data,
    exp_wr_done,
    band_wr_valid,
    band_wr_sym,
    band_wr_data,
    band_wr_done
);

  `include "sfh_params.vh"
  `include "sfh_regs.vh"

  localparam integer FIELD_REGS = SFH_NUM_TYPES * SFH_NUM_FIELDS;
  localparam integer CNT_INDEX_W = 6;
  localparam integer BAND_W = 32;

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [SFH_APB_ADDR_W-1:0] paddr;
  input wire [SFH_APB_DATA_W-1:0] pwdata;
  input wire [SFH_APB_DATA_W/8-1:0] pstrb;
  output wire [SFH_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  input wire sweep_done;
  input wire gap_active;
  input wire [SFH_OPEN_GAPS_W-1:0] arb_open_gaps;
  input wire spc_walks_pending;
  input wire arb_session_valid;
  input wire [SFH_SESSION_W-1:0] arb_session;
  input wire [SFH_SEQ_W-1:0] arb_expected;
  input wire [SFH_SEQ_W-1:0] spc_commit;
  input wire [SFH_NUM_LOST_KEPT*SFH_SEQ_W-1:0] arb_lost_first;
  input wire [SFH_NUM_LOST_KEPT*SFH_SEQ_W-1:0] arb_lost_last;
  input wire [SFH_IRQ_W-1:0] irq_evt;
  output wire irq;
  output reg [CNT_INDEX_W-1:0] cnt_index;
  input wire [SFH_CNT_W-1:0] cnt_value;
  output wire cfg_enable;
  output wire cfg_hedge_en;
  output wire cfg_init_stale;
  output reg [SFH_HDR_LEN_W-1:0] cfg_hdr_len;
  output reg [SFH_HDR_OFF_W-1:0] cfg_session_off;
  output reg [SFH_HDR_OFF_W-1:0] cfg_seq_off;
  output reg [SFH_HDR_OFF_W-1:0] cfg_count_off;
  output reg [SFH_TS_SHIFT_W-1:0] cfg_ts_shift;
  output reg [SFH_TYPE_OFF_W-1:0] cfg_type_off;
  output reg [SFH_BWAIT_W-1:0] cfg_bwait;
  output reg [SFH_TIMEOUT_W-1:0] cfg_req_timeout;
  output reg [SFH_RETRY_W-1:0] cfg_retry_limit;
  output reg [SFH_NUM_GROUPS*SFH_GROUP_IP_W-1:0] cfg_group_ip;
  output reg [SFH_NUM_GROUPS*SFH_GROUP_PORT_W-1:0] cfg_group_port;
  output reg [SFH_NUM_GROUPS-1:0] cfg_group_valid;
  output reg [SFH_NUM_TYPES*SFH_TYPE_CTRL_W-1:0] cfg_type_ctrl;
  output reg [SFH_NUM_TYPES*SFH_TYPE_COND_W-1:0] cfg_type_cond;
  output reg [FIELD_REGS*SFH_FIELD_DESC_W-1:0] cfg_type_field;
  output wire loc_wr_valid;
  output wire [SFH_LOC_W-1:0] loc_wr_key;
  output wire [SFH_APB_DATA_W-1:0] loc_wr_data;
  output wire [SFH_APB_DATA_W-1:0] loc_wr_index;
  input wire loc_wr_done;
  output wire exp_wr_valid;
  output wire [SFH_EXP_TABLE_W-1:0] exp_wr_table;
  output wire [SFH_EXP_ADDR_W-1:0] exp_wr_addr;
  output wire [SFH_ALPHA_W-1:0] exp_wr_data;
  input wire exp_wr_done;
  output wire band_wr_valid;
  output wire [SFH_SYM_W-1:0] band_wr_sym;
  output wire [BAND_W-1:0] band_wr_data;
  input wire band_wr_done;

  // defined bits of the sparse registers
  localparam [31:0] LOC_DATA_MASK = 32'h8000_0FFF;
  localparam [31:0] LOC_INDEX_MASK = 32'h00FF_0FFF;
  localparam [31:0] TYPE_CTRL_MASK = 32'h80FF_0FFF;
  localparam integer GROUP_VALID_BIT = 31;
  localparam [3:0] STRB_ALL = 4'hF;

  // table kinds
  localparam [1:0] TBL_LOC = 2'd0;
  localparam [1:0] TBL_EXP = 2'd1;
  localparam [1:0] TBL_BAND = 2'd2;

  // field positions inside a type entry's 64-byte block
  localparam [3:0] TYPE_WORD_CTRL = 4'd0;
  localparam [3:0] TYPE_WORD_COND = 4'd1;
  localparam [3:0] TYPE_WORD_FIELD0 = 4'd2;
  localparam integer TYPE_WORD_END_INT = 2 + SFH_NUM_FIELDS;
  localparam [3:0] TYPE_WORD_END = TYPE_WORD_END_INT[3:0];

  reg [2:0] ctrl_q;
  reg [SFH_IRQ_W-1:0] irq_status_q;
  reg [SFH_IRQ_W-1:0] irq_enable_q;
  reg [31:0] loc_key_q;
  reg [31:0] loc_data_q;
  reg [31:0] loc_index_q;

  reg tbl_busy_q;
  reg [1:0] tbl_kind_q;
  reg [1:0] tbl_exp_q;
  reg [31:0] tbl_key_q;
  reg [31:0] tbl_data_q;
  reg [31:0] tbl_index_q;

  reg [SFH_APB_DATA_W-1:0] rd_data_q;
  reg err_q;
  reg alive_q;

  // byte lanes below a word carry no meaning
  wire unused_byte_lane = &{1'b0, paddr[1:0]};

  // address decode
  wire [SFH_APB_ADDR_W-1:0] addr = {paddr[SFH_APB_ADDR_W-1:2], 2'b00};
  wire [2:0] group = addr[5:3];
  wire [1:0] lost_entry = addr[5:4];
  wire [1:0] lost_word = addr[3:2];
  wire [3:0] type_entry = addr[9:6];
  wire [3:0] type_word = addr[5:2];
  wire [2:0] type_field = type_word[2:0] - TYPE_WORD_FIELD0[2:0];
  wire [SFH_SEQ_W-1:0] lost_first = arb_lost_first[lost_entry*SFH_SEQ_W+:SFH_SEQ_W];
  wire [SFH_SEQ_W-1:0] lost_last = arb_lost_last[lost_entry*SFH_SEQ_W+:SFH_SEQ_W];

  wire in_group = (addr[15:6] == SFH_REG_GROUP_BASE[15:6]);
  wire in_line_cnt = (addr[15:8] == SFH_REG_LINE_CNT_BASE[15:8]) && (addr[7:6] != 2'd3);
  wire in_block_cnt = (addr[15:6] == SFH_REG_BLOCK_CNT_BASE[15:6]);
  wire in_lost = (addr[15:6] == SFH_REG_LOST_BASE[15:6]);
  wire in_type = (addr[15:10] == SFH_REG_TYPE_BASE[15:10]) && (type_word < TYPE_WORD_END);
  wire in_exp = (addr[15:12] >= SFH_REG_EXP0_BASE[15:12]) &&
      (addr[15:12] <= SFH_REG_EXP2_BASE[15:12]);
  wire in_band = (addr[15:14] == SFH_REG_BAND_BASE[15:14]);

  wire [SFH_APB_DATA_W-1:0] status_bits;
  assign status_bits = {
    {(SFH_APB_DATA_W - SFH_STATUS_SESSION_VALID - 1) {1'b0}},
    arb_session_valid,
    tbl_busy_q,
    spc_walks_pending,
    arb_open_gaps,
    gap_active,
    sweep_done
  };

  reg map_hit;
  reg [SFH_APB_DATA_W-1:0] rd_mux;

  always @(*) begin
    map_hit   = 1'b1;
    rd_mux    = {SFH_APB_DATA_W{1'b0}};
    cnt_index = {CNT_INDEX_W{1'b0}};
    case (addr)
      SFH_REG_ID:          rd_mux = SFH_ID_VALUE;
      SFH_REG_CTRL:        rd_mux[2:0] = ctrl_q;
      SFH_REG_STATUS:      rd_mux = status_bits;
      SFH_REG_IRQ_STATUS:  rd_mux[SFH_IRQ_W-1:0] = irq_status_q;
      SFH_REG_IRQ_ENABLE:  rd_mux[SFH_IRQ_W-1:0] = irq_enable_q;
      SFH_REG_SESSION_LO:  rd_mux = arb_session[31:0];
      SFH_REG_SESSION_HI:  rd_mux = arb_session[63:32];
      SFH_REG_EXPECTED_LO: rd_mux = arb_expected[31:0];
      SFH_REG_EXPECTED_HI: rd_mux = arb_expected[63:32];
      SFH_REG_COMMIT_LO:   rd_mux = spc_commit[31:0];
      SFH_REG_COMMIT_HI:   rd_mux = spc_commit[63:32];
      SFH_REG_HDR_LEN:     rd_mux[5:0] = cfg_hdr_len;
      SFH_REG_SESSION_OFF: rd_mux[4:0] = cfg_session_off;
      SFH_REG_SEQ_OFF:     rd_mux[4:0] = cfg_seq_off;
      SFH_REG_COUNT_OFF:   rd_mux[4:0] = cfg_count_off;
      SFH_REG_TS_SHIFT:    rd_mux[5:0] = cfg_ts_shift;
      SFH_REG_TYPE_OFF:    rd_mux[3:0] = cfg_type_off;
      SFH_REG_BWAIT:       rd_mux[15:0] = cfg_bwait;
      SFH_REG_REQ_TIMEOUT: rd_mux[23:0] = cfg_req_timeout;
      SFH_REG_RETRY_LIMIT: rd_mux[3:0] = cfg_retry_limit;
      SFH_REG_LOC_KEY:     rd_mux = loc_key_q;
      SFH_REG_LOC_DATA:    rd_mux = loc_data_q;
      SFH_REG_LOC_INDEX:   rd_mux = loc_index_q;
      SFH_REG_LOC_CMD:     rd_mux = {SFH_APB_DATA_W{1'b0}};
      default: begin
        if (in_group && addr[2]) begin
          rd_mux[15:0] = cfg_group_port[group*16+:16];
          rd_mux[GROUP_VALID_BIT] = cfg_group_valid[group];
        end else if (in_group) begin
          rd_mux = cfg_group_ip[group*32+:32];
        end else if (in_line_cnt) begin
          cnt_index = {addr[7:6], addr[5:2]};
          rd_mux    = cnt_value;
        end else if (in_block_cnt) begin
          cnt_index = {2'd3, addr[5:2]};
          rd_mux    = cnt_value;
        end else if (in_lost) begin
          case (lost_word)
            2'd0: rd_mux = lost_first[31:0];
            2'd1: rd_mux = lost_first[63:32];
            2'd2: rd_mux = lost_last[31:0];
            default: rd_mux = lost_last[63:32];
          endcase
        end else if (in_type && (type_word == TYPE_WORD_CTRL)) begin
          rd_mux = cfg_type_ctrl[type_entry*32+:32];
        end else if (in_type && (type_word == TYPE_WORD_COND)) begin
          rd_mux[7:0] = cfg_type_cond[type_entry*8+:8];
        end else if (in_type) begin
          rd_mux[SFH_FIELD_DESC_W-1:0] =
              cfg_type_field[{type_entry, type_field}*SFH_FIELD_DESC_W+:SFH_FIELD_DESC_W];
        end else if (!in_exp && !in_band) begin
          map_hit = 1'b0;
        end
      end
    endcase
  end

  // table writes go through a one-entry buffer
  wire loc_cmd = (addr == SFH_REG_LOC_CMD) && pwdata[0];
  wire tbl_hit = loc_cmd || in_exp || in_band;
  wire access = psel && penable;
  wire tbl_wait = access && pwrite && tbl_hit && !err_q && tbl_busy_q;
  wire wr_en = alive_q && access && pwrite && !err_q && !tbl_wait;
  wire tbl_accept = wr_en && tbl_hit;
  wire tbl_done = (tbl_kind_q == TBL_LOC) ? loc_wr_done :
      (tbl_kind_q == TBL_EXP) ? exp_wr_done : band_wr_done;

  assign pready  = alive_q && !tbl_wait;
  assign pslverr = err_q;
  assign prdata  = rd_data_q;

  // pready stays low in reset and in the first cycle after it, and a transfer
  // held there is decoded again in that first cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_q <= {SFH_APB_DATA_W{1'b0}};
      err_q     <= 1'b0;
    end else if (psel && (!penable || !alive_q)) begin
      rd_data_q <= pwrite ? {SFH_APB_DATA_W{1'b0}} : rd_mux;
      err_q     <= !map_hit || (pwrite && (pstrb != STRB_ALL));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_busy_q  <= 1'b0;
      tbl_kind_q  <= TBL_LOC;
      tbl_exp_q   <= 2'd0;
      tbl_key_q   <= 32'd0;
      tbl_data_q  <= 32'd0;
      tbl_index_q <= 32'd0;
    end else if (tbl_accept) begin
      tbl_busy_q <= 1'b1;
      if (loc_cmd) begin
        tbl_kind_q  <= TBL_LOC;
        tbl_key_q   <= loc_key_q;
        tbl_data_q  <= loc_data_q;
        tbl_index_q <= loc_index_q;
      end else if (in_exp) begin
        tbl_kind_q  <= TBL_EXP;
        tbl_exp_q   <= addr[13:12] - SFH_REG_EXP0_BASE[13:12];
        tbl_data_q  <= pwdata;
        tbl_index_q <= {{(32 - SFH_EXP_ADDR_W) {1'b0}}, addr[SFH_EXP_ADDR_W+1:2]};
      end else begin
        tbl_kind_q  <= TBL_BAND;
        tbl_data_q  <= pwdata;
        tbl_index_q <= {{(32 - SFH_SYM_W) {1'b0}}, addr[SFH_SYM_W+1:2]};
      end
    end else if (tbl_busy_q && sweep_done && tbl_done) begin
      tbl_busy_q <= 1'b0;
    end
  end

  // nothing leaves the buffer before the sweep ends
  wire tbl_issue = tbl_busy_q && sweep_done;

  assign loc_wr_valid  = tbl_issue && (tbl_kind_q == TBL_LOC);
  assign loc_wr_key    = tbl_key_q;
  assign loc_wr_data   = tbl_data_q;
  assign loc_wr_index  = tbl_index_q;
  assign exp_wr_valid  = tbl_issue && (tbl_kind_q == TBL_EXP);
  assign exp_wr_table  = tbl_exp_q;
  assign exp_wr_addr   = tbl_index_q[SFH_EXP_ADDR_W-1:0];
  assign exp_wr_data   = tbl_data_q[SFH_ALPHA_W-1:0];
  assign band_wr_valid = tbl_issue && (tbl_kind_q == TBL_BAND);
  assign band_wr_sym   = tbl_index_q[SFH_SYM_W-1:0];
  assign band_wr_data  = tbl_data_q[BAND_W-1:0];

  // control, interrupts and locator staging
  wire irq_clear = wr_en && (addr == SFH_REG_IRQ_STATUS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q       <= 3'd0;
      irq_status_q <= {SFH_IRQ_W{1'b0}};
      irq_enable_q <= {SFH_IRQ_W{1'b0}};
      loc_key_q    <= 32'd0;
      loc_data_q   <= 32'd0;
      loc_index_q  <= 32'd0;
    end else begin
      irq_status_q <= (irq_status_q & ~({SFH_IRQ_W{irq_clear}} & pwdata[SFH_IRQ_W-1:0])) | irq_evt;
      if (wr_en) begin
        case (addr)
          SFH_REG_CTRL:       ctrl_q <= pwdata[2:0];
          SFH_REG_IRQ_ENABLE: irq_enable_q <= pwdata[SFH_IRQ_W-1:0];
          SFH_REG_LOC_KEY:    loc_key_q <= pwdata;
          SFH_REG_LOC_DATA:   loc_data_q <= pwdata & LOC_DATA_MASK;
          SFH_REG_LOC_INDEX:  loc_index_q <= pwdata & LOC_INDEX_MASK;
          default:            ;
        endcase
      end
    end
  end

  assign cfg_enable     = ctrl_q[SFH_CTRL_ENABLE];
  assign cfg_hedge_en   = ctrl_q[SFH_CTRL_HEDGE_EN];
  assign cfg_init_stale = ctrl_q[SFH_CTRL_INIT_STALE];
  assign irq            = |(irq_status_q & irq_enable_q);

  // header, timing and filter settings
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_hdr_len     <= SFH_HDR_LEN_RESET;
      cfg_session_off <= SFH_SESSION_OFF_RESET;
      cfg_seq_off     <= SFH_SEQ_OFF_RESET;
      cfg_count_off   <= SFH_COUNT_OFF_RESET;
      cfg_ts_shift    <= 6'd0;
      cfg_type_off    <= 4'd0;
      cfg_bwait       <= SFH_BWAIT_RESET;
      cfg_req_timeout <= SFH_REQ_TIMEOUT_RESET;
      cfg_retry_limit <= SFH_RETRY_LIMIT_RESET;
      cfg_group_ip    <= {(SFH_NUM_GROUPS * 32) {1'b0}};
      cfg_group_port  <= {(SFH_NUM_GROUPS * 16) {1'b0}};
      cfg_group_valid <= {SFH_NUM_GROUPS{1'b0}};
    end else if (wr_en) begin
      case (addr)
        SFH_REG_HDR_LEN:     cfg_hdr_len <= pwdata[5:0];
        SFH_REG_SESSION_OFF: cfg_session_off <= pwdata[4:0];
        SFH_REG_SEQ_OFF:     cfg_seq_off <= pwdata[4:0];
        SFH_REG_COUNT_OFF:   cfg_count_off <= pwdata[4:0];
        SFH_REG_TS_SHIFT:    cfg_ts_shift <= pwdata[5:0];
        SFH_REG_TYPE_OFF:    cfg_type_off <= pwdata[3:0];
        SFH_REG_BWAIT:       cfg_bwait <= pwdata[15:0];
        SFH_REG_REQ_TIMEOUT: cfg_req_timeout <= pwdata[23:0];
        SFH_REG_RETRY_LIMIT: cfg_retry_limit <= pwdata[3:0];
        default: begin
          if (in_group && addr[2]) begin
            cfg_group_port[group*16+:16] <= pwdata[15:0];
            cfg_group_valid[group]       <= pwdata[GROUP_VALID_BIT];
          end else if (in_group) begin
            cfg_group_ip[group*32+:32] <= pwdata;
          end
        end
      endcase
    end
  end

  // type table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_type_ctrl  <= {(SFH_NUM_TYPES * 32) {1'b0}};
      cfg_type_cond  <= {(SFH_NUM_TYPES * 8) {1'b0}};
      cfg_type_field <= {(FIELD_REGS * SFH_FIELD_DESC_W) {1'b0}};
    end else if (wr_en && in_type) begin
      if (type_word == TYPE_WORD_CTRL) begin
        cfg_type_ctrl[type_entry*32+:32] <= pwdata & TYPE_CTRL_MASK;
      end else if (type_word == TYPE_WORD_COND) begin
        cfg_type_cond[type_entry*8+:8] <= pwdata[7:0];
      end else begin
        cfg_type_field[{type_entry, type_field}*SFH_FIELD_DESC_W+:SFH_FIELD_DESC_W] <=
            pwdata[SFH_FIELD_DESC_W-1:0];
      end
    end
  end

endmodule

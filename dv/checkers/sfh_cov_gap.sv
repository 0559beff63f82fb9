module sfh_cov_gap (
    clk,
    rst_n,
    gap_state,
    gap_first,
    open_count,
    started,
    tries,
    expired,
    deadline,
    give_up,
    kill_oldest,
    kill_all,
    lost_push_ext,
    fill_apply,
    fill_mask,
    fill_first
);

  `include "sfh_params.vh"

  localparam integer N = SFH_NUM_GAPS;

  input logic clk;
  input logic rst_n;
  input logic [N*SFH_GAP_STATE_W-1:0] gap_state;
  input logic [N*SFH_SEQ_W-1:0] gap_first;
  input logic [SFH_OPEN_GAPS_W-1:0] open_count;
  input logic [N-1:0] started;
  input logic [N*SFH_RETRY_W-1:0] tries;
  input logic [N-1:0] expired;
  input logic [N-1:0] deadline;
  input logic [N-1:0] give_up;
  input logic kill_oldest;
  input logic kill_all;
  input logic lost_push_ext;
  input logic fill_apply;
  input logic [N-1:0] fill_mask;
  input logic [SFH_SEQ_W-1:0] fill_first;

  typedef enum logic [2:0] {
    PHASE_BWAIT,
    PHASE_REAL,
    PHASE_REQUESTED,
    PHASE_RETRIED,
    PHASE_LOST
  } phase_t;

  typedef enum logic [2:0] {
    CAUSE_RETRIES,
    CAUSE_LIFE,
    CAUSE_WINDOW,
    CAUSE_SESSION_GAP,
    CAUSE_SESSION_INTERVAL
  } cause_t;

  typedef enum logic [1:0] {
    CORNER_HALF_DUP_FILL,
    CORNER_OVERFLOW_TWO_GAPS,
    CORNER_SESSION_IN_GAP
  } corner_t;

  logic [2:0] open_now;
  phase_t phase_now;
  cause_t cause_now;
  corner_t corner_now;

  // open gaps against the phase of each entry
  covergroup cg_gap_phase;
    cp_open: coverpoint open_now {bins open[] = {[0 : 4]};}
    cp_phase: coverpoint phase_now {
      bins bwait = {PHASE_BWAIT};
      bins real_gap = {PHASE_REAL};
      bins requested = {PHASE_REQUESTED};
      bins retried = {PHASE_RETRIED};
      bins lost = {PHASE_LOST};
    }
    x_open_phase: cross cp_open, cp_phase;
  endgroup

  covergroup cg_lost_cause;
    cp_cause: coverpoint cause_now {
      bins retries_timed_out = {CAUSE_RETRIES};
      bins life_limit = {CAUSE_LIFE};
      bins window_limit = {CAUSE_WINDOW};
      bins session_change_gap = {CAUSE_SESSION_GAP};
      bins session_change_interval = {CAUSE_SESSION_INTERVAL};
    }
  endgroup

  covergroup cg_gap_corner;
    cp_corner: coverpoint corner_now {
      bins half_duplicate_half_fill = {CORNER_HALF_DUP_FILL};
      bins overflow_two_gaps = {CORNER_OVERFLOW_TWO_GAPS};
      bins session_reset_in_gap = {CORNER_SESSION_IN_GAP};
    }
  endgroup

  cg_gap_phase gap_phase = new();
  cg_lost_cause lost_cause = new();
  cg_gap_corner gap_corner = new();

  // lowest first sequence number among the gaps a fill frame covers
  logic [SFH_SEQ_W-1:0] fill_low;
  logic fill_any;

  always_comb begin
    fill_low = {SFH_SEQ_W{1'b1}};
    fill_any = 1'b0;
    for (int g = 0; g < N; g++) begin
      if (fill_mask[g] && gap_first[g*SFH_SEQ_W+:SFH_SEQ_W] < fill_low) begin
        fill_low = gap_first[g*SFH_SEQ_W+:SFH_SEQ_W];
        fill_any = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      open_now = open_count;
      for (int g = 0; g < N; g++) begin
        case (gap_state[g*SFH_GAP_STATE_W+:SFH_GAP_STATE_W])
          SFH_GAP_HELD: begin
            phase_now = PHASE_BWAIT;
            gap_phase.sample();
          end
          SFH_GAP_REAL: begin
            if (!started[g]) phase_now = PHASE_REAL;
            else if (tries[g*SFH_RETRY_W+:SFH_RETRY_W] == 0) phase_now = PHASE_REQUESTED;
            else phase_now = PHASE_RETRIED;
            gap_phase.sample();
          end
          SFH_GAP_LOST: begin
            phase_now = PHASE_LOST;
            gap_phase.sample();
          end
          default: ;
        endcase

        if (give_up[g]) begin
          cause_now = deadline[g] ? CAUSE_LIFE : CAUSE_RETRIES;
          lost_cause.sample();
        end
      end

      if (kill_oldest && open_count != 0) begin
        cause_now = CAUSE_WINDOW;
        lost_cause.sample();
      end
      if (kill_all && open_count != 0) begin
        cause_now = CAUSE_SESSION_GAP;
        lost_cause.sample();
      end
      if (lost_push_ext) begin
        cause_now = CAUSE_SESSION_INTERVAL;
        lost_cause.sample();
      end

      // a fill frame that starts below every gap it fills repeats delivered numbers
      if (fill_apply && fill_any && fill_first < fill_low) begin
        corner_now = CORNER_HALF_DUP_FILL;
        gap_corner.sample();
      end
      if (kill_oldest && open_count >= 2) begin
        corner_now = CORNER_OVERFLOW_TWO_GAPS;
        gap_corner.sample();
      end
      if (kill_all && open_count != 0) begin
        corner_now = CORNER_SESSION_IN_GAP;
        gap_corner.sample();
      end
    end
  end

endmodule

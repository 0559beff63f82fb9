`timescale 1ps / 1ps

module sfh_tb_agent (
    input logic            clk,
    input longint unsigned cycle,
    input logic            active,

    input logic [159:0] gap_tdata,
    input logic         gap_tvalid,
    input logic         gap_tready,

    input logic [127:0] rec_tdata,
    input logic         rec_tvalid,
    input logic         rec_tready
);
  import sfh_dpi_pkg::*;
  import sfh_tb_pkg::*;
  `include "sfh_params.vh"

  typedef struct {
    longint unsigned due;
    longint unsigned first;
    longint unsigned count;
    int              max_msgs;
  } answer_t;

  typedef struct {
    longint unsigned first;
    longint unsigned count;
  } range_t;

  agent_mode_e     mode;
  int unsigned     delay_min;
  int unsigned     delay_max;
  int unsigned     frame_msgs;
  longint unsigned seq_floor;

  int unsigned     errors;
  string           first_error;
  longint unsigned first_error_cycle;
  int unsigned     requests;
  int unsigned     answers;
  longint unsigned last_build_cycle;

  answer_t         pending           [$];
  range_t          late              [$];
  range_t          held              [$];

  function automatic void fail(input string msg);
    errors++;
    if (errors == 1) begin
      first_error = msg;
      first_error_cycle = cycle;
    end
    if (errors <= 20) $display("[%0d] ERROR agent %s", cycle, msg);
  endfunction

  function automatic void clear();
    errors = 0;
    first_error = "";
    requests = 0;
    answers = 0;
    last_build_cycle = 0;
    pending.delete();
    late.delete();
    held.delete();
  endfunction

  initial begin
    mode = AG_FULL;
    delay_min = 100;
    delay_max = 100;
    frame_msgs = 8;
    seq_floor = 0;
    clear();
  end

  function automatic int unsigned draw_delay();
    if (delay_max <= delay_min) return delay_min;
    return delay_min + $urandom_range(delay_max - delay_min);
  endfunction

  function automatic void schedule(input longint unsigned first, input longint unsigned count,
                                   input int unsigned delay, input int max_msgs);
    answer_t a;
    if (count == 0) return;
    a.due = cycle + delay;
    a.first = first;
    a.count = count;
    a.max_msgs = max_msgs;
    pending.push_back(a);
  endfunction

  function automatic void answer(input agent_mode_e how, input longint unsigned first,
                                 input longint unsigned count, input int unsigned attempt);
    int unsigned delay = draw_delay();
    longint unsigned half;
    case (how)
      AG_FULL:  schedule(first, count, delay, frame_msgs);
      AG_SPLIT: schedule(first, count, delay, 1);
      AG_DUP: begin
        schedule(first, count, delay, frame_msgs);
        schedule(first, count, delay + 40, frame_msgs);
      end
      AG_PARTIAL:
      if (attempt == 0 && count > 1) begin
        half = count / 2;
        schedule(first, half, delay, 2);
      end else schedule(first, count, delay, frame_msgs);
      AG_OVERLAP: begin
        half = first > seq_floor + count ? count : first - seq_floor;
        schedule(first - half, count + half, delay, frame_msgs);
      end
      AG_LATE: begin
        range_t r;
        r.first = first;
        r.count = count;
        late.push_back(r);
      end
      default:  ;
    endcase
  endfunction

  function automatic void request(input logic [159:0] data);
    longint unsigned first = data[SFH_GREQ_FIRST_LSB+:SFH_SEQ_W];
    longint unsigned count = data[SFH_GREQ_COUNT_LSB+:SFH_COUNT_W];
    int unsigned attempt = data[SFH_GREQ_ATTEMPT_LSB+:8];
    agent_mode_e pick;
    requests++;
    case (mode)
      AG_NEVER: ;
      AG_LATE:  if (attempt == 0) answer(AG_LATE, first, count, attempt);
      AG_REVERSE: begin
        range_t r;
        if (answers > 0) begin
          answer(AG_FULL, first, count, attempt);
          return;
        end
        if (attempt != 0) return;
        r.first = first;
        r.count = count;
        held.push_back(r);
        if (held.size() == 2) begin
          int unsigned later = held[0].first > held[1].first ? 0 : 1;
          schedule(held[later].first, held[later].count, delay_min, frame_msgs);
          schedule(held[1-later].first, held[1-later].count, delay_max, frame_msgs);
          held.delete();
        end
      end
      AG_MIX: begin
        case ($urandom_range(
            3
        ))
          0: pick = AG_FULL;
          1: pick = AG_PARTIAL;
          2: pick = AG_SPLIT;
          default: pick = AG_DUP;
        endcase
        answer(pick, first, count, attempt);
      end
      default:  answer(mode, first, count, attempt);
    endcase
  endfunction

  // a lost interval releases the late answers that fall inside it
  function automatic void lost(input longint unsigned first, input longint unsigned length);
    range_t keep[$];
    foreach (late[i])
    if (late[i].first < first + length && first < late[i].first + late[i].count)
      schedule(late[i].first, late[i].count, delay_min, frame_msgs);
    else keep.push_back(late[i]);
    late = keep;
  endfunction

  always @(posedge clk) begin
    if (active) begin
      if (gap_tvalid && gap_tready) request(gap_tdata);
      if (rec_tvalid && rec_tready && rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W] == SFH_RK_LOST)
        lost(rec_tdata[SFH_REC_SEQ_LSB+:SFH_SEQ_W], rec_tdata[SFH_REC_FV_LSB+:SFH_FV_W]);
      while (pending.size() > 0 && pending[0].due <= cycle) begin
        automatic answer_t a = pending.pop_front();
        automatic int rc = sfh_dpi_venue_build_retx(a.first, a.count, a.max_msgs);
        if (rc < 0)
          fail($sformatf(
               "venue cannot build the retransmission %0d+%0d (code %0d)", a.first, a.count, rc));
        answers++;
        last_build_cycle = cycle;
      end
    end
  end

endmodule

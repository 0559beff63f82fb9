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
    longint unsigned session;
    longint unsigned first;
    longint unsigned count;
    int              max_msgs;
    bit              late;
    int              line;
  } answer_t;

  typedef struct {
    longint unsigned session;
    longint unsigned first;
    longint unsigned count;
    int unsigned     entry;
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

  // script mode: rounds of first requests held until the round is complete, then answered in the
  // given order, one style per request in arrival order
  int unsigned     script_sizes      [$];
  int unsigned     script_order      [$];
  answer_style_e   script_styles     [$];
  int unsigned     script_step;
  int unsigned     slow_delay;
  answer_style_e   entry_style       [int unsigned];
  longint unsigned session_now;
  int unsigned     late_frames;
  string           order_log;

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
    entry_style.delete();
    late_frames = 0;
    order_log = "";
    split_clear();
    straddle_frames = 0;
  endfunction

  initial begin
    mode = AG_FULL;
    delay_min = 100;
    delay_max = 100;
    frame_msgs = 8;
    seq_floor = 0;
    script_step = 200;
    slow_delay = 0;
    split_silent = 1'b0;
    split_delay = 100;
    split_upper_attempt = 1;
    straddle = 1'b0;
    straddle_line = 2;
    straddle_min = 2;
    straddle_max = 6;
    clear();
  end

  function automatic int unsigned draw_delay();
    if (delay_max <= delay_min) return delay_min;
    return delay_min + $urandom_range(delay_max - delay_min);
  endfunction

  function automatic void schedule(input longint unsigned first, input longint unsigned count,
                                   input int unsigned delay, input int max_msgs,
                                   input bit is_late = 1'b0, input int line = -1);
    answer_t a;
    if (count == 0) return;
    a.due = cycle + delay;
    a.session = session_now;
    a.first = first;
    a.count = count;
    a.max_msgs = max_msgs;
    a.late = is_late;
    a.line = line;
    if (mode == AG_SCRIPT) begin
      int at = pending.size();
      while (at > 0 && pending[at-1].due > a.due) at--;
      pending.insert(at, a);
    end else pending.push_back(a);
  endfunction

  function automatic void answer(input agent_mode_e how, input longint unsigned first,
                                 input longint unsigned count, input int unsigned attempt);
    int unsigned delay = draw_delay();
    longint unsigned half;
    case (how)
      AG_FULL:  schedule(first, count, delay, frame_msgs);
      AG_SPLIT: schedule(first, count, delay, 1);
      AG_SHUFFLE: begin
        longint unsigned order[$];
        for (longint unsigned s = first; s < first + count; s++) order.push_back(s);
        order.shuffle();
        foreach (order[i]) schedule(order[i], 1, delay, 1);
      end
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
        r.session = session_now;
        r.first = first;
        r.count = count;
        late.push_back(r);
      end
      default:  ;
    endcase
  endfunction

  // one scripted answer; prev is the earlier gap of the round in sequence order, if any
  function automatic void answer_scripted(input answer_style_e style, input range_t r,
                                          input bit has_prev, input range_t prev,
                                          input int unsigned delay);
    longint unsigned half;
    case (style)
      AS_FULL: schedule(r.first, r.count, delay, frame_msgs);
      AS_SPLIT: schedule(r.first, r.count, delay, 1);
      AS_DUP: begin
        schedule(r.first, r.count, delay, frame_msgs);
        schedule(r.first, r.count, delay + 40, frame_msgs);
      end
      AS_PARTIAL, AS_PARTIAL_SILENT:
      if (r.count > 1) schedule(r.first, r.count / 2, delay, 2);
      else if (style == AS_PARTIAL) schedule(r.first, r.count, delay, frame_msgs);
      AS_SPAN:
      if (has_prev) schedule(prev.first, r.first + r.count - prev.first, delay, frame_msgs);
      else begin
        half = r.first > seq_floor + r.count ? r.count : r.first - seq_floor;
        schedule(r.first - half, r.count + half, delay, frame_msgs);
      end
      AS_SLOW: schedule(r.first, r.count, slow_delay, frame_msgs);
      AS_LATE: late.push_back(r);
      default: ;
    endcase
  endfunction

  function automatic void script_request(input longint unsigned first, input longint unsigned count,
                                         input int unsigned attempt, input int unsigned entry);
    range_t r;
    r.session = session_now;
    r.first = first;
    r.count = count;
    r.entry = entry;
    if (attempt != 0) begin
      if (entry_style.exists(entry) && entry_style[entry] inside {AS_FULL, AS_PARTIAL, AS_SPLIT, AS_SPAN, AS_DUP})
        schedule(first, count, delay_min, frame_msgs);
      return;
    end
    if (script_sizes.size() == 0) begin
      entry_style[entry] = AS_FULL;
      schedule(first, count, delay_min, frame_msgs);
      return;
    end
    held.push_back(r);
    if (held.size() < script_sizes[0]) return;

    order_log = {order_log, "("};
    for (int k = 0; k < held.size(); k++) begin
      int unsigned pick = script_order.size() > 0 ? script_order.pop_front() : k;
      answer_style_e style = script_styles.size() > 0 ? script_styles[pick] : AS_FULL;
      range_t prev;
      bit has_prev = 1'b0;
      if (pick >= held.size()) pick = k;
      foreach (held[j])
      if (held[j].first < held[pick].first && (!has_prev || held[j].first > prev.first)) begin
        prev = held[j];
        has_prev = 1'b1;
      end
      entry_style[held[pick].entry] = style;
      order_log = {order_log, $sformatf("%s%0d:%s", k ? " " : "", pick, style.name())};
      answer_scripted(style, held[pick], has_prev, prev, delay_min + k * script_step);
    end
    order_log = {order_log, ")"};
    for (int k = 0; k < held.size(); k++) if (script_styles.size() > 0) void'(script_styles.pop_front());
    void'(script_sizes.pop_front());
    held.delete();
  endfunction

  // split answers: the middle third of the first request, so the gap splits, then the upper part
  // from attempt split_upper_attempt on, and never the lower part
  bit              split_silent;
  int unsigned     split_delay;
  int unsigned     split_upper_attempt;
  bit              split_done;
  longint unsigned split_first;
  longint unsigned split_count;
  longint unsigned split_lower_end;
  int unsigned     split_upper_answers;

  function automatic void split_clear();
    split_done = 1'b0;
    split_first = 0;
    split_count = 0;
    split_lower_end = 0;
    split_upper_answers = 0;
  endfunction

  function automatic bit split_request(input longint unsigned first, input longint unsigned count,
                                       input int unsigned attempt);
    longint unsigned third;
    if (!split_silent) return 1'b0;
    if (!split_done) begin
      if (attempt != 0 || count < 3) return 1'b0;
      third = count / 3;
      split_done = 1'b1;
      split_first = first;
      split_count = count;
      split_lower_end = first + third;
      schedule(first + third, count - 2 * third, split_delay, frame_msgs);
      return 1'b1;
    end
    if (first + count <= split_first || first >= split_first + split_count) return 1'b0;
    if (first >= split_lower_end && attempt >= split_upper_attempt) begin
      schedule(first, count, delay_min, frame_msgs);
      split_upper_answers++;
    end
    return 1'b1;
  endfunction

  // straddle answers: frames of straddle_min to straddle_max consecutive messages that start at
  // random places in the requested range, on the recovery stream or line B, in random order
  bit              straddle;
  int              straddle_line;
  int unsigned     straddle_min;
  int unsigned     straddle_max;
  int unsigned     straddle_frames;

  // A frame is drawn again when it would carry no message that an earlier frame of the answer
  // lacks, so the answer ends once every message has been drawn.
  function automatic void straddle_answer(input longint unsigned first, input longint unsigned count);
    bit drawn[longint unsigned];
    longint unsigned starts[$];
    longint unsigned sizes[$];
    int unsigned order[$];
    int unsigned delay = draw_delay();
    while (drawn.size() < count) begin
      longint unsigned start = first + $urandom_range(int'(count) - 1);
      longint unsigned size = $urandom_range(straddle_max, straddle_min);
      bit fresh = 1'b0;
      if (start + size > first + count) size = first + count - start;
      for (longint unsigned s = start; s < start + size; s++) if (!drawn.exists(s)) fresh = 1'b1;
      if (!fresh) continue;
      for (longint unsigned s = start; s < start + size; s++) drawn[s] = 1'b1;
      starts.push_back(start);
      sizes.push_back(size);
    end

    foreach (starts[i]) order.push_back(i);
    order.shuffle();
    foreach (order[i]) schedule(starts[order[i]], sizes[order[i]], delay, int'(sizes[order[i]]), 1'b0, straddle_line);
    straddle_frames += starts.size();
  endfunction

  function automatic void request(input logic [159:0] data);
    longint unsigned first = data[SFH_GREQ_FIRST_LSB+:SFH_SEQ_W];
    longint unsigned count = data[SFH_GREQ_COUNT_LSB+:SFH_COUNT_W];
    int unsigned attempt = data[SFH_GREQ_ATTEMPT_LSB+:8];
    agent_mode_e pick;
    requests++;
    session_now = data[SFH_GREQ_SESSION_LSB+:SFH_SESSION_W];
    if (split_request(first, count, attempt)) return;
    if (straddle) begin
      straddle_answer(first, count);
      return;
    end
    case (mode)
      AG_SCRIPT: script_request(first, count, attempt, data[SFH_GREQ_GAP_LSB+:SFH_GAP_ID_W]);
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
    if (late[i].first < first + length && first < late[i].first + late[i].count) begin
      session_now = late[i].session;
      schedule(late[i].first, late[i].count, delay_min, frame_msgs, 1'b1);
    end else keep.push_back(late[i]);
    late = keep;
  endfunction

  // a session change retires every gap of the old session, so all late answers go out
  function automatic void session_change();
    foreach (late[i]) begin
      session_now = late[i].session;
      schedule(late[i].first, late[i].count, delay_min, frame_msgs, 1'b1);
    end
    late.delete();
  endfunction

  always @(posedge clk) begin
    if (active) begin
      if (gap_tvalid && gap_tready) request(gap_tdata);
      if (rec_tvalid && rec_tready && rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W] == SFH_RK_LOST)
        lost(rec_tdata[SFH_REC_SEQ_LSB+:SFH_SEQ_W], rec_tdata[SFH_REC_FV_LSB+:SFH_FV_W]);
      if (rec_tvalid && rec_tready && rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W] == SFH_RK_SESSION)
        session_change();
      while (pending.size() > 0 && pending[0].due <= cycle) begin
        automatic answer_t a = pending.pop_front();
        automatic int rc = a.line < 0 ? sfh_dpi_venue_build_retx_session(a.session, a.first, a.count, a.max_msgs) :
            sfh_dpi_venue_build_exact(a.line, a.session, a.first, a.count);
        if (rc < 0)
          fail($sformatf(
               "venue cannot build the retransmission %0d+%0d (code %0d)", a.first, a.count, rc));
        else if (a.late) late_frames += rc;
        answers++;
        last_build_cycle = cycle;
      end
    end
  end

endmodule

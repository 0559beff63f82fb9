#include <stdlib.h>
#include <string.h>

#include "sfh_model.h"
#include "sfh_venue.h"
#include "svdpi.h"

static sfh_model_t *model;
static sfh_venue_t *venue;
static sfh_venue_cfg_t venue_cfg;
static int venue_started;

/* frame assembly per monitored line */
static uint8_t beat_buf[3][2048];
static size_t beat_len[3];
static int beat_snap[3];
static int beat_first[3] = {1, 1, 1};
static sfh_frame_t last_frame[3];

static sfh_model_t *the_model(void) {
  if (!model) model = sfh_model_new();
  return model;
}

/* model life and configuration */

void sfh_dpi_model_reset(void) {
  sfh_model_reset(the_model());
  memset(beat_len, 0, sizeof beat_len);
  beat_first[0] = beat_first[1] = beat_first[2] = 1;
}

void sfh_dpi_apb_write(unsigned addr, unsigned data) { sfh_model_apb_write(the_model(), addr, data); }

unsigned sfh_dpi_cfg_read(unsigned addr) { return sfh_model_cfg_read(the_model(), addr); }

void sfh_dpi_set_strict_lost(int strict) { sfh_model_set_strict_lost(the_model(), strict); }

/* frame monitor */

int sfh_dpi_frame_beat(int line, unsigned long long tdata, unsigned char tkeep, svBit tlast, const svBitVecVal *tuser, svBit offer) {
  unsigned i;
  int verdict;

  if (line < 0 || line > 2) return -2;
  if (beat_first[line]) beat_snap[line] = (tuser[0] >> 1) & 1;
  beat_first[line] = 0;
  for (i = 0; i < 8; i++)
    if ((tkeep >> i) & 1 && beat_len[line] < sizeof beat_buf[line]) beat_buf[line][beat_len[line]++] = (uint8_t)(tdata >> (8 * i));
  if (!tlast) return -1;

  if (offer) verdict = sfh_model_frame(the_model(), line, beat_buf[line], beat_len[line], tuser[0] & 1, beat_snap[line], &last_frame[line]);
  else verdict = sfh_model_decode(the_model(), line, beat_buf[line], beat_len[line], tuser[0] & 1, beat_snap[line], &last_frame[line]);
  beat_len[line] = 0;
  beat_first[line] = 1;
  return verdict;
}

void sfh_dpi_frame_info(int line, unsigned long long *session, unsigned long long *first, int *count, int *n_msgs, int *unknown_type, int *unknown_loc, int *snapshot) {
  const sfh_frame_t *f = &last_frame[line >= 0 && line <= 2 ? line : 0];
  *session = f->session;
  *first = f->first;
  *count = (int)f->count;
  *n_msgs = (int)f->n_msgs;
  *unknown_type = (int)f->unknown_type;
  *unknown_loc = (int)f->unknown_loc;
  *snapshot = f->snapshot;
}

int sfh_dpi_frame_msg(int line, int index, unsigned long long *seq, int *action, int *symbol, int *price, int *size, int *tick, int *flags) {
  const sfh_frame_t *f;
  const sfh_msg_t *msg;

  if (line < 0 || line > 2) return -1;
  f = &last_frame[line];
  if (index < 0 || (unsigned)index >= f->n_msgs || index >= SFH_M_MAX_MSGS) return -1;
  msg = &f->msgs[index];
  *seq = msg->seq;
  *action = msg->action;
  *symbol = msg->symbol;
  *price = (int)msg->price;
  *size = (int)msg->size;
  *tick = (int)msg->tick;
  *flags = msg->unknown_type | msg->unknown_loc << 1 | msg->cond_noop << 2;
  return 0;
}

/* block events */

int sfh_dpi_lost(unsigned long long first, unsigned long long length) { return sfh_model_lost(the_model(), first, length); }

unsigned sfh_dpi_window_losses(void) { return sfh_model_window_losses(the_model()); }

int sfh_dpi_session(unsigned long long session, unsigned long long expected_low48) { return sfh_model_session(the_model(), session, expected_low48); }

int sfh_dpi_restore(int symbol, unsigned long long n, unsigned long long *value, int *fv_valid) {
  uint64_t v;
  int rc = sfh_model_restore(the_model(), (unsigned)symbol, n, &v, fv_valid);
  *value = v;
  return rc;
}

void sfh_dpi_recovery_counts(int *late_fills, int *late_snaps, int *restores_due, int *undecided) {
  uint32_t f, s, r, u;
  sfh_model_recovery_counts(the_model(), &f, &s, &r, &u);
  *late_fills = (int)f;
  *late_snaps = (int)s;
  *restores_due = (int)r;
  *undecided = (int)u;
}

unsigned long long sfh_dpi_last_offered(int symbol) { return sfh_model_last_offered(the_model(), (unsigned)symbol); }

void sfh_dpi_settled(void) { sfh_model_settled(the_model()); }

void sfh_dpi_passed_end(unsigned long long end) { sfh_model_passed_end(the_model(), end); }

/* in-order reference */

int sfh_dpi_expect(unsigned long long seq, int *has_record, int *symbol, unsigned long long *value) {
  unsigned s;
  uint64_t v;
  int rc = sfh_model_expect(the_model(), seq, has_record, &s, &v);
  *symbol = (int)s;
  *value = v;
  return rc;
}

int sfh_dpi_advance(unsigned long long seq, unsigned long long *reached) {
  uint64_t r;
  int rc = sfh_model_advance(the_model(), seq, &r);
  *reached = r;
  return rc;
}

void sfh_dpi_symbol(int symbol, svBitVecVal *st, int *stale) {
  sfh_state_t s;
  sfh_model_symbol(the_model(), (unsigned)symbol, &s, stale);
  sfh_model_state_pack(&s, (uint32_t *)st);
}

unsigned long long sfh_dpi_symbol_tick(int symbol, int *tick_valid) {
  sfh_state_t s;
  int stale;
  sfh_model_symbol(the_model(), (unsigned)symbol, &s, &stale);
  *tick_valid = s.tick_valid;
  return s.last_tick;
}

int sfh_dpi_hedge(int symbol, unsigned long long fv, int *up) { return sfh_model_hedge(the_model(), (unsigned)symbol, fv, up); }

int sfh_dpi_session_started(unsigned long long *session, unsigned long long *start) {
  uint64_t s, f;
  int rc = sfh_model_session_started(the_model(), &s, &f);
  *session = s;
  *start = f;
  return rc;
}

/* arithmetic */

unsigned long long sfh_dpi_microprice(unsigned bid, unsigned ask, unsigned bid_size, unsigned ask_size) { return sfh_model_microprice(bid, ask, bid_size, ask_size); }

unsigned sfh_dpi_alpha(int tick_valid, unsigned dt) { return sfh_model_alpha(sfh_model_exp(the_model()), tick_valid, dt); }

unsigned long long sfh_dpi_ewma(unsigned long long fv, int fv_valid, unsigned long long x, unsigned alpha) { return sfh_model_ewma(fv, fv_valid, x, alpha); }

int sfh_dpi_apply(svBitVecVal *st, int action, unsigned long long seq, unsigned price, unsigned size, unsigned tick) {
  sfh_state_t s;
  sfh_msg_t msg;
  int rec;

  sfh_model_state_unpack((const uint32_t *)st, &s);
  memset(&msg, 0, sizeof msg);
  msg.action = (uint8_t)action;
  msg.seq = seq;
  msg.price = price;
  msg.size = size;
  msg.tick = tick;
  rec = sfh_model_apply(sfh_model_exp(the_model()), &s, &msg);
  sfh_model_state_pack(&s, (uint32_t *)st);
  return rec;
}

int sfh_dpi_snap(svBitVecVal *st, unsigned long long n, unsigned bid, unsigned bid_size, unsigned ask, unsigned ask_size, unsigned tick) {
  sfh_state_t s;
  sfh_msg_t msg;
  int valid;

  sfh_model_state_unpack((const uint32_t *)st, &s);
  memset(&msg, 0, sizeof msg);
  msg.action = SFH_M_ACT_SNAPSHOT;
  msg.seq = n;
  msg.price = bid;
  msg.size = bid_size;
  msg.ask_price = ask;
  msg.ask_size = ask_size;
  msg.tick = tick;
  valid = sfh_model_snap(&s, &msg);
  sfh_model_state_pack(&s, (uint32_t *)st);
  return valid;
}

/* venue */

void sfh_dpi_venue_init(unsigned seed, int symbols) {
  sfh_venue_free(venue);
  venue = NULL;
  venue_started = 0;
  sfh_venue_defaults(&venue_cfg);
  venue_cfg.seed = seed;
  if (symbols > 0) venue_cfg.symbols = (unsigned)symbols;
}

static sfh_venue_t *the_venue(void) {
  if (!venue_started) {
    venue = sfh_venue_new(&venue_cfg);
    venue_started = 1;
  }
  return venue;
}

int sfh_dpi_venue_knob(const char *name, unsigned long long value) {
  if (venue_started) return sfh_venue_knob(venue, name, value);
  return sfh_venue_cfg_knob(&venue_cfg, name, value);
}

void sfh_dpi_venue_start(void) { (void)the_venue(); }

int sfh_dpi_venue_apb_count(void) { return (int)sfh_venue_apb_count(the_venue()); }

void sfh_dpi_venue_apb_get(int index, unsigned *addr, unsigned *data) {
  uint32_t a, d;
  sfh_venue_apb_get(the_venue(), (unsigned)index, &a, &d);
  *addr = a;
  *data = d;
}

unsigned sfh_dpi_venue_locator(int symbol) { return sfh_venue_locator(the_venue(), (unsigned)symbol); }

void sfh_dpi_venue_line_beat(int line, unsigned long long cycle, unsigned long long *tdata, unsigned char *tkeep, svBit *tvalid, svBit *tlast, svBit *tuser) {
  uint64_t d;
  uint8_t k;
  int v, l, u;
  sfh_venue_line_beat(the_venue(), line, cycle, &d, &k, &v, &l, &u);
  *tdata = d;
  *tkeep = k;
  *tvalid = (svBit)v;
  *tlast = (svBit)l;
  *tuser = (svBit)u;
}

void sfh_dpi_venue_set_limit(unsigned long long frames) { sfh_venue_set_limit(the_venue(), frames); }

void sfh_dpi_venue_plan(unsigned long long frame, int plan, int corrupt_kind) { sfh_venue_plan(the_venue(), frame, plan, corrupt_kind); }

void sfh_dpi_venue_session_at(unsigned long long frame, unsigned long long session, unsigned long long first_seq) { sfh_venue_session_at(the_venue(), frame, session, first_seq); }

unsigned long long sfh_dpi_venue_frames(void) { return sfh_venue_frames(the_venue()); }

unsigned long long sfh_dpi_venue_next_seq(void) { return sfh_venue_next_seq(the_venue()); }

int sfh_dpi_venue_idle(void) { return sfh_venue_idle(the_venue()); }

int sfh_dpi_venue_offer_to_model(int *line, int *verdict, unsigned long long *cycle) {
  static uint8_t buf[2048];
  static sfh_frame_t fr;
  size_t len;
  int fcs_bad, snap;
  uint64_t c;

  if (!sfh_venue_pop_offered(the_venue(), line, buf, &len, &fcs_bad, &snap, &c)) return 0;
  *verdict = sfh_model_frame(the_model(), *line, buf, len, fcs_bad, snap, &fr);
  last_frame[*line] = fr;
  *cycle = c;
  return 1;
}

int sfh_dpi_venue_build_retx(unsigned long long first, unsigned count, int max_msgs) { return sfh_venue_build_retx(the_venue(), first, count, (unsigned)max_msgs); }

int sfh_dpi_venue_build_retx_session(unsigned long long session, unsigned long long first, unsigned count, int max_msgs) {
  return sfh_venue_build_retx_session(the_venue(), session, first, count, (unsigned)max_msgs);
}

int sfh_dpi_venue_build_exact(int line, unsigned long long session, unsigned long long first, unsigned count) {
  return sfh_venue_build_exact(the_venue(), line, session, first, count);
}

int sfh_dpi_venue_build_snapshot(int first_symbol, int n_symbols, unsigned long long as_of, int max_records) {
  unsigned syms[4096];
  int i, n = n_symbols > 4096 ? 4096 : n_symbols;
  for (i = 0; i < n; i++) syms[i] = (unsigned)(first_symbol + i) & 4095u;
  return sfh_venue_build_snapshot(the_venue(), syms, (unsigned)n, as_of, (unsigned)max_records);
}

int sfh_dpi_venue_r_peek(unsigned long long *tdata, unsigned char *tkeep, svBit *tlast, svBitVecVal *tuser) {
  uint64_t d;
  uint8_t k;
  int l, u, rc;
  rc = sfh_venue_r_peek(the_venue(), &d, &k, &l, &u);
  *tdata = d;
  *tkeep = k;
  *tlast = (svBit)l;
  tuser[0] = (svBitVecVal)u;
  return rc;
}

void sfh_dpi_venue_r_next(unsigned long long cycle) { sfh_venue_r_next(the_venue(), cycle); }

void sfh_dpi_venue_r_corrupt_next(int kind) { sfh_venue_r_corrupt_next(the_venue(), kind); }

unsigned sfh_dpi_venue_injected(int line, int kind) { return sfh_venue_injected(the_venue(), line, kind); }

void sfh_dpi_venue_frame_symbol(unsigned long long frame, int symbol) { sfh_venue_frame_symbol(the_venue(), frame, (unsigned)symbol); }

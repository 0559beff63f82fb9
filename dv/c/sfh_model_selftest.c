#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sfh_model.h"
#include "sfh_venue.h"

static unsigned passed, failed;
static uint64_t rng_state = 0x853C49E6748FEA9Bull;

static uint64_t rnd(void) {
  uint64_t z = (rng_state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static void check(int ok, const char *name, const char *detail) {
  if (ok) {
    passed++;
    printf("PASS %s\n", name);
  } else {
    failed++;
    printf("FAIL %s: %s\n", name, detail);
  }
}

static void exp_tables(sfh_exp_t *e, double tau) {
  int j, n;
  for (j = 0; j < 3; j++)
    for (n = 0; n < 1024; n++) e->e[j][n] = (uint32_t)floor(16777216.0 * exp(-(double)n * ldexp(1.0, 10 * j) / tau) + 0.5);
}

static void test_recip(void) {
  unsigned i, bad = 0;
  char why[96] = "";
  for (i = 0; i < 1024; i++) {
    double want = floor(134217728.0 / (2049.0 + 2.0 * i) + 0.5);
    if (sfh_model_recip(i) != (uint16_t)want || want > 65535.0) {
      if (!bad) snprintf(why, sizeof why, "index %u gives %u, expected %.0f", i, sfh_model_recip(i), want);
      bad++;
    }
  }
  check(!bad, "recip_table", why);
}

static double micro_double(uint32_t b, uint32_t a, uint32_t qb, uint32_t qa) {
  return 65536.0 * ((double)b + ((double)a - (double)b) * (double)qb / ((double)qb + (double)qa));
}

static void test_microprice(void) {
  unsigned i, bad = 0, order = 0;
  char why[160] = "";
  double worst = 0;
  static const uint32_t edge_sizes[] = {1, 2, 3, 0x7FFFFFFFu, 0x80000000u, 0xFFFFFFFFu, 1000, 65535, 65536};

  for (i = 0; i < 2000000; i++) {
    uint32_t b, a, qb, qa;
    uint64_t x;
    double want, err, tol;
    if (i < 81) {
      qb = edge_sizes[i % 9];
      qa = edge_sizes[i / 9];
      b = 10000;
      a = 10005;
    } else {
      b = (uint32_t)rnd();
      a = i & 1 ? b + (uint32_t)(rnd() % 1000) : (uint32_t)rnd();
      if (a < b && (i & 2)) { uint32_t t = a; a = b; b = t; }
      qb = 1 + (uint32_t)(rnd() >> (33 + rnd() % 31));
      qa = 1 + (uint32_t)(rnd() >> (33 + rnd() % 31));
    }
    x = sfh_model_microprice(b, a, qb, qa);
    want = micro_double(b, a, qb, qa);
    err = fabs((double)x - want);
    /* the weight has 24 fraction bits and the newton step leaves about 2^-22 relative */
    tol = fabs((double)a - (double)b) * 65536.0 * ldexp(1.0, -21) + 1.0;
    if (err / (fabs((double)a - (double)b) + 1) > worst) worst = err / (fabs((double)a - (double)b) + 1);
    if (err > tol) {
      if (!bad) snprintf(why, sizeof why, "b %u a %u qb %u qa %u gives %llu, double %.1f", b, a, qb, qa, (unsigned long long)x, want);
      bad++;
    }
    if (a >= b && (x < ((uint64_t)b << 16) || x > ((uint64_t)a << 16))) order++;
  }
  check(!bad, "microprice_vs_double", why);
  check(!order, "microprice_between_bid_and_ask", "value outside the spread");
}

static void test_alpha(void) {
  sfh_exp_t e;
  unsigned i, bad = 0;
  char why[128] = "";
  static const double taus[] = {50.0, 5000.0, 50000.0, 1.0e6, 1.0e8};
  unsigned t;

  for (t = 0; t < 5; t++) {
    exp_tables(&e, taus[t]);
    for (i = 0; i < 200000; i++) {
      uint32_t dt = i < 4096 ? i : (uint32_t)(rnd() >> (34 + rnd() % 30));
      uint32_t a = sfh_model_alpha(&e, 1, dt);
      double want = dt >= (1u << 30) ? 0.0 : 16777216.0 * exp(-(double)dt / taus[t]);
      if (fabs((double)a - want) > 2.5) {
        if (!bad) snprintf(why, sizeof why, "tau %.0f dt %u gives %u, double %.2f", taus[t], dt, a, want);
        bad++;
      }
    }
  }
  check(!bad, "alpha_vs_double", why);
  exp_tables(&e, 5000.0);
  check(sfh_model_alpha(&e, 0, 5) == 0 && sfh_model_alpha(&e, 1, 1u << 30) == 0 && sfh_model_alpha(&e, 1, 0) == 16777216u, "alpha_limits", "invalid tick, dt 2^30 or dt 0");
}

static void test_ewma(void) {
  unsigned i, bad = 0;
  char why[128] = "";
  for (i = 0; i < 1000000; i++) {
    uint64_t fv = rnd() & 0xFFFFFFFFFFFFull, x = rnd() & 0xFFFFFFFFFFFFull;
    uint32_t alpha = (uint32_t)(rnd() % 16777217u);
    uint64_t got = sfh_model_ewma(fv, 1, x, alpha);
    long double want = ((long double)alpha * fv + (16777216.0L - alpha) * x) / 16777216.0L;
    if (fabsl((long double)got - want) > 0.5L + 1e-6L) {
      if (!bad) snprintf(why, sizeof why, "fv %llu x %llu alpha %u gives %llu", (unsigned long long)fv, (unsigned long long)x, alpha, (unsigned long long)got);
      bad++;
    }
  }
  check(!bad, "ewma_vs_double", why);
  check(sfh_model_ewma(123, 0, 456, 9999) == 456, "ewma_first_observation", "invalid fv must take x");
}

/* 10^6 updates of one symbol against exact exp and an exact microprice */
static void test_accuracy(void) {
  sfh_exp_t e;
  sfh_state_t st;
  sfh_msg_t m;
  double fv_d = 0, worst = 0, tau = 50000.0, last_t = 0;
  int valid_d = 0, have_bid = 0, have_ask = 0;
  unsigned i;
  uint32_t tick = 0, bid = 20000, ask = 20002, bsz = 100, asz = 100;
  char why[128] = "";

  exp_tables(&e, tau);
  memset(&st, 0, sizeof st);
  for (i = 0; i < 1000000; i++) {
    double x_d;
    memset(&m, 0, sizeof m);
    tick += (uint32_t)(rnd() % 4 == 0 ? rnd() % 4 : rnd() % 2000);
    m.seq = i + 1;
    m.tick = tick;
    switch (rnd() % 3) {
      case 0:
        m.action = SFH_M_ACT_BID;
        bid = (uint32_t)(19990 + rnd() % 10);
        bsz = (uint32_t)(1 + rnd() % 5000);
        m.price = bid;
        m.size = bsz;
        x_d = micro_double(bid, ask, bsz, asz);
        have_bid = 1;
        break;
      case 1:
        m.action = SFH_M_ACT_ASK;
        ask = (uint32_t)(20001 + rnd() % 10);
        asz = (uint32_t)(1 + rnd() % 5000);
        m.price = ask;
        m.size = asz;
        x_d = micro_double(bid, ask, bsz, asz);
        have_ask = 1;
        break;
      default:
        m.action = SFH_M_ACT_TRADE;
        m.price = (uint32_t)(19995 + rnd() % 12);
        x_d = 65536.0 * m.price;
        break;
    }
    sfh_model_apply(&e, &st, &m);
    if (m.action != SFH_M_ACT_TRADE && !(have_bid && have_ask)) continue;
    if (!valid_d) fv_d = x_d;
    else {
      double a = exp(-((double)tick - last_t) / tau);
      fv_d = a * fv_d + (1 - a) * x_d;
    }
    valid_d = 1;
    last_t = tick;
    if (fabs((double)st.fv - fv_d) > worst) worst = fabs((double)st.fv - fv_d);
  }
  snprintf(why, sizeof why, "worst error %.3f price units over 2^-8", worst / 65536.0);
  check(worst <= 256.0, "accuracy_1e6_updates", why);
}

static void test_apply_rules(void) {
  sfh_exp_t e;
  sfh_state_t st, before;
  sfh_msg_t m;
  uint32_t words[9];
  int rec, ok = 1;

  exp_tables(&e, 5000.0);
  memset(&st, 0, sizeof st);
  memset(&m, 0, sizeof m);
  m.seq = 10;
  m.action = SFH_M_ACT_BID;
  m.price = 100;
  m.size = 5;
  m.tick = 1000;
  rec = sfh_model_apply(&e, &st, &m);
  ok &= rec == 1 && !st.fv_valid && !st.tick_valid && st.applied == 10;
  m.seq = 11;
  m.action = SFH_M_ACT_ASK;
  m.price = 104;
  m.size = 15;
  rec = sfh_model_apply(&e, &st, &m);
  ok &= rec == 1 && st.fv_valid && fabs((double)st.fv - micro_double(100, 104, 5, 15)) <= 1.0 && st.last_tick == 1000;
  check(ok, "apply_book_then_microprice", "one-sided book must give no observation, then the microprice");

  before = st;
  m.seq = 11;
  m.action = SFH_M_ACT_TRADE;
  m.price = 900;
  rec = sfh_model_apply(&e, &st, &m);
  check(rec == 0 && !memcmp(&before, &st, sizeof st), "apply_at_applied_point", "a message at the applied point must change nothing");

  m.seq = 12;
  m.action = SFH_M_ACT_NOOP;
  rec = sfh_model_apply(&e, &st, &m);
  check(rec == 1 && st.applied == 12 && st.fv == before.fv, "apply_noop_moves_point", "a no-op moves only the applied point");

  st.applied = 0x123456789ABCull;
  st.fv = 0xFEDCBA987654ull;
  sfh_model_state_pack(&st, words);
  sfh_model_state_unpack(words, &before);
  check(!memcmp(&before, &st, sizeof st) && ((words[272 / 32] >> (272 % 32)) & 1) == st.fv_valid, "state_pack_roundtrip", "pack and unpack differ");

  memset(&m, 0, sizeof m);
  m.seq = 500;
  m.price = 10;
  m.size = 0;
  m.ask_price = 12;
  m.ask_size = 3;
  m.tick = 77;
  check(sfh_model_snap(&st, &m) == 0 && !st.fv_valid && st.applied == 500 && st.tick_valid && st.last_tick == 77, "snapshot_one_sided", "a one-sided snapshot leaves fv invalid");
}

static void test_hedge(void) {
  int rv = 0, up, ok = 1;
  uint64_t ref = 0;
  ok &= sfh_model_hedge_rule(&rv, &ref, 1000, 10, &up) == 0 && rv && ref == 1000;
  ok &= sfh_model_hedge_rule(&rv, &ref, 1010, 10, &up) == 0 && ref == 1000;
  ok &= sfh_model_hedge_rule(&rv, &ref, 1011, 10, &up) == 1 && up == 1 && ref == 1011;
  ok &= sfh_model_hedge_rule(&rv, &ref, 1000, 10, &up) == 1 && up == 0 && ref == 1000;
  check(ok, "hedge_band", "reference, band edge and direction");
}

/* venue frames through the model decoder, and placement at full load */
static void test_venue_frames(void) {
  sfh_venue_cfg_t cfg;
  sfh_venue_t *v;
  sfh_model_t *m = sfh_model_new();
  static sfh_frame_t fr;
  static uint8_t buf[2048];
  unsigned i, bad_place = 0, counts[16] = {0};
  uint64_t cycle;
  int line, fcs, snap, mismatch = 0, decoded = 0;
  size_t len;
  char why[128] = "";

  sfh_venue_defaults(&cfg);
  cfg.symbols = 4096;
  cfg.seed = 7;
  v = sfh_venue_new(&cfg);
  for (i = 0; i < sfh_venue_apb_count(v); i++) {
    uint32_t a, d;
    sfh_venue_apb_get(v, i, &a, &d);
    sfh_model_apb_write(m, a, d);
  }
  for (i = 0; i < 4096; i++) {
    uint16_t s;
    if (!sfh_model_locate(m, sfh_venue_locator(v, i), &s) || s != i) bad_place++;
  }
  snprintf(why, sizeof why, "%u of 4096 locators not found", bad_place);
  check(!bad_place, "placement_full_load", why);

  /* corrupted lines: each kind must give its own counter */
  sfh_venue_knob(v, "corrupt_a_ppm", 300000);
  sfh_venue_knob(v, "loss_b_ppm", 0);
  sfh_venue_set_limit(v, 3000);
  for (cycle = 0; !sfh_venue_idle(v) && cycle < 10000000; cycle++) {
    uint64_t d;
    uint8_t k;
    int tv, tl, tu;
    sfh_venue_line_beat(v, 0, cycle, &d, &k, &tv, &tl, &tu);
    sfh_venue_line_beat(v, 1, cycle, &d, &k, &tv, &tl, &tu);
  }
  while (sfh_venue_pop_offered(v, &line, buf, &len, &fcs, &snap, &cycle)) {
    int verdict = sfh_model_frame(m, line, buf, len, fcs, snap, &fr);
    counts[verdict]++;
    if (line == 1 && verdict != 0) mismatch++;
    decoded++;
  }
  snprintf(why, sizeof why, "%d clean line B frames failed", mismatch);
  check(decoded > 4000 && !mismatch, "venue_clean_frames_good", why);
  for (i = 1; i <= 8; i++)
    if (i != 5 && !counts[i]) mismatch++;
  check(!mismatch && counts[5] > 0, "venue_corruption_counters", "a corruption kind never reached its counter");

  /* retransmission and snapshot frames */
  {
    uint64_t s;
    int frames = sfh_venue_build_retx(v, 5, 40, 6), got = 0, ok = 1, hr;
    unsigned sym;
    uint64_t val;
    for (cycle = 0; sfh_venue_r_peek(v, &s, (uint8_t *)buf, &line, &fcs); cycle++) sfh_venue_r_next(v, cycle);
    while (sfh_venue_pop_offered(v, &line, buf, &len, &fcs, &snap, &cycle)) {
      ok &= line == 2 && sfh_model_frame(m, line, buf, len, fcs, snap, &fr) == 0 && fr.first >= 5 && fr.first + fr.count <= 45;
      got++;
    }
    check(frames > 0 && got == frames && ok, "venue_retx_frames", "retransmission frames must decode good in range");
    ok = sfh_model_expect(m, 44, &hr, &sym, &val) == SFH_M_OK;
    check(ok, "reference_reaches_44", "in-order reference pending below 45");
  }
  sfh_venue_free(v);
  sfh_model_free(m);
}


/* recovery rules: a line A venue whose good frames and recovery frames all reach the model */
#define RIG_SEQS 8192

typedef struct {
  sfh_venue_t *v;
  sfh_model_t *m;
  uint64_t cycle;
  uint64_t hole_first[8], hole_end[8];
  unsigned holes;
  uint64_t end;
  sfh_msg_t msgs[RIG_SEQS];
  uint64_t snap_n;
  sfh_msg_t snap[4];
} rig_t;

static rig_t rig;
static sfh_frame_t rig_frame;

static void rig_new(rig_t *r, unsigned symbols, uint32_t seed) {
  sfh_venue_cfg_t cfg;
  unsigned i;
  memset(r, 0, sizeof *r);
  sfh_venue_defaults(&cfg);
  cfg.symbols = symbols;
  cfg.seed = seed;
  cfg.line_b_enable = 0;
  cfg.loss_a_ppm = cfg.loss_b_ppm = 0;
  cfg.heartbeat_ppm = 0;
  cfg.max_msgs = 12;
  r->v = sfh_venue_new(&cfg);
  r->m = sfh_model_new();
  for (i = 0; i < sfh_venue_apb_count(r->v); i++) {
    uint32_t a, d;
    sfh_venue_apb_get(r->v, i, &a, &d);
    sfh_model_apb_write(r->m, a, d);
  }
}

static void rig_offer(rig_t *r) {
  static uint8_t buf[2048];
  size_t len;
  unsigned i;
  int line, fcs, snap;
  uint64_t c;
  while (sfh_venue_pop_offered(r->v, &line, buf, &len, &fcs, &snap, &c)) {
    if (sfh_model_frame(r->m, line, buf, len, fcs, snap, &rig_frame) != 0 || !rig_frame.count) continue;
    if (snap) {
      for (i = 0; i < rig_frame.n_msgs; i++)
        if (rig_frame.first == r->snap_n && rig_frame.msgs[i].symbol < 4) r->snap[rig_frame.msgs[i].symbol] = rig_frame.msgs[i];
      continue;
    }
    for (i = 0; i < rig_frame.n_msgs; i++)
      if (rig_frame.msgs[i].seq < RIG_SEQS) r->msgs[rig_frame.msgs[i].seq] = rig_frame.msgs[i];
    if (line != 0) continue;
    if (r->end && rig_frame.first > r->end && r->holes < 8) {
      r->hole_first[r->holes] = r->end;
      r->hole_end[r->holes++] = rig_frame.first;
    }
    if (rig_frame.first + rig_frame.count > r->end) r->end = rig_frame.first + rig_frame.count;
  }
}

/* line A up to a number of source frames */
static void rig_run(rig_t *r, uint64_t frames) {
  sfh_venue_set_limit(r->v, frames);
  for (; !sfh_venue_idle(r->v) && r->cycle < 100000000; r->cycle++) {
    uint64_t d;
    uint8_t k;
    int tv, tl, tu;
    sfh_venue_line_beat(r->v, 0, r->cycle, &d, &k, &tv, &tl, &tu);
  }
  rig_offer(r);
}

static void rig_recovery(rig_t *r) {
  uint64_t d;
  uint8_t k;
  int tl, tu;
  while (sfh_venue_r_peek(r->v, &d, &k, &tl, &tu)) sfh_venue_r_next(r->v, r->cycle++);
  rig_offer(r);
}

static void rig_free(rig_t *r) {
  sfh_venue_free(r->v);
  sfh_model_free(r->m);
}

static uint32_t rig_late(rig_t *r, int snaps, uint32_t *due) {
  uint32_t late_fills, late_snaps, restores_due, undecided;
  sfh_model_recovery_counts(r->m, &late_fills, &late_snaps, &restores_due, &undecided);
  if (due) *due = restores_due + 1000 * undecided;
  return snaps ? late_snaps : late_fills;
}

/* records from a sequence number on, all symbols or one */
static unsigned rig_records(rig_t *r, uint64_t from, int symbol) {
  unsigned n = 0;
  uint64_t s, val;
  unsigned sym;
  int has;
  for (s = from; s < r->end; s++)
    if (sfh_model_expect(r->m, s, &has, &sym, &val) == SFH_M_OK && has && (symbol < 0 || (int)sym == symbol)) n++;
  return n;
}

static void test_restore_rules(void) {
  rig_t *r = &rig;
  static const unsigned all[4] = {0, 1, 2, 3}, two[1] = {2}, one[1] = {1};
  uint32_t due, late;
  uint64_t value, n, s, reached;
  int fv_valid, ok, rc;
  unsigned y, bad = 0, compared = 0;
  char why[160] = "";

  /* a lost range, then live messages of every symbol */
  rig_new(r, 4, 21);
  sfh_venue_plan(r->v, 10, SFH_V_PLAN_DROP, 0);
  rig_run(r, 60);
  ok = r->holes == 1 && sfh_model_lost(r->m, r->hole_first[0], r->hole_end[0] - r->hole_first[0]) == SFH_M_OK;
  check(ok, "lost_interval_reported", "the dropped frame must leave one hole that can be reported lost");
  if (!ok) {
    rig_free(r);
    return;
  }
  snprintf(why, sizeof why, "%u records below the lost interval, %u above it", rig_records(r, 1, -1) - rig_records(r, r->hole_end[0], -1),
           rig_records(r, r->hole_end[0], -1));
  check(rig_records(r, 1, -1) > 0 && rig_records(r, r->hole_end[0], -1) == 0, "stale_after_lost", why);

  /* one below the lost interval's end is late, at its end is accepted, a repeat is ignored */
  sfh_venue_build_snapshot(r->v, all, 4, r->hole_end[0] - 2, 4);
  rig_recovery(r);
  late = rig_late(r, 1, &due);
  check(late == 4 && due == 0, "snapshot_below_lost_late", "N below the last lost number must be late");
  n = r->hole_end[0] - 1;
  r->snap_n = n;
  sfh_venue_build_snapshot(r->v, all, 4, n, 4);
  sfh_venue_build_snapshot(r->v, two, 1, n + 5, 1);
  rig_recovery(r);
  late = rig_late(r, 1, &due);
  check(late == 5 && due == 4, "snapshot_at_lost_end_restores", "N at the last lost number must restore once per symbol");

  /* after the restore every message above n has its record, applied in order on the snapshot */
  ok = 1;
  for (y = 0; y < 4; y++) {
    sfh_state_t st;
    memset(&st, 0, sizeof st);
    rc = sfh_model_restore(r->m, y, n, &value, &fv_valid);
    if (rc != SFH_M_OK || r->snap[y].seq != n) ok = 0;
    sfh_model_snap(&st, &r->snap[y]);
    if (value != st.fv) bad++;
    for (s = n + 1; s < r->end && s < RIG_SEQS; s++) {
      int has;
      unsigned sym;
      uint64_t val;
      if (r->msgs[s].symbol != y || r->msgs[s].action == SFH_M_ACT_NOOP) continue;
      sfh_model_apply(sfh_model_exp(r->m), &st, &r->msgs[s]);
      if (sfh_model_expect(r->m, s, &has, &sym, &val) != SFH_M_OK || !has || val != st.fv) bad++;
      compared++;
    }
  }
  rig_late(r, 1, &due);
  check(ok && due == 0, "restore_records_accepted", "every predicted restore must be taken once");
  check(sfh_model_restore(r->m, 2, n + 5, &value, &fv_valid) != SFH_M_OK, "restore_not_predicted_refused", "a restore the block must have ignored is an error");
  snprintf(why, sizeof why, "%u of %u values above the snapshot differ", bad, compared);
  check(compared > 10 && !bad, "restore_applies_logged_messages", why);

  /* a late fill of the lost interval, and a duplicate that is not late */
  sfh_venue_build_retx(r->v, r->hole_first[0], (uint32_t)(r->hole_end[0] - r->hole_first[0]), 100);
  rig_recovery(r);
  late = rig_late(r, 0, NULL);
  sfh_venue_build_retx(r->v, r->hole_end[0] + 2, 3, 100);
  rig_recovery(r);
  check(late >= 1 && rig_late(r, 0, NULL) == late, "late_fill_counted", "a retransmission of a lost range is a late fill, a duplicate is not");

  /* far below the newest messages the replay buffer no longer holds the rows above N */
  rig_run(r, 1500);
  sfh_model_lost(r->m, r->end, 1);
  late = rig_late(r, 1, NULL);
  sfh_venue_build_snapshot(r->v, one, 1, r->end - 9000, 1);
  rig_recovery(r);
  check(r->end > 9000 + r->hole_end[0] && rig_late(r, 1, NULL) == late + 1, "snapshot_older_than_buffer_late", "N + 1 below H - 8192 must be late");

  /* N + 1 of the last sequence number does not wrap to zero */
  late = rig_late(r, 1, NULL);
  sfh_venue_build_snapshot(r->v, one, 1, UINT64_MAX, 1);
  rig_recovery(r);
  ok = rig_late(r, 1, &due) == late && due == 1;
  ok = ok && sfh_model_restore(r->m, 1, UINT64_MAX, &value, &fv_valid) == SFH_M_OK;
  check(ok, "snapshot_at_last_number_restores", "N = 2^64 - 1 is never older than the replay buffer");
  rig_free(r);

  /* a later gap lost while an earlier one is open: every symbol is stale from the earlier gap on */
  rig_new(r, 4, 22);
  sfh_venue_plan(r->v, 10, SFH_V_PLAN_DROP, 0);
  sfh_venue_plan(r->v, 20, SFH_V_PLAN_DROP, 0);
  rig_run(r, 40);
  ok = r->holes == 2 && sfh_model_lost(r->m, r->hole_first[1], r->hole_end[1] - r->hole_first[1]) == SFH_M_OK;
  if (ok) {
    sfh_venue_build_retx(r->v, r->hole_first[0], (uint32_t)(r->hole_end[0] - r->hole_first[0]), 100);
    rig_recovery(r);
    rc = sfh_model_advance(r->m, r->end, &reached);
    ok = rc == SFH_M_OK && rig_records(r, 1, -1) > 0 && rig_records(r, r->hole_first[0], -1) == 0;
  }
  check(ok, "lost_out_of_order_stale_from_commit_point", "a fill below an interval lost earlier must give no record");
  rig_free(r);

  /* a restore as of a number beyond a gap, then that gap lost: stale again whatever N */
  rig_new(r, 4, 23);
  sfh_venue_plan(r->v, 10, SFH_V_PLAN_DROP, 0);
  sfh_venue_plan(r->v, 30, SFH_V_PLAN_DROP, 0);
  rig_run(r, 40);
  ok = r->holes == 2 && sfh_model_lost(r->m, r->hole_first[0], r->hole_end[0] - r->hole_first[0]) == SFH_M_OK;
  n = r->end - 2;
  sfh_venue_build_snapshot(r->v, one, 1, n, 1);
  rig_recovery(r);
  ok = ok && sfh_model_restore(r->m, 1, n, &value, &fv_valid) == SFH_M_OK;
  ok = ok && sfh_model_lost(r->m, r->hole_first[1], r->hole_end[1] - r->hole_first[1]) == SFH_M_OK;
  rig_run(r, 60);
  check(ok && rig_records(r, r->hole_end[1], 1) == 0 && rig_records(r, n + 1, -1) == 0, "restored_symbol_stale_at_next_loss",
        "a lost interval below N must make the restored symbol stale");
  rig_free(r);
}

static void test_window_losses(void) {
  rig_t *r = &rig;
  uint64_t first;
  int ok;

  rig_new(r, 4, 24);
  sfh_venue_plan(r->v, 10, SFH_V_PLAN_DROP, 0);
  rig_run(r, 3000);
  ok = r->holes == 1 && r->end > r->hole_end[0] + 8200;
  check(ok, "window_rig", "line A must pass the dropped frame's end by more than 8,192");
  if (!ok) {
    rig_free(r);
    return;
  }
  first = r->end - 8193;

  check(sfh_model_lost(r->m, first, 40) == SFH_M_ERR_LOST_OFFERED && sfh_model_window_losses(r->m) == 0, "window_loss_above_open_gap_refused",
        "an older gap is open, so offered messages above it cannot be lost to the window limit");
  sfh_model_lost(r->m, r->hole_first[0], r->hole_end[0] - r->hole_first[0]);

  check(sfh_model_lost(r->m, first + 1, 40) == SFH_M_ERR_LOST_OFFERED && sfh_model_window_losses(r->m) == 0, "window_loss_inside_limit_refused",
        "no frame ends more than 8,192 past the interval's first number");
  check(sfh_model_lost(r->m, first, 40) == SFH_M_OK && sfh_model_window_losses(r->m) == 1, "window_loss_past_limit_accepted",
        "a frame ends 8,193 past the first number of the oldest gap");
  rig_free(r);
}

int main(void) {
  test_recip();
  test_microprice();
  test_alpha();
  test_ewma();
  test_apply_rules();
  test_hedge();
  test_accuracy();
  test_venue_frames();
  test_restore_rules();
  test_window_losses();
  printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sfh_model.h"
#include "sfh_venue.h"
#include "svdpi.h"

#define ITEM_WORDS 10
#define MAX_EPOCHS 8
#define NUM_GAPS 4
#define EXP_WRITES 3072
#define MAX_SYMS 4096
#define FILL_MAX 64

enum { CLASS_PROV = 0, CLASS_LIVE = 1, CLASS_POST = 2, CLASS_FILL = 3 };
enum { GAP_FREE = 0, GAP_REAL = 2, GAP_LOST = 3 };
enum { MK_FRAME_END = 1, MK_GAP_SET = 2, MK_SESSION = 3 };
enum { LINE_A = 0, LINE_B = 1, LINE_R = 2 };
enum { MODE_CUT = 0, MODE_VERIFIED = 1 };

/* item field positions, as SFH_ITEM_* */
enum {
  IT_KIND = 0,
  IT_CLASS = 1,
  IT_GAP = 4,
  IT_LINE = 6,
  IT_ACTION = 8,
  IT_FLAGS = 11,
  IT_SYM = 15,
  IT_SEQ = 27,
  IT_LOC = 91,
  IT_PRICE = 123,
  IT_SIZE = 155,
  IT_TICK = 187,
  IT_ASK_PRICE = 219,
  IT_ASK_SIZE = 251,
  IT_TICK_HIGH = 283,
  IT_MARKER = 27
};

typedef struct {
  uint64_t session;
  uint64_t first;
  unsigned n;
  size_t base;
} src_t;

typedef struct {
  uint32_t w[ITEM_WORDS];
  int idle;
  int tag;
} item_t;

typedef struct {
  int state;
  uint64_t first;
  uint64_t count;
} gap_t;

typedef struct {
  uint64_t first;
  uint64_t count;
} range_t;

typedef struct {
  uint64_t session;
  uint64_t start;
  uint64_t end;
  size_t src_lo;
  size_t src_hi;
  size_t cap;
  uint8_t *delivered;
  uint8_t *lost;
  uint8_t *known;
  uint8_t *noop;
  uint8_t *has;
  uint16_t *sym;
  uint64_t *value;
} epoch_t;

static sfh_model_t *model;
static sfh_venue_t *venue;
static src_t *src;
static size_t n_src, cap_src;
static sfh_msg_t *msgs;
static size_t n_msgs, cap_msgs;
static item_t *items;
static size_t n_items, cap_items;
static uint32_t exp_addr[EXP_WRITES], exp_data[EXP_WRITES];
static unsigned n_exp;

static gap_t gaps[NUM_GAPS];
static uint64_t expected;
static size_t next_src;
static int epoch;
static epoch_t ep[MAX_EPOCHS];
static int n_ep;
static int pace;
static int hold_gap;
static uint64_t rng;
static char err[512];
static int failed;

static sfh_state_t final_st[MAX_SYMS];
static int final_stale[MAX_SYMS];

/* helpers */

static void fail(const char *fmt, ...) {
  va_list ap;
  if (failed) return;
  failed = 1;
  va_start(ap, fmt);
  vsnprintf(err, sizeof err, fmt, ap);
  va_end(ap);
}

static uint64_t rnd(void) {
  uint64_t z = (rng += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static unsigned below(unsigned n) { return n ? (unsigned)(rnd() % n) : 0; }

static int chance(unsigned pct) { return below(100) < pct; }

static void put(uint32_t *w, unsigned lsb, unsigned width, uint64_t v) {
  unsigned i;
  for (i = 0; i < width; i++) {
    unsigned b = lsb + i;
    if ((v >> i) & 1) w[b / 32] |= 1u << (b % 32);
    else w[b / 32] &= ~(1u << (b % 32));
  }
}

static item_t *new_item(void) {
  item_t *it;
  if (n_items == cap_items) {
    cap_items = cap_items ? 2 * cap_items : 4096;
    items = (item_t *)realloc(items, cap_items * sizeof(item_t));
  }
  it = &items[n_items++];
  memset(it, 0, sizeof *it);
  it->idle = -1;
  return it;
}

static epoch_t *cur(void) { return &ep[epoch]; }

static uint8_t *grow(uint8_t *p, size_t old_cap, size_t cap) {
  p = (uint8_t *)realloc(p, cap);
  memset(p + old_cap, 0, cap - old_cap);
  return p;
}

static size_t ep_index(epoch_t *e, uint64_t seq) {
  size_t i = (size_t)(seq - e->start);
  if (seq < e->start) {
    fail("arbiter: sequence %llu below the epoch start %llu", (unsigned long long)seq, (unsigned long long)e->start);
    return 0;
  }
  if (i >= e->cap) {
    size_t cap = e->cap ? e->cap : 4096;
    while (cap <= i) cap *= 2;
    e->delivered = grow(e->delivered, e->cap, cap);
    e->lost = grow(e->lost, e->cap, cap);
    e->cap = cap;
  }
  return i;
}

/* source frames from the venue, in sequence order */

static void gen_frames(unsigned n_frames) {
  static uint8_t buf[2048];
  static sfh_frame_t fr;
  uint64_t cycle = 0;
  size_t len;
  int line, fcs_bad, snap;
  uint64_t c;
  unsigned i;

  sfh_venue_set_limit(venue, n_frames);
  while (n_src < n_frames && cycle < 100000000ull) {
    uint64_t d;
    uint8_t k;
    int v, l, u;
    sfh_venue_line_beat(venue, LINE_A, cycle++, &d, &k, &v, &l, &u);
    while (sfh_venue_pop_offered(venue, &line, buf, &len, &fcs_bad, &snap, &c)) {
      if (sfh_model_frame(model, line, buf, len, fcs_bad, snap, &fr) != 0) {
        fail("venue: frame %zu is not good in the model", n_src);
        return;
      }
      if (fr.n_msgs == 0) continue;
      if (n_src == cap_src) {
        cap_src = cap_src ? 2 * cap_src : 1024;
        src = (src_t *)realloc(src, cap_src * sizeof(src_t));
      }
      while (n_msgs + fr.n_msgs > cap_msgs) {
        cap_msgs = cap_msgs ? 2 * cap_msgs : 16384;
        msgs = (sfh_msg_t *)realloc(msgs, cap_msgs * sizeof(sfh_msg_t));
      }
      src[n_src].session = fr.session;
      src[n_src].first = fr.first;
      src[n_src].n = fr.n_msgs;
      src[n_src].base = n_msgs;
      for (i = 0; i < fr.n_msgs; i++) msgs[n_msgs++] = fr.msgs[i];
      n_src++;
    }
  }
  if (n_src < n_frames) fail("venue: only %zu of %u frames built", n_src, n_frames);
}

/* message of a sequence number of the current session */
static const sfh_msg_t *msg_at(uint64_t seq) {
  size_t lo = cur()->src_lo, hi = cur()->src_hi;
  while (lo < hi) {
    size_t mid = (lo + hi) / 2;
    const src_t *f = &src[mid];
    if (f->first + f->n <= seq) lo = mid + 1;
    else if (f->first > seq) hi = mid;
    else return &msgs[f->base + (seq - f->first)];
  }
  fail("arbiter: no source message for sequence %llu", (unsigned long long)seq);
  return &msgs[0];
}

/* items */

static void msg_item(const sfh_msg_t *m, int cls, int gap, int line, int first, int last) {
  item_t *it = new_item();
  unsigned flags = m->unknown_type | m->unknown_loc << 1 | last << 2 | first << 3;
  put(it->w, IT_KIND, 1, 0);
  put(it->w, IT_CLASS, 3, (uint64_t)cls);
  put(it->w, IT_GAP, 2, (uint64_t)gap);
  put(it->w, IT_LINE, 2, (uint64_t)line);
  put(it->w, IT_ACTION, 3, m->action);
  put(it->w, IT_FLAGS, 4, flags);
  put(it->w, IT_SYM, 12, m->symbol);
  put(it->w, IT_SEQ, 64, m->seq);
  put(it->w, IT_LOC, 32, m->locator);
  put(it->w, IT_PRICE, 32, m->price);
  put(it->w, IT_SIZE, 32, m->size);
  put(it->w, IT_TICK, 32, m->tick);
  put(it->w, IT_TICK_HIGH, 32, m->tick >> 32);
  put(it->w, IT_ASK_PRICE, 32, m->ask_price);
  put(it->w, IT_ASK_SIZE, 32, m->ask_size);
  if (pace >= 0) it->idle = pace;
}

static item_t *marker(unsigned kind) {
  item_t *it = new_item();
  put(it->w, IT_KIND, 1, 1);
  put(it->w, IT_MARKER, 4, kind);
  return it;
}

static void frame_end(int good, int cut, int line, unsigned count, uint64_t exp_after) {
  item_t *it = marker(MK_FRAME_END);
  put(it->w, IT_MARKER + 4, 1, (uint64_t)good);
  put(it->w, IT_MARKER + 5, 1, (uint64_t)cut);
  put(it->w, IT_MARKER + 6, 2, (uint64_t)line);
  put(it->w, IT_MARKER + 8, 16, count);
  put(it->w, IT_MARKER + 64, 64, exp_after);
}

static size_t gap_set(int id, int state, uint64_t first, uint64_t count) {
  item_t *it = marker(MK_GAP_SET);
  put(it->w, IT_MARKER + 4, 2, (uint64_t)id);
  put(it->w, IT_MARKER + 6, 2, (uint64_t)state);
  put(it->w, IT_MARKER + 8, 48, count);
  put(it->w, IT_MARKER + 64, 64, first);
  return n_items - 1;
}

static void session_marker(uint64_t session, uint64_t exp_low) {
  item_t *it = marker(MK_SESSION);
  put(it->w, IT_MARKER + 8, 48, exp_low);
  put(it->w, IT_MARKER + 64, 64, session);
}

/* arbiter state */

static int any_real(void) {
  int g;
  for (g = 0; g < NUM_GAPS; g++)
    if (gaps[g].state == GAP_REAL) return 1;
  return 0;
}

static int open_gaps(void) {
  int g, n = 0;
  for (g = 0; g < NUM_GAPS; g++) n += gaps[g].state == GAP_REAL;
  return n;
}

static int gap_of(uint64_t seq) {
  int g;
  for (g = 0; g < NUM_GAPS; g++)
    if (gaps[g].state == GAP_REAL && seq >= gaps[g].first && seq < gaps[g].first + gaps[g].count) return g;
  return -1;
}

static int free_entry(void) {
  int g;
  for (g = 0; g < NUM_GAPS; g++)
    if (gaps[g].state == GAP_FREE) return g;
  return -1;
}

static int oldest_gap(void) {
  int g, best = -1;
  for (g = 0; g < NUM_GAPS; g++)
    if (gaps[g].state == GAP_REAL && (best < 0 || gaps[g].first < gaps[best].first)) best = g;
  return best;
}

static void open_gap(uint64_t first, uint64_t count) {
  int g = free_entry();
  if (g < 0) {
    fail("arbiter: a fifth gap at %llu", (unsigned long long)first);
    return;
  }
  gaps[g].state = GAP_REAL;
  gaps[g].first = first;
  gaps[g].count = count;
  items[gap_set(g, GAP_REAL, first, count)].tag = hold_gap ? 2 : 0;
  hold_gap = 0;
}

static void mark_delivered(uint64_t seq) {
  size_t i = ep_index(cur(), seq);
  cur()->delivered[i] = 1;
}

static void corrupt_msg(sfh_msg_t *m, const unsigned *targets, unsigned n_targets, unsigned retarget_pct) {
  m->price ^= 1u + below(0xFFFu);
  m->size = 1u + below(5000);
  if (m->action != SFH_M_ACT_NOOP && n_targets && chance(retarget_pct)) m->symbol = (uint16_t)targets[below(n_targets)];
}

static const unsigned *bad_targets;
static unsigned n_bad_targets;
static unsigned bad_retarget_pct;

/* a source frame's messages and its good frame end */
static void good_frame(const src_t *f, int cls, int line, int cut) {
  unsigned i;
  for (i = 0; i < f->n; i++) msg_item(&msgs[f->base + i], cls, 0, line, i == 0, i + 1 == f->n);
  frame_end(1, cut, line, f->n, f->first + f->n);
}

/* a bad cut-through copy on line A, corrupted, or all no-ops with its first item tagged 3 */
static void bad_frame(const src_t *f, int noop) {
  unsigned i;
  for (i = 0; i < f->n; i++) {
    sfh_msg_t m = msgs[f->base + i];
    if (noop) m.action = SFH_M_ACT_NOOP;
    else corrupt_msg(&m, bad_targets, n_bad_targets, bad_retarget_pct);
    msg_item(&m, CLASS_PROV, 0, LINE_A, i == 0, i + 1 == f->n);
    if (noop && i == 0) items[n_items - 1].tag = 3;
  }
  frame_end(0, 1, LINE_A, f->n, f->first);
}

/* the next source frame, as a line frame reaches the message path */
static void deliver(int mode, int bad) {
  const src_t *f;
  unsigned i;

  if (failed) return;
  if (next_src >= n_src) {
    fail("arbiter: out of source frames");
    return;
  }
  f = &src[next_src++];
  if (f->session != cur()->session) {
    fail("arbiter: frame of another session without a session change");
    return;
  }
  if (f->first < expected) {
    fail("arbiter: frame at %llu below expected %llu", (unsigned long long)f->first, (unsigned long long)expected);
    return;
  }
  if (f->first > expected) open_gap(expected, f->first - expected);
  for (i = 0; i < f->n; i++) mark_delivered(f->first + i);

  if (any_real()) {
    good_frame(f, CLASS_POST, LINE_A, 0);
  } else if (mode == MODE_VERIFIED) {
    good_frame(f, CLASS_LIVE, chance(50) ? LINE_A : LINE_R, 0);
  } else if (bad) {
    bad_frame(f, 0);
    if (chance(50)) good_frame(f, CLASS_PROV, LINE_B, 1);
    else good_frame(f, CLASS_LIVE, LINE_R, 0);
  } else {
    good_frame(f, CLASS_PROV, LINE_A, 1);
  }
  expected = f->first + f->n;
}

static void drop(unsigned k) { next_src += k; }

/* one recovery frame over [a, b); only messages in open gaps are kept */
static int fill(uint64_t a, uint64_t b) {
  uint8_t keep[FILL_MAX];
  int gap_id[FILL_MAX];
  gap_t before[NUM_GAPS];
  unsigned i, n = (unsigned)(b - a), kept = 0, done = 0;
  int g;
  size_t first_set;

  if (failed || b <= a) return 0;
  if (n > FILL_MAX || b > expected) {
    fail("arbiter: fill [%llu, %llu) out of range", (unsigned long long)a, (unsigned long long)b);
    return 0;
  }
  memcpy(before, gaps, sizeof gaps);
  memset(keep, 0, sizeof keep);
  for (i = 0; i < n; i++) gap_id[i] = gap_of(a + i);

  /* per gap: close, shrink, split, or trim when no entry is free */
  for (g = 0; g < NUM_GAPS; g++) {
    uint64_t lo = 0, hi = 0, gf, ge;
    int any = 0;
    if (before[g].state != GAP_REAL) continue;
    for (i = 0; i < n; i++)
      if (gap_id[i] == g) {
        if (!any) lo = a + i;
        hi = a + i + 1;
        any = 1;
      }
    if (!any) continue;
    gf = before[g].first;
    ge = gf + before[g].count;
    if (lo > gf && hi < ge) {
      int nf = -1, k;
      for (k = 0; k < NUM_GAPS && nf < 0; k++)
        if (before[k].state == GAP_FREE && gaps[k].state == GAP_FREE) nf = k;
      if (nf < 0) {
        for (i = 0; i < n; i++)
          if (gap_id[i] == g) gap_id[i] = -1;
        continue;
      }
      gaps[g].count = lo - gf;
      gaps[nf].state = GAP_REAL;
      gaps[nf].first = hi;
      gaps[nf].count = ge - hi;
    } else if (lo == gf && hi == ge) {
      gaps[g].state = GAP_FREE;
    } else if (lo == gf) {
      gaps[g].first = hi;
      gaps[g].count = ge - hi;
    } else {
      gaps[g].count = lo - gf;
    }
  }
  for (i = 0; i < n; i++)
    if (gap_id[i] >= 0) keep[i] = 1, kept++;
  if (!kept) return 0;

  for (i = 0; i < n; i++) {
    if (!keep[i]) continue;
    msg_item(msg_at(a + i), CLASS_FILL, gap_id[i], LINE_R, done == 0, done + 1 == kept);
    mark_delivered(a + i);
    done++;
  }
  frame_end(1, 0, LINE_R, kept, expected);

  /* gap changes, the last one tagged 1 when no gap is left open */
  first_set = n_items;
  for (g = 0; g < NUM_GAPS; g++) {
    if (before[g].state != GAP_REAL) continue;
    if (gaps[g].state == GAP_FREE) gap_set(g, GAP_FREE, before[g].first, 0);
    else if (gaps[g].first != before[g].first || gaps[g].count != before[g].count) gap_set(g, GAP_REAL, gaps[g].first, gaps[g].count);
  }
  for (g = 0; g < NUM_GAPS; g++)
    if (before[g].state == GAP_FREE && gaps[g].state == GAP_REAL) gap_set(g, GAP_REAL, gaps[g].first, gaps[g].count);
  if (open_gaps() == 0 && n_items > first_set) items[n_items - 1].tag = 1;
  return (int)kept;
}

/* chunks of one gap range in a chosen order */
static void swap_chunks(range_t *chunks, unsigned i, unsigned j) {
  range_t t = chunks[i];
  chunks[i] = chunks[j];
  chunks[j] = t;
}

static void fill_chunks(range_t r, unsigned chunk_max, int order, unsigned skip_pct) {
  range_t chunks[4096];
  unsigned n = 0, i;
  uint64_t s = r.first;
  while (s < r.first + r.count && n < 4096) {
    uint64_t l = 1 + below(chunk_max);
    if (s + l > r.first + r.count) l = r.first + r.count - s;
    chunks[n].first = s;
    chunks[n].count = l;
    n++;
    s += l;
  }
  /* order 0 in order, 1 reverse, 2 shuffled */
  if (order == 1)
    for (i = 0; i < n / 2; i++) swap_chunks(chunks, i, n - 1 - i);
  if (order == 2)
    for (i = n; i > 1; i--) swap_chunks(chunks, i - 1, below(i));
  for (i = 0; i < n; i++) {
    if (skip_pct && chance(skip_pct)) continue;
    fill(chunks[i].first, chunks[i].first + chunks[i].count);
  }
}

/* every open gap, oldest first, in order */
static void fill_all(unsigned chunk_max) {
  int g;
  while (!failed && (g = oldest_gap()) >= 0) {
    uint64_t l = 1 + below(chunk_max);
    if (l > gaps[g].count) l = gaps[g].count;
    fill(gaps[g].first, gaps[g].first + l);
  }
}

static void lose_oldest(void) {
  int g = oldest_gap();
  size_t i;
  uint64_t s;
  if (g < 0 || failed) return;
  gap_set(g, GAP_LOST, gaps[g].first, gaps[g].count);
  if (sfh_model_lost(model, gaps[g].first, gaps[g].count) != SFH_M_OK) fail("model refused lost interval at %llu", (unsigned long long)gaps[g].first);
  for (s = gaps[g].first; s < gaps[g].first + gaps[g].count; s++) {
    i = ep_index(cur(), s);
    cur()->lost[i] = 1;
  }
  gaps[g].state = GAP_FREE;
}

/* expectations of one session, from the model's in-order reference */
static void finish_epoch(void) {
  epoch_t *e = cur();
  uint64_t s;
  size_t n = (size_t)(expected - e->start), i;

  if (failed) return;
  if (open_gaps()) {
    fail("arbiter: session ends with a gap open");
    return;
  }
  e->end = expected;
  ep_index(e, expected);
  e->known = (uint8_t *)calloc(n + 1, 1);
  e->noop = (uint8_t *)calloc(n + 1, 1);
  e->has = (uint8_t *)calloc(n + 1, 1);
  e->sym = (uint16_t *)calloc(n + 1, sizeof(uint16_t));
  e->value = (uint64_t *)calloc(n + 1, sizeof(uint64_t));
  for (s = e->start, i = 0; s < e->end; s++, i++) {
    int has;
    unsigned sym;
    uint64_t v;
    int rc;
    if (!e->delivered[i] && !e->lost[i]) {
      fail("arbiter: sequence %llu neither delivered nor lost", (unsigned long long)s);
      return;
    }
    rc = sfh_model_expect(model, s, &has, &sym, &v);
    if (rc != SFH_M_OK) {
      fail("model: no expectation for sequence %llu (code %d)", (unsigned long long)s, rc);
      return;
    }
    e->known[i] = e->delivered[i];
    if (e->delivered[i]) {
      const sfh_msg_t *m = msg_at(s);
      e->noop[i] = m->action == SFH_M_ACT_NOOP;
      e->sym[i] = m->symbol;
    }
    e->has[i] = (uint8_t)has;
    e->value[i] = v;
  }
}

static void begin_epoch(uint64_t session, uint64_t start) {
  epoch_t *e = &ep[n_ep];
  memset(e, 0, sizeof *e);
  e->session = session;
  e->start = start;
  e->src_lo = next_src;
  e->src_hi = next_src;
  while (e->src_hi < n_src && src[e->src_hi].session == session) e->src_hi++;
  epoch = n_ep++;
  ep_index(e, start);
}

static void session_change(void) {
  const src_t *f;
  uint64_t low;
  if (failed) return;
  if (next_src >= n_src || src[next_src].session == cur()->session) {
    fail("arbiter: no new session at frame %zu", next_src);
    return;
  }
  if (n_ep == MAX_EPOCHS) {
    fail("arbiter: too many sessions");
    return;
  }
  f = &src[next_src];
  while (open_gaps()) lose_oldest();
  low = f->first & 0xFFFFFFFFFFFFull;
  session_marker(f->session, low);
  finish_epoch();
  if (sfh_model_session(model, f->session, low) != SFH_M_OK) fail("model refused the session change");
  begin_epoch(f->session, f->first);
  expected = f->first;
}

/* symbols with a message in [a, b), marked in a table of MAX_SYMS */
static void symbols_in(uint64_t a, uint64_t b, uint8_t *mark) {
  uint64_t s;
  memset(mark, 0, MAX_SYMS);
  for (s = a; s < b; s++) {
    const sfh_msg_t *m = msg_at(s);
    if (m->action != SFH_M_ACT_NOOP) mark[m->symbol] = 1;
  }
}

/* symbols of the RTL build, the venue draws symbols 0 to symbols - 1 */
static unsigned sym_limit = MAX_SYMS;

void spc_arb_symbols(int n) { sym_limit = n < 1 ? 1 : n > MAX_SYMS ? MAX_SYMS : (unsigned)n; }

/* scenarios */

static void setup(unsigned seed, unsigned symbols, unsigned max_msgs) {
  sfh_venue_cfg_t cfg;
  unsigned i;
  uint32_t a, d;

  if (symbols > sym_limit) symbols = sym_limit;
  sfh_venue_defaults(&cfg);
  cfg.seed = seed;
  cfg.symbols = symbols;
  cfg.max_msgs = max_msgs;
  cfg.loss_a_ppm = cfg.loss_b_ppm = 0;
  cfg.drop_both_ppm = 0;
  cfg.corrupt_a_ppm = cfg.corrupt_b_ppm = 0;
  cfg.heartbeat_ppm = 0;
  cfg.idle_ppm = 0;
  cfg.line_b_enable = 0;
  cfg.first_seq = 1000 + (seed % 5000);
  venue = sfh_venue_new(&cfg);
  model = sfh_model_new();
  sfh_model_set_strict_lost(model, 0);
  for (i = 0; i < sfh_venue_apb_count(venue); i++) {
    sfh_venue_apb_get(venue, i, &a, &d);
    sfh_model_apb_write(model, a, d);
    if (a >= 0x1000 && a < 0x4000 && n_exp < EXP_WRITES) {
      exp_addr[n_exp] = a;
      exp_data[n_exp] = d;
      n_exp++;
    }
  }
}

static void start(unsigned frames) {
  gen_frames(frames);
  if (failed) return;
  begin_epoch(src[0].session, src[0].first);
  expected = src[0].first;
}

static void live(unsigned k, unsigned verified_pct, unsigned bad_pct) {
  unsigned i;
  for (i = 0; i < k && !failed; i++) {
    int mode = chance(verified_pct) ? MODE_VERIFIED : MODE_CUT;
    deliver(mode, mode == MODE_CUT && chance(bad_pct));
  }
}

/* drop k frames and deliver the next one, so the gap opens real */
static range_t gap(unsigned k) {
  range_t r;
  r.first = expected;
  r.count = 0;
  drop(k);
  if (next_src < n_src) r.count = src[next_src].first - r.first;
  deliver(MODE_CUT, 0);
  return r;
}

/* a gap of four frames after 20 live ones, left open for `behind` more */
static range_t lead_gap(unsigned frames, unsigned behind) {
  range_t r;
  start(frames);
  live(20, 0, 0);
  r = gap(4);
  live(behind, 0, 0);
  return r;
}

/* the lead gap filled in reverse pairs with no idle cycles, then live items 3 idle cycles apart */
static void paced_replay(unsigned frames, unsigned behind, unsigned after, unsigned verified_pct) {
  pace = 0;
  fill_chunks(lead_gap(frames, behind), 2, 1, 0);
  pace = 3;
  live(after, verified_pct, 0);
}

static void sc_cut_through(void) {
  start(400);
  live(380, 20, 15);
}

static void sc_gap_in_order(void) {
  range_t g;
  start(400);
  live(40, 10, 0);
  g = gap(3);
  live(60, 0, 0);
  fill_chunks(g, 4, 0, 0);
  live(40, 20, 5);
}

static void sc_gap_reverse_partial(void) {
  range_t g;
  start(400);
  live(40, 10, 0);
  g = gap(6);
  live(50, 0, 0);
  fill(g.first + g.count / 2, g.first + g.count / 2 + 2);
  fill_chunks(g, 3, 2, 50);
  live(30, 0, 0);
  fill_chunks(g, 5, 1, 0);
  live(60, 20, 5);
}

static void sc_walk_live(void) {
  fill_chunks(lead_gap(900, 300), 2, 1, 0);
  live(300, 30, 5);
}

static void sc_dr02(void) {
  range_t g1, g2;
  uint8_t in_g2[MAX_SYMS], mid[MAX_SYMS], after[MAX_SYMS];
  unsigned s, shared = 0;
  start(400);
  live(20, 0, 0);
  g1 = gap(3);
  live(25, 0, 0);
  g2 = gap(3);
  live(30, 0, 0);
  symbols_in(g2.first, g2.first + g2.count, in_g2);
  symbols_in(g1.first + g1.count, g2.first, mid);
  symbols_in(g2.first + g2.count, expected, after);
  for (s = 0; s < MAX_SYMS; s++) shared += in_g2[s] && mid[s] && after[s];
  if (!shared) fail("scenario: no symbol in both post-gap intervals and the later fill");
  fill_chunks(g2, 4, 1, 0);
  fill_chunks(g1, 4, 0, 0);
  live(60, 20, 5);
}

static unsigned targets[MAX_SYMS];

static void lagging_candidates(range_t g) {
  uint8_t in_gap[MAX_SYMS], post[MAX_SYMS];
  unsigned s;
  symbols_in(g.first, g.first + g.count, in_gap);
  symbols_in(g.first + g.count, expected, post);
  n_bad_targets = 0;
  for (s = 0; s < MAX_SYMS; s++)
    if (in_gap[s] && post[s]) targets[n_bad_targets++] = s;
  bad_targets = targets;
}

static void sc_dr06(void) {
  range_t g = lead_gap(900, 300);
  unsigned i;
  lagging_candidates(g);
  if (!n_bad_targets) fail("scenario: no symbol both in the gap and after it");
  bad_retarget_pct = 70;
  fill_chunks(g, 2, 1, 0);
  for (i = 0; i < 40 && !failed; i++) {
    deliver(MODE_CUT, 1);
    live(2, 0, 0);
  }
  bad_retarget_pct = 0;
  live(60, 20, 5);
}

static void sc_dr08(void) {
  range_t g;
  fill_chunks(lead_gap(900, 300), 2, 1, 0);
  hold_gap = 1;
  g = gap(2);
  live(120, 0, 0);
  fill_chunks(g, 3, 1, 0);
  live(80, 20, 5);
}

static void sc_lost_gap(void) {
  range_t g;
  start(400);
  live(40, 10, 5);
  g = gap(3);
  live(60, 0, 0);
  fill(g.first + g.count - 2, g.first + g.count);
  lose_oldest();
  live(60, 20, 5);
}

static void sc_session(void) {
  sfh_venue_session_at(venue, 60, 0x0000303030303032ull, 5000000);
  sfh_venue_session_at(venue, 123, 0x0000303030303033ull, 77);
  start(300);
  live(60, 10, 10);
  session_change();
  live(40, 10, 10);
  gap(2);
  live(20, 0, 0);
  session_change();
  live(40, 10, 10);
}

static void sc_random(void) {
  unsigned ops = 0;
  start(2600);
  live(1 + below(4), 25, 10);
  while (!failed && next_src + 40 < n_src && ops < 400) {
    unsigned r = below(100);
    int g;
    ops++;
    if (r < 35) live(1 + below(10), 25, 10);
    else if (r < 50 && open_gaps() < NUM_GAPS && expected - (oldest_gap() >= 0 ? gaps[oldest_gap()].first : expected) < 3000) gap(1 + below(3));
    else if (r < 75 && open_gaps()) {
      range_t open;
      unsigned skip, order, chunk_max;
      g = below(NUM_GAPS);
      while (gaps[g].state != GAP_REAL) g = (g + 1) % NUM_GAPS;
      open.first = gaps[g].first;
      open.count = gaps[g].count;
      /* drawn one by one in the order gcc evaluated them as call arguments, so a seed gives the
         same stimulus under any compiler */
      skip = chance(50) ? 40 : 0;
      order = below(3);
      chunk_max = 1 + below(6);
      fill_chunks(open, chunk_max, (int)order, skip);
    } else if (r < 82 && open_gaps()) fill_all(1 + below(8));
    else live(1 + below(4), 50, 0);
    if (open_gaps() && oldest_gap() >= 0 && expected - gaps[oldest_gap()].first > 4000) fill_all(8);
  }
  fill_all(8);
  live(20, 20, 5);
}

static void sc_replay_rate(void) { paced_replay(900, 500, 350, 100); }

/* one symbol, so the fill leaves a single chain of about 2,000 rows */
static void sc_replay_chain(void) { paced_replay(1100, 480, 420, 100); }

/* two symbols, each in nearly every frame, with cut-through frames at the line rate */
static void sc_busy_finish(void) { paced_replay(900, 300, 400, 0); }

/* two symbols with chains drained at the line rate, so an input item held for an empty slot or
   for out_accept has the other symbol's item waiting behind it */
static void sc_held_input(void) { paced_replay(700, 300, 200, 0); }

/* Two busy symbols walk far behind the input, and a second gap opens with one post-gap frame. The
   frame's end waits until every running walk has read all its rows below the gap (tag 4), so the
   walks close at that end, read the post-gap rows first and end at the new gap, while the next
   frame's first message of a closing symbol waits at the input. */
static void sc_closing_gap(void) {
  range_t g;
  pace = 0;
  fill_chunks(lead_gap(1000, 300), 2, 1, 0);
  live(30, 0, 0);
  hold_gap = 1;
  g = gap(2);
  items[n_items - 1].tag = 4;
  live(200, 0, 0);
  fill_chunks(g, 3, 1, 0);
  pace = 3;
  live(100, 0, 0);
}

/* A bad cut-through frame whose messages are all no-ops, its first item tagged 3, then its good
   copy from line B or the recovery stream. */
static void deliver_noop_bad(void) {
  const src_t *f;
  if (failed) return;
  if (next_src >= n_src || any_real()) {
    fail("arbiter: no cut-through frame possible at %llu", (unsigned long long)expected);
    return;
  }
  f = &src[next_src];
  if (f->first != expected) {
    fail("arbiter: frame at %llu is not expected %llu", (unsigned long long)f->first, (unsigned long long)expected);
    return;
  }
  bad_frame(f, 1);
  deliver(chance(50) ? MODE_VERIFIED : MODE_CUT, 0);
}

/* all-no-op bad frames with no gap, then each one right after the last gap has closed, slowly
   enough that the scan can end inside it */
static void sc_noop_cut(void) {
  range_t g;
  unsigned i;
  start(800);
  live(10, 0, 0);
  for (i = 0; i < 10 && !failed; i++) {
    deliver_noop_bad();
    live(1 + below(3), 20, 10);
  }
  for (i = 0; i < 8 && !failed; i++) {
    g = gap(1 + below(3));
    live(10 + below(30), 0, 0);
    fill_chunks(g, 4, (int)below(3), 0);
    pace = 6;
    deliver_noop_bad();
    pace = -1;
    live(5 + below(10), 20, 10);
  }
  live(20, 20, 5);
}

/* DPI */

static const struct {
  const char *name;
  unsigned symbols;
  void (*run)(void);
} scenarios[] = {
    {"cut_through", 64, sc_cut_through},
    {"gap_in_order", 64, sc_gap_in_order},
    {"gap_reverse_partial", 32, sc_gap_reverse_partial},
    {"walk_live", 8, sc_walk_live},
    {"dr02_reverse_fill", 16, sc_dr02},
    {"dr06_bad_append", 16, sc_dr06},
    {"dr08_gap_in_walk", 16, sc_dr08},
    {"lost_gap", 64, sc_lost_gap},
    {"session_change", 64, sc_session},
    {"replay_rate", 32, sc_replay_rate},
    {"replay_chain", 1, sc_replay_chain},
    {"busy_finish", 2, sc_busy_finish},
    {"dr41_held_input", 2, sc_held_input},
    {"dr41_closing_gap", 2, sc_closing_gap},
    {"noop_cut_bad", 16, sc_noop_cut},
};

int spc_arb_build(const char *test, unsigned seed) {
  unsigned s;
  int rc;
  pace = -1;
  rng = 0x5EED0000ull ^ ((uint64_t)seed << 20) ^ seed;
  if (!strcmp(test, "random")) {
    static const unsigned sym_choice[4] = {8, 32, 200, 4096};
    rng ^= 0x1234;
    s = sym_choice[below(4)];
    setup(seed, s, 1 + below(12));
    sc_random();
  } else {
    for (s = 0; s < sizeof scenarios / sizeof scenarios[0]; s++)
      if (!strcmp(test, scenarios[s].name)) break;
    if (s < sizeof scenarios / sizeof scenarios[0]) {
      setup(seed, scenarios[s].symbols, 8);
      scenarios[s].run();
    } else {
      fail("unknown test %s", test);
    }
  }
  if (!failed) finish_epoch();
  if (!failed) {
    for (s = 0; s < MAX_SYMS; s++) sfh_model_symbol(model, s, &final_st[s], &final_stale[s]);
  }
  rc = failed ? 1 : 0;
  return rc;
}

const char *spc_arb_error(void) { return err; }

int spc_arb_item_count(void) { return (int)n_items; }

void spc_arb_item(int i, svBitVecVal *data, int *idle, int *tag) {
  unsigned k;
  const item_t *it = &items[i >= 0 && (size_t)i < n_items ? i : 0];
  for (k = 0; k < ITEM_WORDS; k++) data[k] = it->w[k];
  *idle = it->idle;
  *tag = it->tag;
}

int spc_arb_exp_count(void) { return (int)n_exp; }

void spc_arb_exp_get(int i, int *table, int *addr, int *data) {
  *table = (int)(exp_addr[i] >> 12) - 1;
  *addr = (int)((exp_addr[i] & 0xFFFu) >> 2);
  *data = (int)exp_data[i];
}

int spc_arb_epochs(void) { return n_ep; }

unsigned long long spc_arb_epoch_start(int e) { return ep[e].start; }

unsigned long long spc_arb_epoch_end(int e) { return ep[e].end; }

/* what the model says about one sequence number of a session */
int spc_arb_expect(int e, unsigned long long seq, int *known, int *noop, int *has, int *sym, unsigned long long *value) {
  epoch_t *x;
  size_t i;
  *known = *noop = *has = *sym = 0;
  *value = 0;
  if (e < 0 || e >= n_ep) return -1;
  x = &ep[e];
  if (seq < x->start || seq >= x->end) return -1;
  i = (size_t)(seq - x->start);
  *known = x->known[i];
  *noop = x->noop[i];
  *has = x->has[i];
  *sym = x->sym[i];
  *value = x->value[i];
  return 0;
}

/* committed value of a symbol before a sequence number: the last message record the model has for it */
int spc_arb_before(int e, int sym, unsigned long long limit, unsigned long long *seq, unsigned long long *value) {
  epoch_t *x;
  uint64_t s;
  *seq = 0;
  *value = 0;
  if (e < 0 || e >= n_ep) return -1;
  x = &ep[e];
  if (limit > x->end) limit = x->end;
  for (s = limit; s > x->start; s--) {
    size_t i = (size_t)(s - 1 - x->start);
    if (x->known[i] && x->has[i] && x->sym[i] == sym) {
      *seq = s - 1;
      *value = x->value[i];
      return 1;
    }
  }
  return 0;
}

void spc_arb_final(int sym, int *stale, unsigned long long *applied, unsigned long long *value, int *fv_valid) {
  const sfh_state_t *st = &final_st[sym & (MAX_SYMS - 1)];
  *stale = final_stale[sym & (MAX_SYMS - 1)];
  *applied = st->applied;
  *value = st->fv;
  *fv_valid = st->fv_valid;
}

#include "sfh_venue.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "sfh_model.h"

#define HOT_SYMBOLS 4
#define HDR_LEN 20
#define IFG_CYCLES 3
#define MAX_FRAME_BYTES 1522

/* message type codes of the venue encoding */
#define TYPE_BID 0x42
#define TYPE_ASK 0x41
#define TYPE_SIDE 0x55
#define TYPE_TRADE 0x54
#define TYPE_SNAP 0x53
#define TYPE_UNKNOWN 0x5A
#define SIDE_BID 0x42
#define SIDE_ASK 0x53
#define COND_REGULAR 0x52
#define COND_OTHER 0x58

typedef struct {
  uint64_t session;
  uint64_t seq;
  uint64_t time;
  size_t off;
  uint16_t len;
} vmsg_t;

typedef struct {
  uint64_t seq;
  uint32_t bid, bid_size, ask, ask_size;
  uint64_t tick;
} vbook_t;

typedef struct {
  uint8_t *bytes;
  size_t len;
  int fcs_bad;
  int snapshot;
  uint64_t start;
  unsigned beats;
  unsigned pos;
} vframe_t;

typedef struct {
  vframe_t *items;
  size_t head, tail, cap;
} vqueue_t;

typedef struct {
  int line;
  uint8_t *bytes;
  size_t len;
  int fcs_bad;
  int snapshot;
  uint64_t cycle;
} voffer_t;

typedef struct {
  uint64_t frame, session, first_seq;
} vsession_t;

typedef struct {
  uint64_t session, first_seq;
  size_t base;
} vsess_hist_t;

typedef struct {
  uint32_t mid;
  uint32_t bid, bid_size, ask, ask_size;
  vbook_t *hist;
  size_t n_hist, cap_hist;
  size_t hist_base;
} vsym_t;

struct sfh_venue {
  sfh_venue_cfg_t cfg;
  uint64_t rng;

  uint32_t *locators;
  uint32_t *unknown_locators;
  vsym_t *syms;

  uint32_t *apb_addr, *apb_data;
  unsigned apb_n, apb_cap;

  uint8_t *pool;
  size_t pool_len, pool_cap;
  vmsg_t *msgs;
  size_t n_msgs, cap_msgs;
  vsess_hist_t sess[64];
  unsigned n_sess;

  uint64_t session;
  uint64_t next_seq;
  uint64_t time_ns;
  uint64_t frames;
  uint64_t limit;
  uint64_t next_start;
  uint16_t ip_id;

  uint16_t *plans;
  size_t n_plans;
  vsession_t *sess_events;
  unsigned n_sess_events, cap_sess_events;

  unsigned turn;
  int leading;
  int marked;
  int32_t *frame_syms;
  size_t n_frame_syms;
  int frame_symbol;
  unsigned walk_next;
  int resume;

  vqueue_t line_q[3];
  voffer_t *offers;
  size_t off_head, off_tail, off_cap;
  int r_corrupt;
  unsigned injected[3][SFH_V_CORRUPT_ALL];
  uint64_t now;
};

/* random numbers */

static uint64_t rnd(sfh_venue_t *v) {
  uint64_t z = (v->rng += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static unsigned rnd_below(sfh_venue_t *v, unsigned n) { return n ? (unsigned)(rnd(v) % n) : 0; }

static int chance(sfh_venue_t *v, unsigned ppm) { return rnd_below(v, 1000000u) < ppm; }

/* knobs */

void sfh_venue_defaults(sfh_venue_cfg_t *c) {
  memset(c, 0, sizeof *c);
  c->seed = 1;
  c->symbols = 64;
  c->unknown_syms = 8;
  c->session = 0x0000303030303031ull;
  c->first_seq = 1;
  c->max_payload = 1400;
  c->max_msgs = 8;
  c->min_msgs = 1;
  c->loss_a_ppm = 10000;
  c->loss_b_ppm = 10000;
  c->drop_both_ppm = 0;
  c->corrupt_a_ppm = 0;
  c->corrupt_b_ppm = 0;
  c->corrupt_mask = (1u << SFH_V_CORRUPT_KINDS) - 1;
  c->heartbeat_ppm = 10000;
  c->vlan_ppm = 300000;
  c->unknown_type_ppm = 5000;
  c->unknown_loc_ppm = 5000;
  c->cond_miss_ppm = 20000;
  c->lag_b = 100;
  c->idle_ppm = 300000;
  c->idle_max = 200;
  c->line_b_enable = 1;
  c->tau_ns = 50000;
  c->band = 4u << 16;
  c->hedge_en = 1;
  c->group = 3;
  c->group_ip = 0xE9360A01u;
  c->group_port = 26400;
}

int sfh_venue_cfg_knob(sfh_venue_cfg_t *c, const char *name, uint64_t value) {
  unsigned u = (unsigned)value;
  if (!strcmp(name, "seed")) c->seed = u;
  else if (!strcmp(name, "symbols")) c->symbols = u < 1 ? 1 : u > 4096 ? 4096 : u;
  else if (!strcmp(name, "unknown_syms")) c->unknown_syms = u > 256 ? 256 : u;
  else if (!strcmp(name, "session")) c->session = value;
  else if (!strcmp(name, "first_seq")) c->first_seq = value;
  else if (!strcmp(name, "max_payload")) c->max_payload = u < 64 ? 64 : u > 1400 ? 1400 : u;
  else if (!strcmp(name, "max_msgs")) c->max_msgs = u < 1 ? 1 : u;
  else if (!strcmp(name, "min_msgs")) c->min_msgs = u < 1 ? 1 : u;
  else if (!strcmp(name, "loss_a_ppm")) c->loss_a_ppm = u;
  else if (!strcmp(name, "loss_b_ppm")) c->loss_b_ppm = u;
  else if (!strcmp(name, "drop_both_ppm")) c->drop_both_ppm = u;
  else if (!strcmp(name, "corrupt_a_ppm")) c->corrupt_a_ppm = u;
  else if (!strcmp(name, "corrupt_b_ppm")) c->corrupt_b_ppm = u;
  else if (!strcmp(name, "corrupt_mask")) c->corrupt_mask = u;
  else if (!strcmp(name, "heartbeat_ppm")) c->heartbeat_ppm = u;
  else if (!strcmp(name, "vlan_ppm")) c->vlan_ppm = u;
  else if (!strcmp(name, "unknown_type_ppm")) c->unknown_type_ppm = u;
  else if (!strcmp(name, "unknown_loc_ppm")) c->unknown_loc_ppm = u;
  else if (!strcmp(name, "cond_miss_ppm")) c->cond_miss_ppm = u;
  else if (!strcmp(name, "lag_b")) c->lag_b = u > 400 ? 400 : u;
  else if (!strcmp(name, "idle_ppm")) c->idle_ppm = u;
  else if (!strcmp(name, "idle_max")) c->idle_max = u;
  else if (!strcmp(name, "line_b_enable")) c->line_b_enable = u;
  else if (!strcmp(name, "loss_exclusive")) c->loss_exclusive = u;
  else if (!strcmp(name, "hot_symbols")) c->hot_symbols = u > 4096 ? 4096 : u;
  else if (!strcmp(name, "hot_share_ppm")) c->hot_share_ppm = u > 1000000 ? 1000000 : u;
  else if (!strcmp(name, "mute_symbol")) c->mute_symbol = u;
  else if (!strcmp(name, "lead_symbol")) c->lead_symbol = u;
  else if (!strcmp(name, "round_robin")) c->round_robin = u;
  else if (!strcmp(name, "side_only")) c->side_only = u;
  else if (!strcmp(name, "symbol_walk")) c->symbol_walk = u;
  else if (!strcmp(name, "live_symbols")) c->live_symbols = u;
  else if (!strcmp(name, "calm_time")) c->calm_time = u;
  else if (!strcmp(name, "time_jump")) c->time_jump = value;
  else if (!strcmp(name, "long_idle")) c->long_idle = u;
  else if (!strcmp(name, "empty_ppm")) c->empty_ppm = u;
  else if (!strcmp(name, "lane_end_ppm")) c->lane_end_ppm = u;
  else if (!strcmp(name, "mark_frame")) c->mark_frame = u;
  else if (!strcmp(name, "no_ifg")) c->no_ifg = u;
  else if (!strcmp(name, "tau_ns")) c->tau_ns = u ? u : 1;
  else if (!strcmp(name, "band")) c->band = u;
  else if (!strcmp(name, "hedge_en")) c->hedge_en = u;
  else if (!strcmp(name, "group")) c->group = u & 7u;
  else if (!strcmp(name, "group_ip")) c->group_ip = u;
  else if (!strcmp(name, "group_port")) c->group_port = (uint16_t)u;
  else return -1;
  return 0;
}

/* knobs that shape traffic can change while it runs; the rest only before the start */
int sfh_venue_knob(sfh_venue_t *v, const char *name, uint64_t value) {
  static const char *const fixed[] = {"seed", "symbols", "unknown_syms", "session", "first_seq", "tau_ns", "band", "hedge_en", "group", "group_ip", "group_port"};
  unsigned i;
  for (i = 0; i < sizeof fixed / sizeof fixed[0]; i++)
    if (!strcmp(name, fixed[i])) return -1;
  /* after a pause the next frame starts at the next line beat asked for, not in the past */
  if (!strcmp(name, "resume")) {
    v->resume = value != 0;
    return 0;
  }
  return sfh_venue_cfg_knob(&v->cfg, name, value);
}

/* configuration writes */

static void apb(sfh_venue_t *v, uint32_t addr, uint32_t data) {
  if (v->apb_n == v->apb_cap) {
    v->apb_cap = v->apb_cap ? 2 * v->apb_cap : 1024;
    v->apb_addr = (uint32_t *)realloc(v->apb_addr, v->apb_cap * sizeof(uint32_t));
    v->apb_data = (uint32_t *)realloc(v->apb_data, v->apb_cap * sizeof(uint32_t));
  }
  v->apb_addr[v->apb_n] = addr;
  v->apb_data[v->apb_n] = data;
  v->apb_n++;
}

static uint32_t field_desc(unsigned offset, unsigned length) { return 1u << 9 | offset << 3 | (length - 1); }

static void type_entry(sfh_venue_t *v, unsigned t, unsigned code, unsigned action, int little, unsigned side_code, unsigned cond, const int *fields) {
  unsigned f;
  uint32_t base = 0x400u + 0x40u * t;
  apb(v, base, 1u << 31 | side_code << 16 | (unsigned)little << 11 | action << 8 | code);
  apb(v, base + 4, cond);
  for (f = 0; f < 8; f++)
    apb(v, base + 8 + 4 * f, fields[2 * f + 1] ? field_desc((unsigned)fields[2 * f], (unsigned)fields[2 * f + 1]) : 0);
}

/* field tables: offset and length per field, length 0 when disabled */
static const int layout_bid[16] = {2, 4, 6, 4, 10, 4, 14, 8, 0, 0, 0, 0, 0, 0, 0, 0};
static const int layout_ask[16] = {9, 4, 17, 4, 13, 4, 1, 8, 0, 0, 0, 0, 0, 0, 0, 0};
static const int layout_side[16] = {2, 4, 6, 4, 10, 4, 14, 8, 1, 1, 0, 0, 0, 0, 0, 0};
static const int layout_trade[16] = {2, 4, 6, 4, 10, 4, 14, 8, 0, 0, 0, 0, 0, 0, 1, 1};
static const int layout_snap[16] = {4, 4, 8, 4, 12, 4, 24, 8, 0, 0, 16, 4, 20, 4, 0, 0};

#define LEN_BID 22
#define LEN_ASK 21
#define LEN_SIDE 32
#define LEN_TRADE 22
#define LEN_SNAP 32
#define LEN_UNKNOWN 16

int sfh_venue_place(const uint32_t *keys, unsigned n, uint32_t *index_out) {
  static int32_t table[2][512][4];
  int32_t stash[128];
  unsigned i, b, s, w, n_stash = 0;
  uint64_t r = 0x2545F4914F6CDD1Dull;
  int ok = 0;

  memset(table, 0xFF, sizeof table);
  memset(stash, 0xFF, sizeof stash);
  for (i = 0; i < n; i++) {
    int32_t cur = (int32_t)i;
    int kick, placed = 0;
    for (kick = 0; kick < 64 && !placed; kick++) {
      unsigned sets[2];
      sets[0] = sfh_model_h0(keys[cur]);
      sets[1] = sfh_model_h1(keys[cur]);
      for (b = 0; b < 2 && !placed; b++)
        for (w = 0; w < 4 && !placed; w++)
          if (table[b][sets[b]][w] < 0) {
            table[b][sets[b]][w] = cur;
            placed = 1;
          }
      if (!placed) {
        /* relocate a random occupant to its other candidate place */
        int32_t out;
        r ^= r << 13, r ^= r >> 7, r ^= r << 17;
        b = (unsigned)(r & 1);
        w = (unsigned)((r >> 1) & 3);
        out = table[b][sets[b]][w];
        table[b][sets[b]][w] = cur;
        cur = out;
      }
    }
    if (!placed) {
      if (n_stash == 128) ok = -1;
      else stash[n_stash++] = cur;
    }
  }
  for (b = 0; b < 2; b++)
    for (s = 0; s < 512; s++)
      for (w = 0; w < 4; w++)
        if (table[b][s][w] >= 0) index_out[table[b][s][w]] = b << 11 | s << 2 | w;
  for (s = 0; s < n_stash; s++) index_out[stash[s]] = 1u << 23 | s << 16;
  return ok;
}

static void build_config(sfh_venue_t *v) {
  const sfh_venue_cfg_t *c = &v->cfg;
  uint32_t *index = (uint32_t *)malloc(c->symbols * sizeof(uint32_t));
  unsigned s, j, n;

  type_entry(v, 0, TYPE_BID, SFH_M_ACT_BID, 0, 0, 0, layout_bid);
  type_entry(v, 1, TYPE_ASK, SFH_M_ACT_ASK, 1, 0, 0, layout_ask);
  type_entry(v, 2, TYPE_SIDE, SFH_M_ACT_SIDE, 0, SIDE_BID, 0, layout_side);
  type_entry(v, 3, TYPE_TRADE, SFH_M_ACT_TRADE, 0, 0, COND_REGULAR, layout_trade);
  type_entry(v, 4, TYPE_SNAP, SFH_M_ACT_SNAPSHOT, 0, 0, 0, layout_snap);

  apb(v, 0x80u + 8 * c->group, c->group_ip);
  apb(v, 0x84u + 8 * c->group, 1u << 31 | c->group_port);

  if (sfh_venue_place(v->locators, c->symbols, index) == 0)
    for (s = 0; s < c->symbols; s++) {
      apb(v, 0x300, v->locators[s]);
      apb(v, 0x304, 1u << 31 | s);
      apb(v, 0x308, index[s]);
      apb(v, 0x30C, 1);
    }
  free(index);

  for (j = 0; j < 3; j++)
    for (n = 0; n < 1024; n++) {
      double e = floor(16777216.0 * exp(-(double)n * ldexp(1.0, 10 * (int)j) / c->tau_ns) + 0.5);
      apb(v, 0x1000u * (j + 1) + 4 * n, (uint32_t)e);
    }
  for (s = 0; s < c->symbols; s++) apb(v, 0x4000u + 4 * s, c->band);
  apb(v, 0x0004, 1u | (c->hedge_en ? 2u : 0u));
}

unsigned sfh_venue_apb_count(const sfh_venue_t *v) { return v->apb_n; }

void sfh_venue_apb_get(const sfh_venue_t *v, unsigned index, uint32_t *addr, uint32_t *data) {
  *addr = index < v->apb_n ? v->apb_addr[index] : 0;
  *data = index < v->apb_n ? v->apb_data[index] : 0;
}

uint32_t sfh_venue_locator(const sfh_venue_t *v, unsigned symbol) { return symbol < v->cfg.symbols ? v->locators[symbol] : 0; }

/* life */

static int key_used(const uint32_t *keys, unsigned n, uint32_t k) {
  unsigned i;
  for (i = 0; i < n; i++)
    if (keys[i] == k) return 1;
  return 0;
}

sfh_venue_t *sfh_venue_new(const sfh_venue_cfg_t *cfg) {
  sfh_venue_t *v = (sfh_venue_t *)calloc(1, sizeof *v);
  unsigned s;

  v->cfg = *cfg;
  v->rng = 0xA0761D6478BD642Full ^ ((uint64_t)cfg->seed << 17) ^ cfg->seed;
  v->locators = (uint32_t *)malloc((cfg->symbols + cfg->unknown_syms) * sizeof(uint32_t));
  for (s = 0; s < cfg->symbols + cfg->unknown_syms; s++) {
    uint32_t k;
    do k = (uint32_t)rnd(v);
    while (key_used(v->locators, s, k));
    v->locators[s] = k;
  }
  v->unknown_locators = v->locators + cfg->symbols;
  v->syms = (vsym_t *)calloc(cfg->symbols, sizeof(vsym_t));
  for (s = 0; s < cfg->symbols; s++) {
    vsym_t *y = &v->syms[s];
    y->mid = 5000 + rnd_below(v, 60000);
    y->bid = y->mid - 1 - rnd_below(v, 3);
    y->ask = y->mid + 1 + rnd_below(v, 3);
  }
  build_config(v);

  v->session = cfg->session;
  v->next_seq = cfg->first_seq;
  v->time_ns = 34200000000000ull + rnd_below(v, 1000000);
  v->sess[0].session = v->session;
  v->sess[0].first_seq = v->next_seq;
  v->sess[0].base = 0;
  v->n_sess = 1;
  v->next_start = 16;
  v->r_corrupt = -1;
  v->frame_symbol = -1;
  return v;
}

static void queue_free(vqueue_t *q) {
  size_t i;
  for (i = q->head; i < q->tail; i++) free(q->items[i % q->cap].bytes);
  free(q->items);
}

void sfh_venue_free(sfh_venue_t *v) {
  unsigned s, l;
  size_t i;
  if (!v) return;
  for (s = 0; s < v->cfg.symbols; s++) free(v->syms[s].hist);
  for (l = 0; l < 3; l++) queue_free(&v->line_q[l]);
  for (i = v->off_head; i < v->off_tail; i++) free(v->offers[i % v->off_cap].bytes);
  free(v->offers);
  free(v->syms);
  free(v->locators);
  free(v->apb_addr);
  free(v->apb_data);
  free(v->pool);
  free(v->msgs);
  free(v->plans);
  free(v->frame_syms);
  free(v->sess_events);
  free(v);
}

/* queues */

static void q_push(vqueue_t *q, vframe_t f) {
  if (q->tail - q->head == q->cap) {
    size_t cap = q->cap ? 2 * q->cap : 64, i;
    vframe_t *items = (vframe_t *)malloc(cap * sizeof(vframe_t));
    for (i = q->head; i < q->tail; i++) items[i - q->head] = q->items[i % q->cap];
    free(q->items);
    q->items = items;
    q->tail -= q->head;
    q->head = 0;
    q->cap = cap;
  }
  q->items[q->tail % q->cap] = f;
  q->tail++;
}

static vframe_t *q_head(vqueue_t *q) { return q->head < q->tail ? &q->items[q->head % q->cap] : NULL; }

static void offer_push(sfh_venue_t *v, int line, const vframe_t *f, uint64_t cycle) {
  voffer_t *o;
  if (v->off_tail - v->off_head == v->off_cap) {
    size_t cap = v->off_cap ? 2 * v->off_cap : 64, i;
    voffer_t *items = (voffer_t *)malloc(cap * sizeof(voffer_t));
    for (i = v->off_head; i < v->off_tail; i++) items[i - v->off_head] = v->offers[i % v->off_cap];
    free(v->offers);
    v->offers = items;
    v->off_tail -= v->off_head;
    v->off_head = 0;
    v->off_cap = cap;
  }
  o = &v->offers[v->off_tail % v->off_cap];
  o->line = line;
  o->bytes = (uint8_t *)malloc(f->len);
  memcpy(o->bytes, f->bytes, f->len);
  o->len = f->len;
  o->fcs_bad = f->fcs_bad;
  o->snapshot = f->snapshot;
  o->cycle = cycle;
  v->off_tail++;
}

int sfh_venue_pop_offered(sfh_venue_t *v, int *line, uint8_t *bytes, size_t *len, int *fcs_bad, int *snapshot, uint64_t *cycle) {
  voffer_t *o;
  if (v->off_head == v->off_tail) return 0;
  o = &v->offers[v->off_head % v->off_cap];
  *line = o->line;
  memcpy(bytes, o->bytes, o->len);
  *len = o->len;
  *fcs_bad = o->fcs_bad;
  *snapshot = o->snapshot;
  *cycle = o->cycle;
  free(o->bytes);
  v->off_head++;
  return 1;
}

/* encoding helpers */

static void put_be(uint8_t *p, uint64_t x, unsigned n) {
  unsigned i;
  for (i = 0; i < n; i++) p[i] = (uint8_t)(x >> (8 * (n - 1 - i)));
}

static void put_le(uint8_t *p, uint64_t x, unsigned n) {
  unsigned i;
  for (i = 0; i < n; i++) p[i] = (uint8_t)(x >> (8 * i));
}

static void ip_checksum(uint8_t *ip) {
  uint32_t sum = 0;
  unsigned i;
  ip[10] = ip[11] = 0;
  for (i = 0; i < 20; i += 2) sum += (uint32_t)(ip[i] << 8 | ip[i + 1]);
  while (sum >> 16) sum = (sum & 0xFFFFu) + (sum >> 16);
  put_be(ip + 10, ~sum & 0xFFFFu, 2);
}

/* wraps a sequenced payload in ethernet, ipv4 and udp */
static vframe_t wrap(sfh_venue_t *v, const uint8_t *payload, size_t plen, int vlan, uint16_t port) {
  vframe_t f;
  size_t o = vlan ? 18 : 14, len = o + 28 + plen;
  uint8_t *b;

  memset(&f, 0, sizeof f);
  if (len < 60) len = 60;
  b = (uint8_t *)calloc(1, len);
  put_be(b, 0x01005E360A01ull, 6);
  put_be(b + 6, 0x020000A0B0C0ull, 6);
  if (vlan) {
    put_be(b + 12, 0x8100, 2);
    put_be(b + 14, 0x0064, 2);
  }
  put_be(b + o - 2, 0x0800, 2);
  b[o] = 0x45;
  put_be(b + o + 2, 28 + plen, 2);
  put_be(b + o + 4, v->ip_id++, 2);
  put_be(b + o + 6, 0x4000, 2);
  b[o + 8] = 64;
  b[o + 9] = 17;
  put_be(b + o + 12, 0x0A000001u, 4);
  put_be(b + o + 16, v->cfg.group_ip, 4);
  ip_checksum(b + o);
  put_be(b + o + 20, 40000, 2);
  put_be(b + o + 22, port, 2);
  put_be(b + o + 24, 8 + plen, 2);
  memcpy(b + o + 28, payload, plen);
  f.bytes = b;
  f.len = len;
  f.beats = (unsigned)((len + 7) / 8);
  return f;
}

static size_t seq_header(uint8_t *p, uint64_t session, uint64_t seq, unsigned count) {
  memset(p, ' ', 2);
  put_be(p + 2, session, 8);
  put_be(p + 10, seq, 8);
  put_be(p + 18, count, 2);
  return HDR_LEN;
}

/* message generation */

static void pool_add(sfh_venue_t *v, const uint8_t *body, uint16_t len, uint64_t seq) {
  vmsg_t *m;
  if (v->pool_len + len > v->pool_cap) {
    v->pool_cap = v->pool_cap ? 2 * v->pool_cap : 1u << 20;
    v->pool = (uint8_t *)realloc(v->pool, v->pool_cap);
  }
  if (v->n_msgs == v->cap_msgs) {
    v->cap_msgs = v->cap_msgs ? 2 * v->cap_msgs : 1u << 14;
    v->msgs = (vmsg_t *)realloc(v->msgs, v->cap_msgs * sizeof(vmsg_t));
  }
  m = &v->msgs[v->n_msgs++];
  m->session = v->session;
  m->seq = seq;
  m->time = v->time_ns;
  m->off = v->pool_len;
  m->len = len;
  memcpy(v->pool + v->pool_len, body, len);
  v->pool_len += len;
}

static void book_note(sfh_venue_t *v, unsigned s, uint64_t seq) {
  vsym_t *y = &v->syms[s];
  vbook_t *h;
  if (y->n_hist == y->cap_hist) {
    y->cap_hist = y->cap_hist ? 2 * y->cap_hist : 64;
    y->hist = (vbook_t *)realloc(y->hist, y->cap_hist * sizeof(vbook_t));
  }
  h = &y->hist[y->n_hist++];
  h->seq = seq;
  h->bid = y->bid;
  h->bid_size = y->bid_size;
  h->ask = y->ask;
  h->ask_size = y->ask_size;
  h->tick = v->time_ns;
}

static void advance_time(sfh_venue_t *v) {
  unsigned r;
  if (v->cfg.time_jump) {
    v->time_ns += v->cfg.time_jump;
    v->cfg.time_jump = 0;
  }
  if (v->cfg.calm_time) {
    v->time_ns += rnd_below(v, 4);
    return;
  }
  r = rnd_below(v, 100);
  if (r < 30) v->time_ns += rnd_below(v, 4);
  else if (r < 80) v->time_ns += 1 + (uint64_t)(-200.0 * log((rnd_below(v, 1000000) + 1) / 1000001.0));
  else if (r < 98) v->time_ns += rnd_below(v, 100000);
  /* idle steps of at most 2^22 ns keep a replayed message within 2^31 ticks of the newest one */
  else if (v->cfg.long_idle) v->time_ns += (uint64_t)rnd_below(v, 1u << 31) * (1 + rnd_below(v, 4));
  else v->time_ns += (uint64_t)rnd_below(v, 1u << 20) * (1 + rnd_below(v, 4));
}

/* the hot set takes its share exactly, the rest is spread over the other symbols */
static unsigned pick_symbol(sfh_venue_t *v) {
  const sfh_venue_cfg_t *c = &v->cfg;
  unsigned hot = c->hot_symbols < c->symbols ? c->hot_symbols : c->symbols;
  unsigned live = c->live_symbols && c->live_symbols < c->symbols ? c->live_symbols : c->symbols;
  if (v->frame_symbol >= 0) return (unsigned)v->frame_symbol % c->symbols;
  if (v->leading && c->lead_symbol && c->lead_symbol <= c->symbols) return c->lead_symbol - 1;
  if (c->round_robin) return v->turn++ % live;
  if (c->symbol_walk || c->live_symbols) {
    unsigned s;
    if (rnd_below(v, 100) < 30) return rnd_below(v, live < HOT_SYMBOLS ? live : HOT_SYMBOLS);
    if (!c->symbol_walk) return rnd_below(v, live);
    s = v->walk_next % live;
    v->walk_next = s + 1;
    return s;
  }
  if (!c->hot_symbols)
    return rnd_below(v, 100) < 30 ? rnd_below(v, c->symbols < HOT_SYMBOLS ? c->symbols : HOT_SYMBOLS) : rnd_below(v, c->symbols);
  if (hot == c->symbols) return rnd_below(v, hot);
  return chance(v, c->hot_share_ppm) ? rnd_below(v, hot) : hot + rnd_below(v, c->symbols - hot);
}

static uint16_t make_message(sfh_venue_t *v, uint8_t *b, uint64_t seq) {
  const sfh_venue_cfg_t *c = &v->cfg;
  unsigned s, kind;
  uint32_t loc, price, size;
  vsym_t *y;
  int unknown_loc;

  advance_time(v);
  if (c->empty_ppm && chance(v, c->empty_ppm)) return 0;
  if (chance(v, c->unknown_type_ppm) || v->marked == 1) {
    unsigned i;
    b[0] = TYPE_UNKNOWN;
    for (i = 1; i < LEN_UNKNOWN; i++) b[i] = (uint8_t)rnd(v);
    return LEN_UNKNOWN;
  }

  s = pick_symbol(v);
  if (c->mute_symbol && c->symbols > 1) {
    unsigned tries = 0;
    while (s == c->mute_symbol - 1 && tries++ < 64) s = pick_symbol(v);
    if (s == c->mute_symbol - 1) s = (s + 1) % c->symbols;
  }
  y = &v->syms[s];
  unknown_loc = chance(v, c->unknown_loc_ppm) || v->marked == 2;
  loc = unknown_loc ? (c->unknown_syms ? v->unknown_locators[rnd_below(v, c->unknown_syms)] : (uint32_t)rnd(v)) : v->locators[s];

  /* random walk of the mid */
  if (rnd_below(v, 4) == 0) {
    if (rnd_below(v, 2) && y->mid > 100) y->mid--;
    else if (y->mid < 0x7FFFFFF0u) y->mid++;
  }

  kind = rnd_below(v, 100);
  if (c->side_only) kind %= 80;
  size = rnd_below(v, 100) < 3 ? 0 : 1 + rnd_below(v, 1000);
  if (kind < 40) {
    price = y->mid - 1 - rnd_below(v, 3);
    if (!unknown_loc) {
      y->bid = price;
      y->bid_size = size;
      book_note(v, s, seq);
    }
    if (rnd_below(v, 2) && !c->side_only) {
      memset(b, 0, LEN_BID);
      b[0] = TYPE_BID;
      put_be(b + 2, loc, 4);
      put_be(b + 6, price, 4);
      put_be(b + 10, size, 4);
      put_be(b + 14, v->time_ns, 8);
      return LEN_BID;
    }
    memset(b, 0, LEN_SIDE);
    b[0] = TYPE_SIDE;
    b[1] = SIDE_BID;
    put_be(b + 2, loc, 4);
    put_be(b + 6, price, 4);
    put_be(b + 10, size, 4);
    put_be(b + 14, v->time_ns, 8);
    return LEN_SIDE;
  }
  if (kind < 80) {
    price = y->mid + 1 + rnd_below(v, 3);
    if (!unknown_loc) {
      y->ask = price;
      y->ask_size = size;
      book_note(v, s, seq);
    }
    if (rnd_below(v, 2) && !c->side_only) {
      memset(b, 0, LEN_ASK);
      b[0] = TYPE_ASK;
      put_le(b + 1, v->time_ns, 8);
      put_le(b + 9, loc, 4);
      put_le(b + 13, size, 4);
      put_le(b + 17, price, 4);
      return LEN_ASK;
    }
    memset(b, 0, LEN_SIDE);
    b[0] = TYPE_SIDE;
    b[1] = SIDE_ASK;
    put_be(b + 2, loc, 4);
    put_be(b + 6, price, 4);
    put_be(b + 10, size, 4);
    put_be(b + 14, v->time_ns, 8);
    return LEN_SIDE;
  }
  memset(b, 0, LEN_TRADE);
  b[0] = TYPE_TRADE;
  /* a foreign condition only on known locators, so the no-op is never also an unknown locator */
  b[1] = !unknown_loc && chance(v, c->cond_miss_ppm) ? COND_OTHER : COND_REGULAR;
  put_be(b + 2, loc, 4);
  put_be(b + 6, y->mid - 2 + rnd_below(v, 5), 4);
  put_be(b + 10, 1 + rnd_below(v, 500), 4);
  put_be(b + 14, v->time_ns, 8);
  return LEN_TRADE;
}

/* corruption */

static size_t ip_off(const vframe_t *f) { return f->bytes[12] == 0x81 && f->bytes[13] == 0x00 ? 18 : 14; }

static void corrupt(sfh_venue_t *v, vframe_t *f, int kind) {
  size_t o = ip_off(f), p = o + 28;
  unsigned total = (unsigned)(f->bytes[o + 2] << 8 | f->bytes[o + 3]);
  size_t end = o + total;

  switch (kind) {
    case SFH_V_CORRUPT_FCS:
      f->fcs_bad = 1;
      break;
    case SFH_V_CORRUPT_FLIP:
      f->bytes[rnd_below(v, (unsigned)f->len)] ^= (uint8_t)(1u << rnd_below(v, 8));
      f->fcs_bad = 1;
      break;
    case SFH_V_CORRUPT_TRUNC:
      f->len = p + rnd_below(v, (unsigned)(end - p));
      f->beats = (unsigned)((f->len + 7) / 8);
      break;
    case SFH_V_CORRUPT_IPHDR:
      f->bytes[o + 9] = 6;
      ip_checksum(f->bytes + o);
      break;
    case SFH_V_CORRUPT_CSUM:
      f->bytes[o + 10 + rnd_below(v, 2)] ^= (uint8_t)(1u << rnd_below(v, 8));
      break;
    case SFH_V_CORRUPT_UDPLEN:
      put_be(f->bytes + o + 24, (unsigned)(f->bytes[o + 24] << 8 | f->bytes[o + 25]) + 1 + rnd_below(v, 3), 2);
      break;
    case SFH_V_CORRUPT_MSGLEN: {
      size_t pos = p + HDR_LEN, pick;
      unsigned count = (unsigned)(f->bytes[p + 18] << 8 | f->bytes[p + 19]), i;
      if (count == 0) {
        put_be(f->bytes + p + 18, 1, 2);
        break;
      }
      pick = rnd_below(v, count);
      for (i = 0; i < pick; i++) pos += 2 + (unsigned)(f->bytes[pos] << 8 | f->bytes[pos + 1]);
      put_be(f->bytes + pos, end - pos - 2 + 1 + rnd_below(v, 200), 2);
      break;
    }
    case SFH_V_CORRUPT_COUNT: {
      unsigned count = (unsigned)(f->bytes[p + 18] << 8 | f->bytes[p + 19]);
      put_be(f->bytes + p + 18, count > 1 && rnd_below(v, 2) ? count - 1 : count + 1, 2);
      break;
    }
    case SFH_V_CORRUPT_GROUP:
      put_be(f->bytes + o + 22, (unsigned)(f->bytes[o + 22] << 8 | f->bytes[o + 23]) + 1, 2);
      break;
    case SFH_V_CORRUPT_ETHERTYPE:
      put_be(f->bytes + o - 2, rnd_below(v, 2) ? 0x86DD : 0x0806, 2);
      break;
    case SFH_V_CORRUPT_VERSION:
      f->bytes[o] = (uint8_t)(f->bytes[o] & 0x0F) | (rnd_below(v, 2) ? 0x60 : 0x50);
      ip_checksum(f->bytes + o);
      break;
    case SFH_V_CORRUPT_IHL:
      f->bytes[o] = (uint8_t)(0x40 | (rnd_below(v, 2) ? 4 : 6 + rnd_below(v, 10)));
      ip_checksum(f->bytes + o);
      break;
    case SFH_V_CORRUPT_FRAG:
      if (rnd_below(v, 2)) f->bytes[o + 6] |= 0x20;
      else put_be(f->bytes + o + 6, (unsigned)(f->bytes[o + 6] & 0xE0) << 8 | (1 + rnd_below(v, 0x1FFF)), 2);
      ip_checksum(f->bytes + o);
      break;
    case SFH_V_CORRUPT_SHORT: {
      /* ip and udp lengths stay consistent, so only the payload length check fails */
      unsigned keep = rnd_below(v, HDR_LEN);
      put_be(f->bytes + o + 2, 28 + keep, 2);
      put_be(f->bytes + o + 24, 8 + keep, 2);
      ip_checksum(f->bytes + o);
      f->len = p + keep < 60 ? 60 : p + keep;
      f->beats = (unsigned)((f->len + 7) / 8);
      break;
    }
    case SFH_V_CORRUPT_OVERSIZE: {
      size_t len = MAX_FRAME_BYTES + 1 + rnd_below(v, 64);
      f->bytes = (uint8_t *)realloc(f->bytes, len);
      memset(f->bytes + f->len, 0, len - f->len);
      f->len = len;
      f->beats = (unsigned)((f->len + 7) / 8);
      break;
    }
    case SFH_V_CORRUPT_SEQ: {
      uint64_t seq = 0;
      unsigned i, count = (unsigned)(f->bytes[p + 18] << 8 | f->bytes[p + 19]);
      for (i = 0; i < 8; i++) seq = seq << 8 | f->bytes[p + 10 + i];
      switch (rnd_below(v, 3)) {
        case 0:
          seq += 1ull << 20;
          break;
        case 1:
          seq += 8192 + 64 + rnd_below(v, 1024);
          count += 1;
          break;
        default:
          seq = seq > 5000 ? seq - 5000 : seq + (1ull << 32);
          count = 0xFFFF;
          break;
      }
      put_be(f->bytes + p + 10, seq, 8);
      put_be(f->bytes + p + 18, count & 0xFFFFu, 2);
      f->fcs_bad = 1;
      break;
    }
    default:
      break;
  }
}

/* the draw over the first nine kinds is kept as it was, so masks without header kinds give the same stimulus */
static int pick_kind(sfh_venue_t *v) {
  unsigned all = (1u << SFH_V_CORRUPT_ALL) - 1;
  unsigned mask = v->cfg.corrupt_mask & all;
  unsigned range = mask >> SFH_V_CORRUPT_KINDS ? SFH_V_CORRUPT_ALL : SFH_V_CORRUPT_KINDS;
  int k;
  if (!mask) return SFH_V_CORRUPT_FCS;
  do k = (int)rnd_below(v, range);
  while (!((mask >> k) & 1));
  return k;
}

static vframe_t copy_frame(const vframe_t *f) {
  vframe_t c = *f;
  c.bytes = (uint8_t *)malloc(f->len);
  memcpy(c.bytes, f->bytes, f->len);
  return c;
}

/* source frames */

static void build_frame(sfh_venue_t *v) {
  const sfh_venue_cfg_t *c = &v->cfg;
  uint8_t payload[1472];
  size_t plen;
  unsigned count = 0, i, s, plan = 0, kind = 0, want, low, longest;
  vframe_t f;
  int vlan = chance(v, c->vlan_ppm);
  int send[2], bad[2];
  uint64_t first;

  for (i = 0; i < v->n_sess_events; i++)
    if (v->sess_events[i].frame == v->frames) {
      v->session = v->sess_events[i].session;
      v->next_seq = v->sess_events[i].first_seq;
      for (s = 0; s < c->symbols; s++) v->syms[s].hist_base = v->syms[s].n_hist;
      if (v->n_sess < 64) {
        v->sess[v->n_sess].session = v->session;
        v->sess[v->n_sess].first_seq = v->next_seq;
        v->sess[v->n_sess].base = v->n_msgs;
        v->n_sess++;
      }
    }
  if (v->frames < v->n_plans) {
    plan = v->plans[v->frames] & 0xFFu;
    kind = v->plans[v->frames] >> 8;
  }
  v->frame_symbol = v->frames < v->n_frame_syms ? v->frame_syms[v->frames] : -1;

  first = v->next_seq;
  plen = HDR_LEN;
  low = c->min_msgs < c->max_msgs ? c->min_msgs : c->max_msgs;
  want = chance(v, c->heartbeat_ppm) ? 0 : low + rnd_below(v, c->max_msgs - low + 1);
  while (count < want) {
    uint8_t body[64];
    uint16_t len;
    v->leading = count == 0;
    v->marked = c->mark_frame && v->frames + 1 == c->mark_frame ? (int)count + 1 : 0;
    if (c->lane_end_ppm && chance(v, c->lane_end_ppm)) {
      /* the message ends on lane 7 of the beat where its prefix ends, or one or two beats later */
      size_t next = (vlan ? 18 : 14) + 28 + plen + 2;
      unsigned j;
      len = (uint16_t)((8 - next % 8) % 8 + 8 * rnd_below(v, 3));
      for (j = 0; j < len; j++) body[j] = (uint8_t)rnd(v);
      if (len) body[0] = TYPE_UNKNOWN;
    } else
      len = make_message(v, body, v->next_seq);
    v->leading = 0;
    v->marked = 0;
    if (plen + 2 + len > c->max_payload) break;
    put_be(payload + plen, len, 2);
    memcpy(payload + plen + 2, body, len);
    plen += 2 + len;
    pool_add(v, body, len, v->next_seq);
    v->next_seq++;
    count++;
  }
  v->frame_symbol = -1;
  seq_header(payload, v->session, first, count);
  f = wrap(v, payload, plen, vlan, c->group_port);

  /* per-line fate */
  send[0] = 1;
  send[1] = c->line_b_enable != 0;
  bad[0] = bad[1] = -1;
  switch (plan) {
    case SFH_V_PLAN_BOTH: break;
    case SFH_V_PLAN_A_ONLY: send[1] = 0; break;
    case SFH_V_PLAN_B_ONLY: send[0] = 0; break;
    case SFH_V_PLAN_DROP: send[0] = send[1] = 0; break;
    case SFH_V_PLAN_CORRUPT_A: bad[0] = (int)kind; break;
    case SFH_V_PLAN_CORRUPT_B: bad[1] = (int)kind; break;
    case SFH_V_PLAN_CORRUPT_BOTH: bad[0] = bad[1] = (int)kind; break;
    default:
      if (chance(v, c->drop_both_ppm)) send[0] = send[1] = 0;
      if (chance(v, c->loss_a_ppm)) send[0] = 0;
      if (chance(v, c->loss_b_ppm)) send[1] = 0;
      if (chance(v, c->corrupt_a_ppm)) bad[0] = pick_kind(v);
      if (chance(v, c->corrupt_b_ppm)) bad[1] = pick_kind(v);
      if (c->loss_exclusive && !send[0] && !send[1]) send[1] = c->line_b_enable != 0;
      break;
  }
  longest = f.beats;
  for (i = 0; i < 2; i++) {
    vframe_t lf;
    if (!send[i]) continue;
    lf = copy_frame(&f);
    if (bad[i] >= 0) corrupt(v, &lf, bad[i]);
    if (bad[i] >= 0 && bad[i] < SFH_V_CORRUPT_ALL) v->injected[i][bad[i]]++;
    if (lf.beats > longest) longest = lf.beats;
    lf.start = v->next_start + (i ? c->lag_b : 0);
    q_push(&v->line_q[i], lf);
  }
  /* an oversized copy is longer than the source frame, and the next frame waits for it */
  v->next_start += longest + (c->no_ifg ? 0 : IFG_CYCLES);
  if (chance(v, c->idle_ppm)) v->next_start += rnd_below(v, c->idle_max + 1);
  free(f.bytes);
  v->frames++;
}

void sfh_venue_line_beat(sfh_venue_t *v, int line, uint64_t cycle, uint64_t *tdata, uint8_t *tkeep, int *tvalid, int *tlast, int *tuser) {
  vqueue_t *q;
  vframe_t *f;
  unsigned i, beat;

  *tdata = 0;
  *tkeep = 0;
  *tvalid = *tlast = *tuser = 0;
  if (line < 0 || line > 1) return;
  if (cycle > v->now) v->now = cycle;
  if (v->resume) {
    if (v->next_start < cycle) v->next_start = cycle;
    v->resume = 0;
  }
  while (v->next_start <= cycle && (!v->limit || v->frames < v->limit)) build_frame(v);

  q = &v->line_q[line];
  while ((f = q_head(q)) && f->start + f->beats <= cycle) {
    free(f->bytes);
    q->head++;
  }
  if (!f || f->start > cycle) return;

  beat = (unsigned)(cycle - f->start);
  for (i = 0; i < 8 && 8 * beat + i < f->len; i++) {
    *tdata |= (uint64_t)f->bytes[8 * beat + i] << (8 * i);
    *tkeep |= (uint8_t)(1u << i);
  }
  *tvalid = 1;
  if (beat + 1 == f->beats) {
    *tlast = 1;
    *tuser = f->fcs_bad;
    offer_push(v, line, f, cycle);
  }
}

void sfh_venue_set_limit(sfh_venue_t *v, uint64_t frames) { v->limit = frames; }

void sfh_venue_plan(sfh_venue_t *v, uint64_t frame, int plan, int corrupt_kind) {
  if (frame > (1u << 24)) return;
  if (frame >= v->n_plans) {
    size_t n = (size_t)frame + 1024;
    v->plans = (uint16_t *)realloc(v->plans, n * sizeof(uint16_t));
    memset(v->plans + v->n_plans, 0, (n - v->n_plans) * sizeof(uint16_t));
    v->n_plans = n;
  }
  v->plans[frame] = (uint16_t)((plan & 0xFF) | (corrupt_kind & 0xFF) << 8);
}

void sfh_venue_session_at(sfh_venue_t *v, uint64_t frame, uint64_t session, uint64_t first_seq) {
  if (v->n_sess_events == v->cap_sess_events) {
    v->cap_sess_events = v->cap_sess_events ? 2 * v->cap_sess_events : 8;
    v->sess_events = (vsession_t *)realloc(v->sess_events, v->cap_sess_events * sizeof(vsession_t));
  }
  v->sess_events[v->n_sess_events].frame = frame;
  v->sess_events[v->n_sess_events].session = session;
  v->sess_events[v->n_sess_events].first_seq = first_seq;
  v->n_sess_events++;
}

uint64_t sfh_venue_frames(const sfh_venue_t *v) { return v->frames; }

uint64_t sfh_venue_next_seq(const sfh_venue_t *v) { return v->next_seq; }

int sfh_venue_idle(const sfh_venue_t *v) {
  return v->limit && v->frames >= v->limit && v->line_q[0].head == v->line_q[0].tail && v->line_q[1].head == v->line_q[1].tail;
}

/* recovery frames */

static const vmsg_t *session_msg(const sfh_venue_t *v, uint64_t session, uint64_t seq) {
  const vsess_hist_t *h = NULL;
  unsigned i;
  size_t idx;
  for (i = 0; i < v->n_sess; i++)
    if (v->sess[i].session == session) h = &v->sess[i];
  if (!h || seq < h->first_seq) return NULL;
  idx = h->base + (size_t)(seq - h->first_seq);
  if (idx >= v->n_msgs || v->msgs[idx].session != session || v->msgs[idx].seq != seq) return NULL;
  return &v->msgs[idx];
}

static const vmsg_t *history_msg(const sfh_venue_t *v, uint64_t seq) { return session_msg(v, v->session, seq); }

static void queue_recovery(sfh_venue_t *v, const uint8_t *payload, size_t plen, int snapshot) {
  vframe_t f = wrap(v, payload, plen, 0, v->cfg.group_port);
  f.snapshot = snapshot;
  if (v->r_corrupt >= 0) {
    corrupt(v, &f, v->r_corrupt);
    if (v->r_corrupt < SFH_V_CORRUPT_ALL) v->injected[SFH_V_LINE_R][v->r_corrupt]++;
    v->r_corrupt = -1;
  }
  q_push(&v->line_q[2], f);
}

int sfh_venue_build_retx(sfh_venue_t *v, uint64_t first, uint32_t count, unsigned max_msgs) { return sfh_venue_build_retx_session(v, v->session, first, count, max_msgs); }

int sfh_venue_build_retx_session(sfh_venue_t *v, uint64_t session, uint64_t first, uint32_t count, unsigned max_msgs) {
  uint64_t seq = first, end = first + count;
  int frames = 0;

  if (!max_msgs) max_msgs = 1;
  if (!session_msg(v, session, first) || (count && !session_msg(v, session, end - 1))) return -1;
  while (seq < end) {
    uint8_t payload[1472];
    size_t plen = HDR_LEN;
    unsigned n = 0, want = 1 + rnd_below(v, max_msgs);
    uint64_t frame_first = seq;
    while (seq < end && n < want) {
      const vmsg_t *m = session_msg(v, session, seq);
      if (plen + 2 + m->len > v->cfg.max_payload) break;
      put_be(payload + plen, m->len, 2);
      memcpy(payload + plen + 2, v->pool + m->off, m->len);
      plen += 2 + m->len;
      seq++;
      n++;
    }
    seq_header(payload, session, frame_first, n);
    queue_recovery(v, payload, plen, 0);
    frames++;
  }
  return frames;
}

int sfh_venue_build_exact(sfh_venue_t *v, int line, uint64_t session, uint64_t first, uint32_t count) {
  uint8_t payload[1472];
  size_t plen = HDR_LEN;
  uint64_t seq;
  vqueue_t *q = &v->line_q[SFH_V_LINE_B];
  vframe_t f;

  if ((line != SFH_V_LINE_B && line != SFH_V_LINE_R) || !count) return -1;
  for (seq = first; seq < first + count; seq++) {
    const vmsg_t *m = session_msg(v, session, seq);
    if (!m || plen + 2 + m->len > v->cfg.max_payload) return -1;
    put_be(payload + plen, m->len, 2);
    memcpy(payload + plen + 2, v->pool + m->off, m->len);
    plen += 2 + m->len;
  }
  seq_header(payload, session, first, count);
  if (line == SFH_V_LINE_R) {
    queue_recovery(v, payload, plen, 0);
    return 1;
  }

  /* line B frames keep their order and the gap between frames */
  f = wrap(v, payload, plen, 0, v->cfg.group_port);
  f.start = v->now + 1;
  if (q->head < q->tail) {
    const vframe_t *last = &q->items[(q->tail - 1) % q->cap];
    if (last->start + last->beats + IFG_CYCLES > f.start) f.start = last->start + last->beats + IFG_CYCLES;
  }
  q_push(q, f);
  return 1;
}

void sfh_venue_book(const sfh_venue_t *v, unsigned symbol, uint64_t as_of, uint32_t *bid, uint32_t *bid_size, uint32_t *ask, uint32_t *ask_size, uint64_t *tick) {
  const vsym_t *y = &v->syms[symbol % v->cfg.symbols];
  size_t lo = y->hist_base, hi = y->n_hist;
  const vbook_t *b;

  *bid = *bid_size = *ask = *ask_size = 0;
  *tick = 0;
  /* search the current session only, the book carries over from the one before */
  while (lo < hi) {
    size_t mid = (lo + hi) / 2;
    if (y->hist[mid].seq <= as_of) lo = mid + 1;
    else hi = mid;
  }
  if (!lo) return;
  b = &y->hist[lo - 1];
  *bid = b->bid;
  *bid_size = b->bid_size;
  *ask = b->ask;
  *ask_size = b->ask_size;
  *tick = b->tick;
}

int sfh_venue_build_snapshot(sfh_venue_t *v, const unsigned *symbols, unsigned n, uint64_t as_of, unsigned max_records) {
  unsigned i = 0;
  int frames = 0;
  const vmsg_t *at = history_msg(v, as_of);

  if (!max_records) max_records = 1;
  while (i < n) {
    uint8_t payload[1472];
    size_t plen = HDR_LEN;
    unsigned k = 0;
    while (i < n && k < max_records && plen + 2 + LEN_SNAP <= v->cfg.max_payload) {
      uint8_t *b = payload + plen + 2;
      uint32_t bid, bsz, ask, asz;
      uint64_t tick;
      unsigned s = symbols[i] % v->cfg.symbols;
      sfh_venue_book(v, s, as_of, &bid, &bsz, &ask, &asz, &tick);
      put_be(payload + plen, LEN_SNAP, 2);
      memset(b, 0, LEN_SNAP);
      b[0] = TYPE_SNAP;
      put_be(b + 4, v->locators[s], 4);
      put_be(b + 8, bid, 4);
      put_be(b + 12, bsz, 4);
      put_be(b + 16, ask, 4);
      put_be(b + 20, asz, 4);
      put_be(b + 24, at ? at->time : tick, 8);
      plen += 2 + LEN_SNAP;
      i++;
      k++;
    }
    seq_header(payload, v->session, as_of, k);
    queue_recovery(v, payload, plen, 1);
    frames++;
  }
  return frames;
}

int sfh_venue_r_peek(sfh_venue_t *v, uint64_t *tdata, uint8_t *tkeep, int *tlast, int *tuser) {
  vframe_t *f = q_head(&v->line_q[2]);
  unsigned i;

  *tdata = 0;
  *tkeep = 0;
  *tlast = *tuser = 0;
  if (!f) return 0;
  for (i = 0; i < 8 && 8 * f->pos + i < f->len; i++) {
    *tdata |= (uint64_t)f->bytes[8 * f->pos + i] << (8 * i);
    *tkeep |= (uint8_t)(1u << i);
  }
  if (f->pos == 0 && f->snapshot) *tuser |= 2;
  if (f->pos + 1 == f->beats) {
    *tlast = 1;
    *tuser |= f->fcs_bad;
  }
  return 1;
}

void sfh_venue_r_next(sfh_venue_t *v, uint64_t cycle) {
  vqueue_t *q = &v->line_q[2];
  vframe_t *f = q_head(q);
  if (!f) return;
  f->pos++;
  if (f->pos == f->beats) {
    offer_push(v, SFH_V_LINE_R, f, cycle);
    free(f->bytes);
    q->head++;
  }
}

void sfh_venue_r_corrupt_next(sfh_venue_t *v, int kind) { v->r_corrupt = kind; }

unsigned sfh_venue_injected(const sfh_venue_t *v, int line, int kind) {
  if (line < 0 || line > 2 || kind < 0 || kind >= SFH_V_CORRUPT_ALL) return 0;
  return v->injected[line][kind];
}

void sfh_venue_frame_symbol(sfh_venue_t *v, uint64_t frame, unsigned symbol) {
  if (frame > (1u << 24)) return;
  if (frame >= v->n_frame_syms) {
    size_t n = (size_t)frame + 1024, i;
    v->frame_syms = (int32_t *)realloc(v->frame_syms, n * sizeof(int32_t));
    for (i = v->n_frame_syms; i < n; i++) v->frame_syms[i] = -1;
    v->n_frame_syms = n;
  }
  v->frame_syms[frame] = (int32_t)symbol;
}

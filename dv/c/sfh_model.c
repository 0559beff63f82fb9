#include "sfh_model.h"

#include <stdlib.h>
#include <string.h>

typedef unsigned __int128 u128;
typedef __int128 s128;

#define LOC_BANKS 2
#define LOC_SETS 512
#define LOC_WAYS 4
#define LOC_STASH 128
#define MAX_GROUPS 8
#define MAX_LOST 4096
#define LOST_REGS 4
#define REPLAY_ROWS 8192
#define BUFFER_MARGIN 256

typedef struct {
  uint32_t key;
  uint16_t symbol;
  uint8_t valid;
} loc_entry_t;

/* one offered message of a session, and what the reference made of it */
typedef struct {
  uint64_t session;
  uint64_t seq;
  sfh_msg_t msg;
  uint8_t used;
  uint8_t processed;
  uint8_t has_record;
  uint64_t value;
} hist_t;

typedef struct {
  uint64_t session;
  uint64_t n;
  sfh_msg_t rec;
  uint8_t used;
} snap_t;

typedef struct {
  uint64_t first;
  uint64_t last;
} lost_t;

/* snapshot record the block must restore, waiting for its RESTORE record */
typedef struct {
  unsigned symbol;
  uint64_t n;
} restore_t;

/* A staleness event in the block's order. A lost interval makes every symbol stale for the
   sequence numbers from the commit point at its report on, a restore makes one symbol fresh above
   its N, and the latest event covering a sequence number decides. */
typedef struct {
  uint64_t order;
  uint64_t pos;
} event_t;

typedef struct {
  sfh_state_t st;
  uint8_t stale_now;
  event_t *fresh;
  size_t n_fresh, cap_fresh;
  uint64_t *seqs;
  size_t n_seqs;
  size_t cap_seqs;
  int ref_valid;
  uint64_t ref;
} sym_t;

struct sfh_model {
  uint32_t ctrl;
  uint32_t hdr_len, session_off, seq_off, count_off, ts_shift, type_off;
  uint32_t bwait, req_timeout, retry_limit, irq_enable;
  uint32_t group_ip[MAX_GROUPS], group_port[MAX_GROUPS];
  uint32_t type_ctrl[SFH_M_TYPES], type_cond[SFH_M_TYPES], type_field[SFH_M_TYPES][SFH_M_FIELDS];
  uint32_t loc_key, loc_data, loc_index;
  loc_entry_t loc[LOC_BANKS][LOC_SETS][LOC_WAYS];
  loc_entry_t stash[LOC_STASH];
  sfh_exp_t exp;
  uint32_t band[SFH_M_SYMBOLS];
  int strict_lost;

  hist_t *hist;
  size_t hist_cap, hist_used;
  snap_t *snaps;
  size_t snap_cap, snap_used;

  int session_valid;
  uint64_t session;
  uint64_t start;
  uint64_t cursor;
  uint64_t retired[4];
  int n_retired;
  lost_t lost[MAX_LOST];
  int n_lost;
  int lost_seen;
  uint64_t newest_lost_last;
  event_t stale_ev[MAX_LOST];
  int n_stale_ev;
  uint64_t ev_order;
  lost_t reported[LOST_REGS];
  int n_reported;
  uint64_t offered_end;
  uint32_t window_losses;
  uint64_t settled_end;
  int settled;
  uint64_t passed_end;
  int passed_known;

  restore_t *restores;
  size_t n_restores, cap_restores;
  uint32_t late_fills;
  uint32_t late_snaps;
  uint32_t undecided_snaps;

  sym_t sym[SFH_M_SYMBOLS];
};

/* arithmetic */

uint16_t sfh_model_recip(unsigned index) {
  uint64_t d = 2049u + 2u * (uint64_t)(index & 1023u);
  return (uint16_t)(((1ull << 28) + d) / (2 * d));
}

uint64_t sfh_model_microprice(uint32_t bid, uint32_t ask, uint32_t bid_size, uint32_t ask_size) {
  uint64_t s = (uint64_t)bid_size + ask_size;
  unsigned k = 0;
  uint64_t m, r, p, e, r1;
  u128 w;
  int64_t diff;
  s128 prod;

  if (s == 0) return 0;
  while (!((s << k) & (1ull << 32))) k++;
  m = s << k;

  r = sfh_model_recip((unsigned)((m >> 22) & 1023u));
  p = ((m >> 9) & 0xFFFFFFull) * r;
  e = (1ull << 40) - p;
  r1 = (r * e) >> 25;

  w = (((u128)bid_size * r1) << k) >> 38;
  if (w > ((u128)1 << 24)) w = (u128)1 << 24;

  diff = (int64_t)ask - (int64_t)bid;
  prod = (s128)diff * (s128)(uint64_t)w;
  /* arithmetic shift rounds toward minus infinity */
  prod = prod >= 0 ? prod / 256 : -((-prod + 255) / 256);
  return (uint64_t)((s128)((uint64_t)bid << 16) + prod) & 0xFFFFFFFFFFFFull;
}

uint32_t sfh_model_alpha(const sfh_exp_t *exp, int tick_valid, uint64_t dt) {
  uint64_t a01, alpha;

  if (!tick_valid || dt >= (1ull << 30)) return 0;
  a01 = ((uint64_t)exp->e[0][dt & 1023u] * exp->e[1][(dt >> 10) & 1023u] + (1ull << 23)) >> 24;
  alpha = (a01 * exp->e[2][(dt >> 20) & 1023u] + (1ull << 23)) >> 24;
  if (alpha > (1ull << 24)) alpha = 1ull << 24;
  return (uint32_t)alpha;
}

uint64_t sfh_model_ewma(uint64_t fv, int fv_valid, uint64_t x, uint32_t alpha) {
  s128 acc;

  if (!fv_valid) return x;
  acc = (s128)alpha * (s128)fv + ((s128)(1 << 24) - (s128)alpha) * (s128)x + (1 << 23);
  acc = acc >= 0 ? acc >> 24 : -((-acc + ((1 << 24) - 1)) >> 24);
  return (uint64_t)acc & 0xFFFFFFFFFFFFull;
}

int sfh_model_apply(const sfh_exp_t *exp, sfh_state_t *st, const sfh_msg_t *msg) {
  int have_x = 0;
  uint64_t x = 0;

  if (msg->seq <= st->applied) return 0;

  switch (msg->action) {
    case SFH_M_ACT_BID:
      st->bid_px = msg->price;
      st->bid_sz = msg->size;
      break;
    case SFH_M_ACT_ASK:
      st->ask_px = msg->price;
      st->ask_sz = msg->size;
      break;
    case SFH_M_ACT_TRADE:
      have_x = 1;
      x = (uint64_t)msg->price << 16;
      break;
    default:
      break;
  }
  if ((msg->action == SFH_M_ACT_BID || msg->action == SFH_M_ACT_ASK) && st->bid_sz != 0 && st->ask_sz != 0) {
    have_x = 1;
    x = sfh_model_microprice(st->bid_px, st->ask_px, st->bid_sz, st->ask_sz);
  }

  if (have_x) {
    uint32_t alpha = sfh_model_alpha(exp, st->tick_valid, msg->tick - st->last_tick);
    st->fv = sfh_model_ewma(st->fv, st->fv_valid, x, alpha);
    st->fv_valid = 1;
    st->last_tick = msg->tick;
    st->tick_valid = 1;
  }
  st->applied = msg->seq;
  return 1;
}

int sfh_model_snap(sfh_state_t *st, const sfh_msg_t *msg) {
  st->bid_px = msg->price;
  st->bid_sz = msg->size;
  st->ask_px = msg->ask_price;
  st->ask_sz = msg->ask_size;
  if (st->bid_sz != 0 && st->ask_sz != 0) {
    st->fv = sfh_model_microprice(st->bid_px, st->ask_px, st->bid_sz, st->ask_sz);
    st->fv_valid = 1;
  } else {
    /* the fv field is unspecified here, the model keeps zero */
    st->fv = 0;
    st->fv_valid = 0;
  }
  st->last_tick = msg->tick;
  st->tick_valid = 1;
  st->applied = msg->seq;
  return st->fv_valid;
}

static void put_bits(uint32_t *w, unsigned lsb, unsigned width, uint64_t v) {
  unsigned i;
  for (i = 0; i < width; i++) {
    unsigned b = lsb + i;
    if ((v >> i) & 1) w[b / 32] |= 1u << (b % 32);
    else w[b / 32] &= ~(1u << (b % 32));
  }
}

static uint64_t get_bits(const uint32_t *w, unsigned lsb, unsigned width) {
  uint64_t v = 0;
  unsigned i;
  for (i = 0; i < width; i++) {
    unsigned b = lsb + i;
    v |= (uint64_t)((w[b / 32] >> (b % 32)) & 1) << i;
  }
  return v;
}

void sfh_model_state_pack(const sfh_state_t *st, uint32_t words[9]) {
  memset(words, 0, 9 * sizeof(uint32_t));
  put_bits(words, 0, 32, st->bid_px);
  put_bits(words, 32, 32, st->bid_sz);
  put_bits(words, 64, 32, st->ask_px);
  put_bits(words, 96, 32, st->ask_sz);
  put_bits(words, 128, 48, st->fv);
  put_bits(words, 176, 32, st->last_tick);
  put_bits(words, 208, 64, st->applied);
  put_bits(words, 272, 1, st->fv_valid);
  put_bits(words, 273, 1, st->tick_valid);
}

void sfh_model_state_unpack(const uint32_t words[9], sfh_state_t *st) {
  st->bid_px = (uint32_t)get_bits(words, 0, 32);
  st->bid_sz = (uint32_t)get_bits(words, 32, 32);
  st->ask_px = (uint32_t)get_bits(words, 64, 32);
  st->ask_sz = (uint32_t)get_bits(words, 96, 32);
  st->fv = get_bits(words, 128, 48);
  st->last_tick = get_bits(words, 176, 32);
  st->applied = get_bits(words, 208, 64);
  st->fv_valid = (uint8_t)get_bits(words, 272, 1);
  st->tick_valid = (uint8_t)get_bits(words, 273, 1);
}

int sfh_model_hedge_rule(int *ref_valid, uint64_t *ref, uint64_t fv, uint32_t band, int *up) {
  uint64_t dist;

  *up = 0;
  if (!*ref_valid) {
    *ref_valid = 1;
    *ref = fv;
    return 0;
  }
  dist = fv > *ref ? fv - *ref : *ref - fv;
  if (dist <= band) return 0;
  *up = fv > *ref;
  *ref = fv;
  return 1;
}

/* locator table */

static unsigned fold(uint32_t x) {
  return (x & 0x1FFu) ^ ((x >> 9) & 0x1FFu) ^ ((x >> 18) & 0x1FFu) ^ ((x >> 27) & 0x1Fu);
}

unsigned sfh_model_h0(uint32_t key) { return fold(key); }

unsigned sfh_model_h1(uint32_t key) { return fold(((key << 16) | (key >> 16)) ^ 0x5BD1E995u); }

int sfh_model_locate(const sfh_model_t *m, uint32_t locator, uint16_t *symbol) {
  unsigned sets[2], b, w;

  sets[0] = sfh_model_h0(locator);
  sets[1] = sfh_model_h1(locator);
  for (b = 0; b < LOC_BANKS; b++)
    for (w = 0; w < LOC_WAYS; w++) {
      const loc_entry_t *e = &m->loc[b][sets[b]][w];
      if (e->valid && e->key == locator) {
        *symbol = e->symbol;
        return 1;
      }
    }
  for (w = 0; w < LOC_STASH; w++)
    if (m->stash[w].valid && m->stash[w].key == locator) {
      *symbol = m->stash[w].symbol;
      return 1;
    }
  return 0;
}

/* configuration mirror */

static void regs_reset(sfh_model_t *m) {
  m->ctrl = 0;
  m->hdr_len = 20;
  m->session_off = 2;
  m->seq_off = 10;
  m->count_off = 18;
  m->ts_shift = 0;
  m->type_off = 0;
  m->bwait = 470;
  m->req_timeout = 20000;
  m->retry_limit = 2;
  m->irq_enable = 0;
  memset(m->group_ip, 0, sizeof m->group_ip);
  memset(m->group_port, 0, sizeof m->group_port);
  memset(m->type_ctrl, 0, sizeof m->type_ctrl);
  memset(m->type_cond, 0, sizeof m->type_cond);
  memset(m->type_field, 0, sizeof m->type_field);
  m->loc_key = m->loc_data = m->loc_index = 0;
  memset(m->loc, 0, sizeof m->loc);
  memset(m->stash, 0, sizeof m->stash);
  memset(&m->exp, 0, sizeof m->exp);
  memset(m->band, 0, sizeof m->band);
}

void sfh_model_apb_write(sfh_model_t *m, uint32_t addr, uint32_t data) {
  addr &= 0xFFFCu;
  if (addr >= 0x1000 && addr < 0x4000) {
    m->exp.e[(addr >> 12) - 1][(addr >> 2) & 1023u] = data & 0x1FFFFFFu;
    return;
  }
  if (addr >= 0x4000 && addr < 0x8000) {
    m->band[(addr >> 2) & 4095u] = data;
    return;
  }
  if (addr >= 0x0400 && addr < 0x0800) {
    unsigned t = (addr - 0x400) >> 6, r = ((addr - 0x400) & 0x3F) >> 2;
    if (r == 0) m->type_ctrl[t] = data & 0x80FF0FFFu;
    else if (r == 1) m->type_cond[t] = data & 0xFFu;
    else if (r < 10) m->type_field[t][r - 2] = data & 0x3FFu;
    return;
  }
  if (addr >= 0x0080 && addr < 0x00C0) {
    unsigned g = (addr - 0x80) >> 3;
    if (addr & 4) m->group_port[g] = data & 0x8000FFFFu;
    else m->group_ip[g] = data;
    return;
  }
  switch (addr) {
    case 0x0004: m->ctrl = data & 7u; break;
    case 0x0010: m->irq_enable = data & 0x7Fu; break;
    case 0x0040: m->hdr_len = data & 0x3Fu; break;
    case 0x0044: m->session_off = data & 0x1Fu; break;
    case 0x0048: m->seq_off = data & 0x1Fu; break;
    case 0x004C: m->count_off = data & 0x1Fu; break;
    case 0x0050: m->ts_shift = data & 0x3Fu; break;
    case 0x0054: m->type_off = data & 0xFu; break;
    case 0x0058: m->bwait = data & 0xFFFFu; break;
    case 0x005C: m->req_timeout = data & 0xFFFFFFu; break;
    case 0x0060: m->retry_limit = data & 0xFu; break;
    case 0x0300: m->loc_key = data; break;
    case 0x0304: m->loc_data = data & 0x80000FFFu; break;
    case 0x0308: m->loc_index = data & 0x00FF0FFFu; break;
    case 0x030C:
      if (data & 1) {
        loc_entry_t e;
        e.key = m->loc_key;
        e.symbol = (uint16_t)(m->loc_data & 0xFFFu);
        e.valid = (uint8_t)(m->loc_data >> 31);
        if (m->loc_index & (1u << 23)) m->stash[(m->loc_index >> 16) & 0x7Fu] = e;
        else m->loc[(m->loc_index >> 11) & 1u][(m->loc_index >> 2) & 0x1FFu][m->loc_index & 3u] = e;
      }
      break;
    default: break;
  }
}

uint32_t sfh_model_cfg_read(const sfh_model_t *m, uint32_t addr) {
  addr &= 0xFFFCu;
  if (addr >= 0x1000 && addr < 0x4000) return m->exp.e[(addr >> 12) - 1][(addr >> 2) & 1023u];
  if (addr >= 0x4000 && addr < 0x8000) return m->band[(addr >> 2) & 4095u];
  if (addr >= 0x0400 && addr < 0x0800) {
    unsigned t = (addr - 0x400) >> 6, r = ((addr - 0x400) & 0x3F) >> 2;
    if (r == 0) return m->type_ctrl[t];
    if (r == 1) return m->type_cond[t];
    if (r < 10) return m->type_field[t][r - 2];
    return 0;
  }
  if (addr >= 0x0080 && addr < 0x00C0) {
    unsigned g = (addr - 0x80) >> 3;
    return (addr & 4) ? m->group_port[g] : m->group_ip[g];
  }
  switch (addr) {
    case 0x0000: return 0x53464801u;
    case 0x0004: return m->ctrl;
    case 0x0010: return m->irq_enable;
    case 0x0040: return m->hdr_len;
    case 0x0044: return m->session_off;
    case 0x0048: return m->seq_off;
    case 0x004C: return m->count_off;
    case 0x0050: return m->ts_shift;
    case 0x0054: return m->type_off;
    case 0x0058: return m->bwait;
    case 0x005C: return m->req_timeout;
    case 0x0060: return m->retry_limit;
    case 0x0300: return m->loc_key;
    case 0x0304: return m->loc_data;
    case 0x0308: return m->loc_index;
    default: return 0;
  }
}

const sfh_exp_t *sfh_model_exp(const sfh_model_t *m) { return &m->exp; }

/* frame decoding */

static uint64_t be_n(const uint8_t *p, unsigned n) {
  uint64_t v = 0;
  unsigned i;
  for (i = 0; i < n; i++) v = (v << 8) | p[i];
  return v;
}

static uint64_t le_n(const uint8_t *p, unsigned n) {
  uint64_t v = 0;
  unsigned i;
  for (i = n; i > 0; i--) v = (v << 8) | p[i - 1];
  return v;
}

static void decode_msg(const sfh_model_t *m, int snapshot, const uint8_t *body, unsigned len, sfh_msg_t *out) {
  unsigned t, f;
  int entry = -1;
  uint64_t field[SFH_M_FIELDS];
  uint32_t tc;
  unsigned action;

  out->body_len = (uint16_t)len;
  out->action = SFH_M_ACT_NOOP;
  if (len >= m->type_off + 1) {
    for (t = 0; t < SFH_M_TYPES; t++)
      if ((m->type_ctrl[t] >> 31) && (m->type_ctrl[t] & 0xFFu) == body[m->type_off]) {
        entry = (int)t;
        break;
      }
  }
  if (entry < 0) {
    out->unknown_type = 1;
    return;
  }

  tc = m->type_ctrl[entry];
  for (f = 0; f < SFH_M_FIELDS; f++) {
    uint32_t d = m->type_field[entry][f];
    unsigned flen = (d & 7u) + 1, off = (d >> 3) & 0x3Fu;
    field[f] = 0;
    if (!((d >> 9) & 1)) continue;
    if (off + flen > len) {
      out->unknown_type = 1;
      return;
    }
    field[f] = (tc >> 11) & 1 ? le_n(body + off, flen) : be_n(body + off, flen);
  }

  out->locator = (uint32_t)field[0];
  out->price = (uint32_t)field[1];
  out->size = (uint32_t)field[2];
  out->tick = m->ts_shift >= 64 ? 0 : field[3] >> m->ts_shift;
  out->ask_price = (uint32_t)field[5];
  out->ask_size = (uint32_t)field[6];

  action = (tc >> 8) & 7u;
  if (action == SFH_M_ACT_SIDE) action = (field[4] & 0xFFu) == ((tc >> 16) & 0xFFu) ? SFH_M_ACT_BID : SFH_M_ACT_ASK;
  if (action > SFH_M_ACT_SIDE) action = SFH_M_ACT_NOOP;
  if ((m->type_field[entry][7] >> 9) & 1 && (field[7] & 0xFFu) != m->type_cond[entry]) action = SFH_M_ACT_NOOP, out->cond_noop = 1;
  if ((action == SFH_M_ACT_SNAPSHOT) != (snapshot != 0)) {
    if (action != SFH_M_ACT_NOOP) out->cond_noop = 1;
    action = SFH_M_ACT_NOOP;
  }

  if (!sfh_model_locate(m, out->locator, &out->symbol)) {
    out->unknown_loc = 1;
    out->symbol = 0;
    action = SFH_M_ACT_NOOP;
  }
  out->action = (uint8_t)action;
}

int sfh_model_decode(const sfh_model_t *m, int line, const uint8_t *bytes, size_t len, int fcs_bad, int snapshot_flag, sfh_frame_t *out) {
  size_t n = len > SFH_M_MAX_FRAME ? SFH_M_MAX_FRAME : len;
  size_t o = 14, p, end, pos;
  unsigned total, udp_len, payload, ethertype, g;
  uint32_t sum = 0, dst_ip;
  unsigned dst_port, i;
  int hdr_short = 0, match;

  memset(out, 0, offsetof(sfh_frame_t, msgs));
  out->line = line;
  out->snapshot = line == 2 && snapshot_flag;

  /* header checks, in the order of the drop rules */
  if (n < 14) {
    hdr_short = 1;
    goto end_checks;
  }
  ethertype = (unsigned)be_n(bytes + 12, 2);
  if (ethertype == 0x8100) {
    out->vlan = 1;
    o = 18;
    if (n < 18) {
      hdr_short = 1;
      goto end_checks;
    }
    ethertype = (unsigned)be_n(bytes + 16, 2);
  }
  if (ethertype != 0x0800) return out->verdict = SFH_M_LC_IP_HDR;
  if (n < o + 20) {
    hdr_short = 1;
    goto end_checks;
  }
  if (bytes[o] != 0x45 || (be_n(bytes + o + 6, 2) & 0x3FFFu) != 0 || bytes[o + 9] != 17) return out->verdict = SFH_M_LC_IP_HDR;
  for (i = 0; i < 20; i += 2) sum += (uint32_t)be_n(bytes + o + i, 2);
  while (sum >> 16) sum = (sum & 0xFFFFu) + (sum >> 16);
  if (sum != 0xFFFFu) return out->verdict = SFH_M_LC_IP_CSUM;
  if (n < o + 28) {
    hdr_short = 1;
    goto end_checks;
  }
  total = (unsigned)be_n(bytes + o + 2, 2);
  udp_len = (unsigned)be_n(bytes + o + 24, 2);
  if (udp_len + 20 != total || udp_len < 8) return out->verdict = SFH_M_LC_UDP_LEN;
  payload = udp_len - 8;
  if (payload > 1472 || payload < m->hdr_len) return out->verdict = SFH_M_LC_UDP_LEN;
  if (line != 2) {
    dst_ip = (uint32_t)be_n(bytes + o + 16, 4);
    dst_port = (unsigned)be_n(bytes + o + 22, 2);
    match = 0;
    for (g = 0; g < MAX_GROUPS; g++)
      if ((m->group_port[g] >> 31) && (m->group_port[g] & 0xFFFFu) == dst_port && m->group_ip[g] == dst_ip) match = 1;
    if (!match) return out->verdict = SFH_M_LC_GROUP_MISS;
  }

end_checks:
  if (fcs_bad) return out->verdict = SFH_M_LC_BAD_FCS;
  if (hdr_short || len > SFH_M_MAX_FRAME || n < o + total) return out->verdict = SFH_M_LC_TRUNC;

  p = o + 28;
  out->session = be_n(bytes + p + m->session_off, 8);
  out->first = be_n(bytes + p + m->seq_off, 8);
  out->count = (uint32_t)be_n(bytes + p + m->count_off, 2);

  end = p + payload;
  pos = p + m->hdr_len;
  while (pos < end) {
    unsigned l;
    sfh_msg_t *msg;
    if (end - pos < 2) return out->verdict = SFH_M_LC_OVERRUN;
    l = (unsigned)be_n(bytes + pos, 2);
    if (pos + 2 + l > end) return out->verdict = SFH_M_LC_OVERRUN;
    if (out->n_msgs < SFH_M_MAX_MSGS) {
      msg = &out->msgs[out->n_msgs];
      memset(msg, 0, sizeof *msg);
      msg->line = (uint8_t)line;
      msg->seq = out->snapshot ? out->first : out->first + out->n_msgs;
      decode_msg(m, out->snapshot, bytes + pos + 2, l, msg);
    }
    out->n_msgs++;
    pos += 2 + l;
  }
  if (out->n_msgs != out->count) return out->verdict = SFH_M_LC_COUNT;
  for (i = 0; i < out->n_msgs; i++) {
    out->unknown_type += out->msgs[i].unknown_type;
    out->unknown_loc += out->msgs[i].unknown_loc;
  }
  return out->verdict = 0;
}

/* history of offered messages, keyed by session and sequence */

static uint64_t hkey(uint64_t session, uint64_t seq) {
  uint64_t h = session * 0x9E3779B97F4A7C15ull ^ (seq + 0x632BE59BD9B4E019ull) * 0xC2B2AE3D27D4EB4Full;
  return h ^ (h >> 29);
}

static hist_t *hist_find(const sfh_model_t *m, uint64_t session, uint64_t seq) {
  size_t i;
  if (!m->hist_cap) return NULL;
  for (i = hkey(session, seq) & (m->hist_cap - 1);; i = (i + 1) & (m->hist_cap - 1)) {
    hist_t *h = &m->hist[i];
    if (!h->used) return NULL;
    if (h->session == session && h->seq == seq) return h;
  }
}

static hist_t *hist_insert(sfh_model_t *m, uint64_t session, uint64_t seq, int *fresh);

static void hist_grow(sfh_model_t *m) {
  hist_t *old = m->hist;
  size_t old_cap = m->hist_cap, i;
  int fresh;

  m->hist_cap = old_cap ? old_cap * 2 : 1u << 16;
  m->hist = (hist_t *)calloc(m->hist_cap, sizeof(hist_t));
  m->hist_used = 0;
  for (i = 0; i < old_cap; i++)
    if (old[i].used) *hist_insert(m, old[i].session, old[i].seq, &fresh) = old[i];
  free(old);
}

static hist_t *hist_insert(sfh_model_t *m, uint64_t session, uint64_t seq, int *fresh) {
  size_t i;
  if (2 * (m->hist_used + 1) > m->hist_cap) hist_grow(m);
  for (i = hkey(session, seq) & (m->hist_cap - 1);; i = (i + 1) & (m->hist_cap - 1)) {
    hist_t *h = &m->hist[i];
    if (!h->used) {
      memset(h, 0, sizeof *h);
      h->used = 1;
      h->session = session;
      h->seq = seq;
      m->hist_used++;
      *fresh = 1;
      return h;
    }
    if (h->session == session && h->seq == seq) {
      *fresh = 0;
      return h;
    }
  }
}

static snap_t *snap_slot(sfh_model_t *m, uint64_t session, unsigned symbol, uint64_t n, int create) {
  size_t i;
  if (create && 2 * (m->snap_used + 1) > m->snap_cap) {
    snap_t *old = m->snaps;
    size_t old_cap = m->snap_cap, j;
    m->snap_cap = old_cap ? old_cap * 2 : 4096;
    m->snaps = (snap_t *)calloc(m->snap_cap, sizeof(snap_t));
    m->snap_used = 0;
    for (j = 0; j < old_cap; j++)
      if (old[j].used) *snap_slot(m, old[j].session, old[j].rec.symbol, old[j].n, 1) = old[j];
    free(old);
  }
  if (!m->snap_cap) return NULL;
  for (i = hkey(session ^ ((uint64_t)symbol << 48), n) & (m->snap_cap - 1);; i = (i + 1) & (m->snap_cap - 1)) {
    snap_t *s = &m->snaps[i];
    if (!s->used) {
      if (!create) return NULL;
      memset(s, 0, sizeof *s);
      s->used = 1;
      s->session = session;
      s->n = n;
      s->rec.symbol = (uint16_t)symbol;
      m->snap_used++;
      return s;
    }
    if (s->session == session && s->n == n && s->rec.symbol == symbol) return s;
  }
}

/* model life */

sfh_model_t *sfh_model_new(void) {
  sfh_model_t *m = (sfh_model_t *)calloc(1, sizeof *m);
  m->strict_lost = 1;
  sfh_model_reset(m);
  return m;
}

static void seq_reset(sfh_model_t *m) {
  unsigned s;
  free(m->hist);
  free(m->snaps);
  m->hist = NULL;
  m->snaps = NULL;
  m->hist_cap = m->hist_used = 0;
  m->snap_cap = m->snap_used = 0;
  m->session_valid = 0;
  m->session = m->start = m->cursor = 0;
  m->n_retired = 0;
  m->n_lost = 0;
  m->lost_seen = 0;
  m->newest_lost_last = 0;
  m->n_reported = 0;
  m->offered_end = 0;
  m->window_losses = 0;
  m->settled = 0;
  m->passed_known = 0;
  free(m->restores);
  m->restores = NULL;
  m->n_restores = m->cap_restores = 0;
  m->late_fills = m->late_snaps = m->undecided_snaps = 0;
  m->n_stale_ev = 0;
  m->ev_order = 0;
  for (s = 0; s < SFH_M_SYMBOLS; s++) {
    free(m->sym[s].seqs);
    free(m->sym[s].fresh);
    memset(&m->sym[s], 0, sizeof m->sym[s]);
  }
}

void sfh_model_free(sfh_model_t *m) {
  if (!m) return;
  seq_reset(m);
  free(m);
}

void sfh_model_reset(sfh_model_t *m) {
  regs_reset(m);
  seq_reset(m);
}

void sfh_model_set_strict_lost(sfh_model_t *m, int strict) { m->strict_lost = strict; }

/* in-order reference */

static void sym_note(sfh_model_t *m, unsigned s, uint64_t seq) {
  sym_t *y = &m->sym[s];
  size_t i;
  if (y->n_seqs == y->cap_seqs) {
    y->cap_seqs = y->cap_seqs ? 2 * y->cap_seqs : 64;
    y->seqs = (uint64_t *)realloc(y->seqs, y->cap_seqs * sizeof(uint64_t));
  }
  /* keep the list sorted, fills arrive out of order */
  i = y->n_seqs;
  while (i > 0 && y->seqs[i - 1] > seq) {
    y->seqs[i] = y->seqs[i - 1];
    i--;
  }
  y->seqs[i] = seq;
  y->n_seqs++;
}

static void start_session(sfh_model_t *m, uint64_t session, uint64_t first, int all_stale) {
  unsigned s;
  m->session_valid = 1;
  m->session = session;
  m->start = first;
  m->cursor = first;
  m->n_lost = 0;
  m->n_reported = 0;
  m->offered_end = first;
  m->n_restores = 0;
  m->n_stale_ev = 0;
  if (all_stale) {
    m->stale_ev[0].order = ++m->ev_order;
    m->stale_ev[0].pos = 0;
    m->n_stale_ev = 1;
  }
  for (s = 0; s < SFH_M_SYMBOLS; s++) {
    m->sym[s].stale_now = (uint8_t)all_stale;
    m->sym[s].n_fresh = 0;
    m->sym[s].n_seqs = 0;
  }
}

static void report_lost(sfh_model_t *m, uint64_t first, uint64_t last) {
  if (m->n_reported == LOST_REGS) {
    memmove(&m->reported[0], &m->reported[1], (LOST_REGS - 1) * sizeof(lost_t));
    m->n_reported--;
  }
  m->reported[m->n_reported].first = first;
  m->reported[m->n_reported].last = last;
  m->n_reported++;
}

static int in_reported(const sfh_model_t *m, uint64_t seq) {
  int i;
  for (i = 0; i < m->n_reported; i++)
    if (seq >= m->reported[i].first && seq <= m->reported[i].last) return 1;
  return 0;
}

static void all_stale_now(sfh_model_t *m) {
  unsigned s;
  for (s = 0; s < SFH_M_SYMBOLS; s++) m->sym[s].stale_now = 1;
}

/* A recovery frame is a late fill when it is of another session, or when it keeps nothing and
   reaches into one of the last four lost intervals. Call before the frame enters the history. */
static void classify_recovery(sfh_model_t *m, const sfh_frame_t *fr) {
  unsigned i;
  int kept = 0, late = 0;

  if (!m->session_valid) return;
  if (fr->session != m->session) {
    m->late_fills++;
    return;
  }
  for (i = 0; i < fr->n_msgs && i < SFH_M_MAX_MSGS; i++) {
    uint64_t seq = fr->msgs[i].seq;
    if (in_reported(m, seq)) late = 1;
    else if (seq >= m->start && !hist_find(m, m->session, seq)) kept = 1;
  }
  if (late && !kept) m->late_fills++;
}

/* Each snapshot record is decided when its frame is offered, against the lost intervals and stale
   symbols reported so far, so a test must keep snapshots away from LOST and SESSION records.
   The replay buffer limit takes the highest sequence number offered for the highest one passed on,
   with a margin either side in which the outcome depends on timing and is left undecided, unless
   the test has given the highest one passed on. */
static uint64_t oldest_held(const sfh_model_t *m, int64_t margin) {
  uint64_t passed = m->passed_known ? m->passed_end : m->offered_end;
  if (m->passed_known || (m->settled && m->settled_end == m->offered_end)) margin = 0;
  uint64_t end = margin < 0 && passed < (uint64_t)-margin ? 0 : passed + (uint64_t)margin;
  return end > m->start + REPLAY_ROWS ? end - REPLAY_ROWS : m->start;
}

/* N + 1 is taken without wrapping, so a snapshot as of 2^64 - 1 is never older than the buffer */
static int older_than_held(const sfh_model_t *m, uint64_t n, int64_t margin) {
  return n != UINT64_MAX && n + 1 < oldest_held(m, margin);
}

static void classify_snapshot(sfh_model_t *m, const sfh_frame_t *fr) {
  unsigned i;
  uint64_t n = fr->first;

  for (i = 0; i < fr->n_msgs && i < SFH_M_MAX_MSGS; i++) {
    const sfh_msg_t *msg = &fr->msgs[i];
    sym_t *y = &m->sym[msg->symbol];
    if (msg->action != SFH_M_ACT_SNAPSHOT) continue;
    if (!m->session_valid || fr->session != m->session) {
      m->undecided_snaps++;
      continue;
    }
    if (!y->stale_now || (m->lost_seen && n < m->newest_lost_last) || older_than_held(m, n, -BUFFER_MARGIN)) {
      m->late_snaps++;
      continue;
    }
    if (older_than_held(m, n, BUFFER_MARGIN)) {
      m->undecided_snaps++;
      continue;
    }
    y->stale_now = 0;
    if (m->n_restores == m->cap_restores) {
      m->cap_restores = m->cap_restores ? 2 * m->cap_restores : 64;
      m->restores = (restore_t *)realloc(m->restores, m->cap_restores * sizeof(restore_t));
    }
    m->restores[m->n_restores].symbol = msg->symbol;
    m->restores[m->n_restores].n = n;
    m->n_restores++;
  }
}

static void offer(sfh_model_t *m, const sfh_frame_t *fr) {
  unsigned i;
  int fresh;

  if (fr->snapshot) {
    for (i = 0; i < fr->n_msgs && i < SFH_M_MAX_MSGS; i++) {
      const sfh_msg_t *msg = &fr->msgs[i];
      snap_t *sn;
      if (msg->action != SFH_M_ACT_SNAPSHOT) continue;
      sn = snap_slot(m, fr->session, msg->symbol, fr->first, 1);
      sn->rec = *msg;
    }
    classify_snapshot(m, fr);
    return;
  }

  m->passed_known = 0;
  if (!m->session_valid && fr->line != 2) start_session(m, fr->session, fr->first, (m->ctrl >> 2) & 1);
  if (fr->line == 2) classify_recovery(m, fr);
  if (m->session_valid && fr->session == m->session && fr->n_msgs && fr->first + fr->n_msgs > m->offered_end)
    m->offered_end = fr->first + fr->n_msgs;

  for (i = 0; i < fr->n_msgs && i < SFH_M_MAX_MSGS; i++) {
    const sfh_msg_t *msg = &fr->msgs[i];
    hist_t *h = hist_insert(m, fr->session, msg->seq, &fresh);
    if (!fresh) continue;
    h->msg = *msg;
    if (fr->session == m->session && m->session_valid && msg->action != SFH_M_ACT_NOOP && msg->seq >= m->start)
      sym_note(m, msg->symbol, msg->seq);
  }
}

int sfh_model_frame(sfh_model_t *m, int line, const uint8_t *bytes, size_t len, int fcs_bad, int snapshot_flag, sfh_frame_t *out) {
  int v = sfh_model_decode(m, line, bytes, len, fcs_bad, snapshot_flag, out);
  if (v == 0) offer(m, out);
  return v;
}

static const lost_t *lost_at(const sfh_model_t *m, uint64_t seq) {
  int i;
  for (i = 0; i < m->n_lost; i++)
    if (seq >= m->lost[i].first && seq <= m->lost[i].last) return &m->lost[i];
  return NULL;
}

static int stale_at(const sfh_model_t *m, unsigned symbol, uint64_t seq) {
  const sym_t *y = &m->sym[symbol];
  uint64_t latest = 0;
  int stale = 0, i;
  size_t k;
  for (i = 0; i < m->n_stale_ev; i++)
    if (seq >= m->stale_ev[i].pos && m->stale_ev[i].order > latest) {
      latest = m->stale_ev[i].order;
      stale = 1;
    }
  for (k = 0; k < y->n_fresh; k++)
    if (seq > y->fresh[k].pos && y->fresh[k].order > latest) {
      latest = y->fresh[k].order;
      stale = 0;
    }
  return stale;
}

/* staleness after the latest event, whatever the sequence number */
static int stale_last(const sfh_model_t *m, unsigned symbol) {
  const sym_t *y = &m->sym[symbol];
  uint64_t lost = m->n_stale_ev ? m->stale_ev[m->n_stale_ev - 1].order : 0;
  uint64_t fresh = y->n_fresh ? y->fresh[y->n_fresh - 1].order : 0;
  return lost > fresh;
}

int sfh_model_advance(sfh_model_t *m, uint64_t seq, uint64_t *reached) {
  if (!m->session_valid) {
    if (reached) *reached = 0;
    return SFH_M_ERR_NO_SESSION;
  }
  while (m->cursor < seq) {
    const lost_t *l = lost_at(m, m->cursor);
    hist_t *h;
    if (l) {
      m->cursor = l->last + 1;
      continue;
    }
    h = hist_find(m, m->session, m->cursor);
    if (!h) break;
    if (!h->processed) {
      const sfh_msg_t *msg = &h->msg;
      h->processed = 1;
      h->has_record = 0;
      if (msg->action != SFH_M_ACT_NOOP && !stale_at(m, msg->symbol, m->cursor)) {
        sym_t *y = &m->sym[msg->symbol];
        h->has_record = (uint8_t)sfh_model_apply(&m->exp, &y->st, msg);
        h->value = y->st.fv;
      }
    }
    m->cursor++;
  }
  if (reached) *reached = m->cursor;
  return m->cursor >= seq ? SFH_M_OK : SFH_M_PENDING;
}

int sfh_model_expect(sfh_model_t *m, uint64_t seq, int *has_record, unsigned *symbol, uint64_t *value) {
  int rc;
  hist_t *h;

  *has_record = 0;
  *symbol = 0;
  *value = 0;
  if (!m->session_valid) return SFH_M_ERR_NO_SESSION;
  if (seq < m->start) return SFH_M_ERR_RANGE;
  rc = sfh_model_advance(m, seq + 1, NULL);
  if (rc != SFH_M_OK) return rc;
  if (lost_at(m, seq)) return SFH_M_OK;
  h = hist_find(m, m->session, seq);
  if (!h || !h->processed) return SFH_M_PENDING;
  *has_record = h->has_record;
  *symbol = h->msg.symbol;
  *value = h->value;
  return SFH_M_OK;
}

int sfh_model_lost(sfh_model_t *m, uint64_t first, uint64_t length) {
  uint64_t last = first + length - 1, s;
  int i, offered = 0;

  if (!m->session_valid) return SFH_M_ERR_NO_SESSION;
  if (length == 0 || last < first) return SFH_M_ERR_LOST_ORDER;
  for (i = 0; i < m->n_lost; i++)
    if (!(last < m->lost[i].first || first > m->lost[i].last)) return SFH_M_ERR_LOST_ORDER;
  if (first < m->cursor) return SFH_M_ERR_LOST_APPLIED;
  if (m->strict_lost)
    for (s = first; s <= last && !offered; s++) offered = hist_find(m, m->session, s) != NULL;

  /* every symbol turns stale from the commit point, the first number not yet delivered below the interval */
  for (s = m->cursor; s < first;) {
    const lost_t *l = lost_at(m, s);
    if (l) s = l->last + 1;
    else if (hist_find(m, m->session, s)) s++;
    else break;
  }
  if (s > first) s = first;

  /* In strict mode only the window limit can lose offered messages. It takes the oldest open gap,
     so no number below the interval may be missing, and it needs a good frame that ended more than
     8,192 past the interval's first number, which is at or above the commit point. */
  if (offered) {
    if (s < first || m->offered_end <= first || m->offered_end - first <= REPLAY_ROWS) return SFH_M_ERR_LOST_OFFERED;
    m->window_losses++;
  }
  if (m->n_stale_ev == MAX_LOST || m->n_lost == MAX_LOST) return SFH_M_ERR_RANGE;
  m->stale_ev[m->n_stale_ev].order = ++m->ev_order;
  m->stale_ev[m->n_stale_ev].pos = s;
  m->n_stale_ev++;

  m->lost[m->n_lost].first = first;
  m->lost[m->n_lost].last = last;
  m->n_lost++;
  m->lost_seen = 1;
  if (last > m->newest_lost_last) m->newest_lost_last = last;
  report_lost(m, first, last);
  all_stale_now(m);
  return SFH_M_OK;
}

int sfh_model_session(sfh_model_t *m, uint64_t session, uint64_t expected_low48) {
  uint64_t start = expected_low48 & 0xFFFFFFFFFFFFull;
  size_t i;

  if (m->session_valid && session == m->session) return SFH_M_ERR_SESSION;

  /* recover the high bits from the frames offered for the new session */
  for (i = 0; i < m->hist_cap; i++) {
    const hist_t *h = &m->hist[i];
    if (h->used && h->session == session && (h->seq & 0xFFFFFFFFFFFFull) == start) {
      start = h->seq;
      break;
    }
  }

  if (m->session_valid) {
    if (m->n_retired == 4) memmove(&m->retired[0], &m->retired[1], 3 * sizeof(uint64_t));
    else m->n_retired++;
    m->retired[m->n_retired - 1] = m->session;
  }
  start_session(m, session, start, 1);
  m->lost_seen = 1;
  m->newest_lost_last = start ? start - 1 : 0;
  if (start) report_lost(m, 0, start - 1);

  /* rebuild the symbol lists of the new session from messages already offered */
  for (i = 0; i < m->hist_cap; i++) {
    const hist_t *h = &m->hist[i];
    if (h->used && h->session == session && h->msg.action != SFH_M_ACT_NOOP && h->seq >= start) sym_note(m, h->msg.symbol, h->seq);
  }
  return SFH_M_OK;
}

int sfh_model_restore(sfh_model_t *m, unsigned symbol, uint64_t n, uint64_t *value, int *fv_valid) {
  snap_t *sn;
  sym_t *y;
  size_t i;

  *value = 0;
  *fv_valid = 0;
  if (!m->session_valid) return SFH_M_ERR_NO_SESSION;
  if (symbol >= SFH_M_SYMBOLS) return SFH_M_ERR_RANGE;
  if (m->lost_seen && n < m->newest_lost_last) return SFH_M_ERR_LATE_SNAPSHOT;
  sn = snap_slot(m, m->session, symbol, n, 0);
  if (!sn) return SFH_M_ERR_NO_SNAPSHOT;
  for (i = 0; i < m->n_restores; i++)
    if (m->restores[i].symbol == symbol && m->restores[i].n == n) break;
  if (i == m->n_restores) return SFH_M_ERR_NOT_STALE;
  m->restores[i] = m->restores[--m->n_restores];

  sfh_model_advance(m, n == UINT64_MAX ? n : n + 1, NULL);
  y = &m->sym[symbol];

  sfh_model_snap(&y->st, &sn->rec);
  if (y->n_fresh == y->cap_fresh) {
    y->cap_fresh = y->cap_fresh ? 2 * y->cap_fresh : 8;
    y->fresh = (event_t *)realloc(y->fresh, y->cap_fresh * sizeof(event_t));
  }
  y->fresh[y->n_fresh].order = ++m->ev_order;
  y->fresh[y->n_fresh].pos = n;
  y->n_fresh++;
  *value = y->st.fv;
  *fv_valid = y->st.fv_valid;

  /* messages of the symbol the reference already passed while it was stale */
  for (i = 0; i < y->n_seqs; i++) {
    uint64_t s = y->seqs[i];
    hist_t *h;
    if (s <= n || s >= m->cursor) continue;
    if (lost_at(m, s)) continue;
    h = hist_find(m, m->session, s);
    if (!h) continue;
    h->processed = 1;
    h->has_record = (uint8_t)sfh_model_apply(&m->exp, &y->st, &h->msg);
    h->value = y->st.fv;
  }
  return SFH_M_OK;
}

int sfh_model_session_started(const sfh_model_t *m, uint64_t *session, uint64_t *start) {
  *session = m->session;
  *start = m->start;
  return m->session_valid;
}

void sfh_model_symbol(const sfh_model_t *m, unsigned symbol, sfh_state_t *st, int *stale) {
  *st = m->sym[symbol & 4095u].st;
  *stale = stale_last(m, symbol & 4095u);
}

int sfh_model_hedge(sfh_model_t *m, unsigned symbol, uint64_t fv, int *up) {
  sym_t *y = &m->sym[symbol & 4095u];
  return sfh_model_hedge_rule(&y->ref_valid, &y->ref, fv, m->band[symbol & 4095u], up);
}

void sfh_model_recovery_counts(const sfh_model_t *m, uint32_t *late_fills, uint32_t *late_snaps, uint32_t *restores_due, uint32_t *undecided) {
  *late_fills = m->late_fills;
  *late_snaps = m->late_snaps;
  *restores_due = (uint32_t)m->n_restores;
  *undecided = m->undecided_snaps;
}

uint64_t sfh_model_last_offered(const sfh_model_t *m, unsigned symbol) {
  const sym_t *y = &m->sym[symbol & 4095u];
  return y->n_seqs ? y->seqs[y->n_seqs - 1] : 0;
}

uint32_t sfh_model_window_losses(const sfh_model_t *m) { return m->window_losses; }

/* The lines are idle and every frame offered has been passed on, so the late rule of the next
   snapshot is exact until another frame is offered. */
void sfh_model_settled(sfh_model_t *m) {
  m->settled = 1;
  m->settled_end = m->offered_end;
}

/* The frames offered that end above end are still held in their FIFOs, as a frame beyond a gap in
   B-wait is, so the late rule of the next snapshot is exact until a frame other than a snapshot
   frame is offered. */
void sfh_model_passed_end(sfh_model_t *m, uint64_t end) {
  m->passed_known = 1;
  m->passed_end = end;
}

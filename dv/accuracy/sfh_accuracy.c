#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "sfh_model.h"
#include "sfh_venue.h"

#define SYMBOLS_PER_RUN 4
#define TAUS 2
#define CYCLE_LIMIT 400000000ull
#define FRAME_BYTES 2048
#define DT_CLASSES 6
#define PRICE_CLASSES 3
#define LOW_PRICE 20000.0
#define HIGH_PRICE 50000.0
#define TIGHT_SPREAD 2
#define WIDE_SPREAD 6
#define SMALL_SIZE 10
#define LARGE_SIZE 900

typedef struct {
  const char *name;
  uint32_t seed;
} run_t;

static const run_t runs[] = {
    {"venue_a", 1}, {"venue_b", 2}, {"venue_c", 3}, {"venue_d", 4},
    {"venue_e", 5}, {"venue_f", 6}, {"venue_g", 7}, {"venue_h", 8},
};
#define RUNS (sizeof runs / sizeof runs[0])

static const unsigned taus[TAUS] = {50000, 100000000};

static const char *const dt_names[DT_CLASSES] = {
    "first observation", "dt 0 to 3", "dt 4 to 2^10-1", "dt 2^10 to 2^20-1", "dt 2^20 to 2^30-1", "dt 2^30 and beyond",
};
static const char *const price_names[PRICE_CLASSES] = {"low", "middle", "high"};

typedef struct {
  uint32_t bid, ask, bid_size, ask_size;
  double fv;
  uint64_t last_tick;
  int valid;
} exact_t;

typedef struct {
  sfh_state_t fixed[TAUS];
  exact_t exact[TAUS];
  uint64_t updates;
  double price_sum;
  uint32_t price_min, price_max;
  double worst[TAUS];
} symbol_t;

typedef struct {
  double error;
  const char *run;
  unsigned symbol;
  uint64_t update;
  uint64_t dt;
  int action;
} worst_t;

static uint8_t e0_hit[1024], e1_hit[1024], e2_hit[1024];
static uint64_t dt_count[DT_CLASSES];
static double dt_worst[TAUS][DT_CLASSES];
static uint64_t tight_count, wide_count, crossed_count, small_count, large_count, one_sided_count, trade_count;
static double tight_worst[TAUS], wide_worst[TAUS], small_worst[TAUS], large_worst[TAUS], trade_worst[TAUS];
static double class_worst[TAUS][PRICE_CLASSES];
static unsigned class_symbols[PRICE_CLASSES];
static worst_t overall[TAUS];
static double micro_worst, alpha_worst, cutoff_worst;
static uint64_t total_updates;
static uint64_t updates_per_symbol = 1000000;
static int long_idle;
static double lowest_price = 1e300, highest_price;

static double exact_micro(uint32_t bid, uint32_t ask, uint32_t bid_size, uint32_t ask_size) {
  return ((double)bid * ask_size + (double)ask * bid_size) / ((double)bid_size + (double)ask_size);
}

static int dt_class(int tick_valid, uint64_t dt) {
  if (!tick_valid) return 0;
  if (dt < 4) return 1;
  if (dt < (1u << 10)) return 2;
  if (dt < (1u << 20)) return 3;
  if (dt < (1u << 30)) return 4;
  return 5;
}

static void keep_worst(double *worst, double error) {
  if (error > *worst) *worst = error;
}

/* both models, every tau */
static void step(const sfh_exp_t *const tables[TAUS], symbol_t *y, const sfh_msg_t *msg, const char *run, unsigned symbol) {
  int t, observed = 0, dt_index = 0;
  uint64_t dt = 0;

  for (t = 0; t < TAUS; t++) {
    exact_t *d = &y->exact[t];
    sfh_state_t *st = &y->fixed[t];
    double x = 0, error;
    int have_x = 0;

    if (!sfh_model_apply(tables[t], st, msg)) {
      fprintf(stderr, "%s symbol %u: sequence %llu not applied\n", run, symbol, (unsigned long long)msg->seq);
      exit(2);
    }

    switch (msg->action) {
      case SFH_M_ACT_BID:
        d->bid = msg->price;
        d->bid_size = msg->size;
        break;
      case SFH_M_ACT_ASK:
        d->ask = msg->price;
        d->ask_size = msg->size;
        break;
      case SFH_M_ACT_TRADE:
        x = msg->price;
        have_x = 1;
        break;
      default:
        break;
    }
    if (msg->action == SFH_M_ACT_BID || msg->action == SFH_M_ACT_ASK) {
      if (d->bid_size && d->ask_size) {
        x = exact_micro(d->bid, d->ask, d->bid_size, d->ask_size);
        have_x = 1;
      } else if (t == 0) {
        one_sided_count++;
      }
    }
    if (!have_x) continue;

    dt = msg->tick - d->last_tick;
    dt_index = dt_class(d->valid, dt);
    if (d->valid) {
      double alpha = exp(-(double)dt / taus[t]);
      keep_worst(dt < (1u << 30) ? &alpha_worst : &cutoff_worst, fabs(sfh_model_alpha(tables[t], 1, dt) / 16777216.0 - alpha));
      d->fv = alpha * d->fv + (1.0 - alpha) * x;
    } else {
      d->fv = x;
    }
    d->valid = 1;
    d->last_tick = msg->tick;
    observed = 1;

    if (!st->fv_valid) {
      fprintf(stderr, "%s symbol %u: fixed-point fv invalid after an observation\n", run, symbol);
      exit(2);
    }
    error = fabs(st->fv / 65536.0 - d->fv);
    keep_worst(&y->worst[t], error);
    keep_worst(&dt_worst[t][dt_index], error);
    if (msg->action == SFH_M_ACT_TRADE) {
      keep_worst(&trade_worst[t], error);
    } else {
      int64_t spread = (int64_t)d->ask - d->bid;
      uint32_t small = d->bid_size < d->ask_size ? d->bid_size : d->ask_size;
      uint32_t large = d->bid_size > d->ask_size ? d->bid_size : d->ask_size;
      if (spread <= TIGHT_SPREAD) keep_worst(&tight_worst[t], error);
      if (spread >= WIDE_SPREAD) keep_worst(&wide_worst[t], error);
      if (small <= SMALL_SIZE) keep_worst(&small_worst[t], error);
      if (large >= LARGE_SIZE) keep_worst(&large_worst[t], error);
      if (t == 0) {
        uint64_t micro = sfh_model_microprice(d->bid, d->ask, d->bid_size, d->ask_size);
        keep_worst(&micro_worst, fabs(micro / 65536.0 - x));
        tight_count += spread <= TIGHT_SPREAD;
        wide_count += spread >= WIDE_SPREAD;
        crossed_count += spread < 0;
        small_count += small <= SMALL_SIZE;
        large_count += large >= LARGE_SIZE;
      }
    }
    if (error > overall[t].error) {
      overall[t].error = error;
      overall[t].run = run;
      overall[t].symbol = symbol;
      overall[t].update = y->updates + 1;
      overall[t].dt = dt_index ? dt : 0;
      overall[t].action = msg->action;
    }
  }
  if (!observed) return;

  y->updates++;
  total_updates++;
  dt_count[dt_index]++;
  trade_count += msg->action == SFH_M_ACT_TRADE;
  if (msg->action == SFH_M_ACT_TRADE || msg->action == SFH_M_ACT_BID || msg->action == SFH_M_ACT_ASK) {
    y->price_sum += msg->price;
    if (msg->price < y->price_min) y->price_min = msg->price;
    if (msg->price > y->price_max) y->price_max = msg->price;
  }
  if (dt_index >= 1 && dt_index <= 4) {
    e0_hit[dt & 1023u] = 1;
    e1_hit[(dt >> 10) & 1023u] = 1;
    e2_hit[(dt >> 20) & 1023u] = 1;
  }
}

static sfh_model_t *configured_model(const sfh_venue_t *venue) {
  sfh_model_t *model = sfh_model_new();
  unsigned i;
  for (i = 0; i < sfh_venue_apb_count(venue); i++) {
    uint32_t addr, data;
    sfh_venue_apb_get(venue, i, &addr, &data);
    sfh_model_apb_write(model, addr, data);
  }
  return model;
}

static int run_one(const run_t *run) {
  sfh_venue_cfg_t cfg;
  sfh_venue_t *venue = NULL, *table_venue;
  sfh_model_t *model[TAUS];
  const sfh_exp_t *tables[TAUS];
  static sfh_frame_t frame;
  static uint8_t bytes[FRAME_BYTES];
  symbol_t *symbols = calloc(SYMBOLS_PER_RUN, sizeof(symbol_t));
  uint64_t cycle, done = 0;
  unsigned s, t, i;
  int status = 0;

  sfh_venue_defaults(&cfg);
  cfg.seed = run->seed;
  cfg.symbols = SYMBOLS_PER_RUN;
  cfg.line_b_enable = 0;
  cfg.loss_a_ppm = 0;
  cfg.idle_ppm = 0;
  cfg.max_msgs = 32;
  cfg.long_idle = long_idle;

  /* exp tables from the venue's apb writes */
  for (t = 0; t < TAUS; t++) {
    cfg.tau_ns = taus[t];
    table_venue = sfh_venue_new(&cfg);
    model[t] = configured_model(table_venue);
    tables[t] = sfh_model_exp(model[t]);
    if (t == 0) venue = table_venue;
    else sfh_venue_free(table_venue);
  }
  for (s = 0; s < SYMBOLS_PER_RUN; s++) symbols[s].price_min = UINT32_MAX;

  for (cycle = 0; done < SYMBOLS_PER_RUN && cycle < CYCLE_LIMIT; cycle++) {
    uint64_t data, offered_cycle;
    uint8_t keep;
    int valid, last, user, line, fcs_bad, snapshot;
    size_t len;

    sfh_venue_line_beat(venue, SFH_V_LINE_A, cycle, &data, &keep, &valid, &last, &user);
    if (!last) continue;
    while (sfh_venue_pop_offered(venue, &line, bytes, &len, &fcs_bad, &snapshot, &offered_cycle)) {
      if (sfh_model_decode(model[0], line, bytes, len, fcs_bad, snapshot, &frame) != 0) {
        fprintf(stderr, "%s: frame at cycle %llu decodes bad\n", run->name, (unsigned long long)offered_cycle);
        status = 1;
        continue;
      }
      for (i = 0; i < frame.n_msgs && done < SYMBOLS_PER_RUN; i++) {
        const sfh_msg_t *msg = &frame.msgs[i];
        symbol_t *y;
        if (msg->action == SFH_M_ACT_NOOP) continue;
        if (msg->symbol >= SYMBOLS_PER_RUN) {
          fprintf(stderr, "%s: symbol %u out of range\n", run->name, msg->symbol);
          status = 1;
          continue;
        }
        y = &symbols[msg->symbol];
        if (y->updates >= updates_per_symbol) continue;
        step(tables, y, msg, run->name, msg->symbol);
        if (y->updates == updates_per_symbol) done++;
      }
    }
  }
  if (done < SYMBOLS_PER_RUN) {
    printf("%s: cycle limit reached with %llu of %u symbols at %llu updates\n", run->name, (unsigned long long)done,
           SYMBOLS_PER_RUN, (unsigned long long)updates_per_symbol);
    status = 1;
  }

  for (s = 0; s < SYMBOLS_PER_RUN; s++) {
    symbol_t *y = &symbols[s];
    double mean = y->updates ? y->price_sum / y->updates : 0;
    int level = mean < LOW_PRICE ? 0 : mean > HIGH_PRICE ? 2 : 1;
    class_symbols[level]++;
    if (y->price_min < lowest_price) lowest_price = y->price_min;
    if (y->price_max > highest_price) highest_price = y->price_max;
    for (t = 0; t < TAUS; t++) keep_worst(&class_worst[t][level], y->worst[t]);
    printf("%s (seed %u) symbol %u: %llu updates, price %u to %u (%s), worst error %.3e at tau %u, %.3e at tau %u\n",
           run->name, run->seed, s, (unsigned long long)y->updates, y->price_min, y->price_max, price_names[level],
           y->worst[0], taus[0], y->worst[1], taus[1]);
  }

  sfh_venue_free(venue);
  for (t = 0; t < TAUS; t++) sfh_model_free(model[t]);
  free(symbols);
  return status;
}

static unsigned hits(const uint8_t *hit) {
  unsigned n = 0, i;
  for (i = 0; i < 1024; i++) n += hit[i];
  return n;
}

int main(int argc, char **argv) {
  const double limit = ldexp(1.0, -8);
  double worst = 0;
  unsigned r, t, c;
  int status = 0;
  const char *name = "accuracy";
  char reason[256] = "";
  struct timespec start, end;

  timespec_get(&start, TIME_UTC);

  for (r = 1; r < (unsigned)argc; r++) {
    if (!strcmp(argv[r], "--long-idle")) {
      long_idle = 1;
      name = "accuracy_long_idle";
    } else {
      updates_per_symbol = strtoull(argv[r], NULL, 0);
    }
  }
  if (!updates_per_symbol) {
    printf("FAIL %s: no updates asked for\n", name);
    return 1;
  }

  for (r = 0; r < RUNS; r++) status |= run_one(&runs[r]);
  if (status) snprintf(reason, sizeof reason, "a run did not complete");

  printf("worst error per price class (price units)\n");
  for (c = 0; c < PRICE_CLASSES; c++)
    printf("  %-7s %2u symbols  tau %u: %.3e  tau %u: %.3e\n", price_names[c], class_symbols[c], taus[0],
           class_worst[0][c], taus[1], class_worst[1][c]);
  printf("worst error per tick delta (price units)\n");
  for (c = 0; c < DT_CLASSES; c++)
    printf("  %-20s %10llu updates  tau %u: %.3e  tau %u: %.3e\n", dt_names[c], (unsigned long long)dt_count[c],
           taus[0], dt_worst[0][c], taus[1], dt_worst[1][c]);
  printf("worst error per book shape (price units, tau %u then tau %u)\n", taus[0], taus[1]);
  printf("  trades               %10llu updates  %.3e  %.3e\n", (unsigned long long)trade_count, trade_worst[0], trade_worst[1]);
  printf("  spread 2 or less     %10llu updates  %.3e  %.3e  (%llu crossed)\n", (unsigned long long)tight_count,
         tight_worst[0], tight_worst[1], (unsigned long long)crossed_count);
  printf("  spread 6 or more     %10llu updates  %.3e  %.3e\n", (unsigned long long)wide_count, wide_worst[0], wide_worst[1]);
  printf("  a size of 10 or less %10llu updates  %.3e  %.3e\n", (unsigned long long)small_count, small_worst[0], small_worst[1]);
  printf("  a size of 900 or more%10llu updates  %.3e  %.3e\n", (unsigned long long)large_count, large_worst[0], large_worst[1]);
  printf("  one-sided book updates, no observation: %llu\n", (unsigned long long)one_sided_count);
  printf("microprice worst %.3e price units, decay factor worst %.3e below dt 2^30 and %.3e beyond\n", micro_worst,
         alpha_worst, cutoff_worst);
  printf("price range %.0f to %.0f\n", lowest_price, highest_price);
  printf("table entries indexed: E0 %u, E1 %u, E2 %u of 1024\n", hits(e0_hit), hits(e1_hit), hits(e2_hit));
  for (t = 0; t < TAUS; t++) {
    printf("tau %u: worst error %.3e price units (%s symbol %u, update %llu, dt %llu, action %d)\n", taus[t],
           overall[t].error, overall[t].run ? overall[t].run : "-", overall[t].symbol,
           (unsigned long long)overall[t].update, (unsigned long long)overall[t].dt, overall[t].action);
    keep_worst(&worst, overall[t].error);
  }

  timespec_get(&end, TIME_UTC);
  printf("run time %.1f s\n", (double)(end.tv_sec - start.tv_sec) + 1e-9 * (end.tv_nsec - start.tv_nsec));

  /* stimulus coverage */
  if (!reason[0] && (hits(e0_hit) < 1024 || hits(e1_hit) < 1024))
    snprintf(reason, sizeof reason, "E0 or E1 entries not all indexed");
  if (!reason[0] && !dt_count[1]) snprintf(reason, sizeof reason, "no back-to-back update");

  /* only idle steps of up to 2^33 ns reach the top table and the cut at 2^30 */
  if (!reason[0] && long_idle && hits(e2_hit) < 1024) snprintf(reason, sizeof reason, "E2 entries not all indexed");
  if (!reason[0] && long_idle && !dt_count[5]) snprintf(reason, sizeof reason, "no dt of 2^30 and beyond");
  if (!reason[0] && (!class_symbols[0] || !class_symbols[2]))
    snprintf(reason, sizeof reason, "no symbol at a low or at a high price level");
  if (!reason[0] && (!tight_count || !wide_count || !small_count || !large_count))
    snprintf(reason, sizeof reason, "a spread or size class has no update");
  if (!reason[0] && worst > limit)
    snprintf(reason, sizeof reason, "over 2^-8 (%s symbol %u)", overall[worst == overall[0].error ? 0 : 1].run,
             overall[worst == overall[0].error ? 0 : 1].symbol);

  if (reason[0]) {
    printf("FAIL %s: %s, worst error %.3e price units over %llu updates\n", name, reason, worst,
           (unsigned long long)total_updates);
    return 1;
  }
  printf("PASS %s: worst error %.3e price units over %llu updates\n", name, worst, (unsigned long long)total_updates);
  return 0;
}

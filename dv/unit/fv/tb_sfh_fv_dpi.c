#include <stdint.h>
#include <string.h>

#include "sfh_model.h"
#include "svdpi.h"

/* The state entry of sfh_fv is the model's packed entry with the high half of the last tick
   added at bit 274, so the entry is 306 bits in ten words. */
#define STATE_WORDS 10
#define TICK_HIGH_SHIFT (274 - 256)

static sfh_model_t *model;

static sfh_model_t *the_model(void) {
  if (!model) model = sfh_model_new();
  return model;
}

static void load_state(const svBitVecVal *st, sfh_state_t *s) {
  const uint32_t *w = (const uint32_t *)st;
  uint64_t pair = ((uint64_t)w[9] << 32) | w[8];

  sfh_model_state_unpack(w, s);
  s->last_tick |= (uint64_t)(uint32_t)(pair >> TICK_HIGH_SHIFT) << 32;
}

static void store_state(const sfh_state_t *s, svBitVecVal *st) {
  uint32_t w[STATE_WORDS];
  uint64_t pair;

  memset(w, 0, sizeof w);
  sfh_model_state_pack(s, w);
  pair = ((uint64_t)w[9] << 32) | w[8];
  pair |= (uint64_t)(uint32_t)((uint64_t)s->last_tick >> 32) << TICK_HIGH_SHIFT;
  w[8] = (uint32_t)pair;
  w[9] = (uint32_t)(pair >> 32);
  memcpy(st, w, sizeof w);
}

void tb_fv_model_reset(void) { sfh_model_reset(the_model()); }

void tb_fv_apb_write(unsigned addr, unsigned data) { sfh_model_apb_write(the_model(), addr, data); }

int tb_fv_apply(svBitVecVal *st, int action, unsigned long long seq, unsigned price, unsigned size, unsigned long long tick) {
  sfh_state_t s;
  sfh_msg_t msg;
  int rec;

  load_state(st, &s);
  memset(&msg, 0, sizeof msg);
  msg.action = (uint8_t)action;
  msg.seq = seq;
  msg.price = price;
  msg.size = size;
  msg.tick = tick;
  rec = sfh_model_apply(sfh_model_exp(the_model()), &s, &msg);
  store_state(&s, st);
  return rec;
}

int tb_fv_snap(svBitVecVal *st, unsigned long long n, unsigned bid, unsigned bid_size, unsigned ask, unsigned ask_size, unsigned long long tick) {
  sfh_state_t s;
  sfh_msg_t msg;
  int valid;

  load_state(st, &s);
  memset(&msg, 0, sizeof msg);
  msg.action = SFH_M_ACT_SNAPSHOT;
  msg.seq = n;
  msg.price = bid;
  msg.size = bid_size;
  msg.ask_price = ask;
  msg.ask_size = ask_size;
  msg.tick = tick;
  valid = sfh_model_snap(&s, &msg);
  store_state(&s, st);
  return valid;
}

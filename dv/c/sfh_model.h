#ifndef SFH_MODEL_H
#define SFH_MODEL_H

#include <stddef.h>
#include <stdint.h>

/* actions, as in the type table */
enum {
  SFH_M_ACT_NOOP = 0,
  SFH_M_ACT_BID = 1,
  SFH_M_ACT_ASK = 2,
  SFH_M_ACT_TRADE = 3,
  SFH_M_ACT_SNAPSHOT = 4,
  SFH_M_ACT_SIDE = 5
};

/* record kinds */
enum {
  SFH_M_RK_COMMITTED = 0,
  SFH_M_RK_PROVISIONAL = 1,
  SFH_M_RK_SPECULATIVE = 2,
  SFH_M_RK_REPLAY = 3,
  SFH_M_RK_VERDICT = 4,
  SFH_M_RK_CORRECTION = 5,
  SFH_M_RK_COMMIT = 6,
  SFH_M_RK_SYM_COMMIT = 7,
  SFH_M_RK_LOST = 8,
  SFH_M_RK_RESERVED = 9,
  SFH_M_RK_RESTORE = 10,
  SFH_M_RK_SESSION = 11
};

/* line counter indices, also the verdict of sfh_model_frame (0 is good) */
enum {
  SFH_M_LC_FRAMES = 0,
  SFH_M_LC_BAD_FCS = 1,
  SFH_M_LC_IP_HDR = 2,
  SFH_M_LC_IP_CSUM = 3,
  SFH_M_LC_UDP_LEN = 4,
  SFH_M_LC_GROUP_MISS = 5,
  SFH_M_LC_TRUNC = 6,
  SFH_M_LC_OVERRUN = 7,
  SFH_M_LC_COUNT = 8,
  SFH_M_LC_FIFO_OVF = 9,
  SFH_M_LC_UNKNOWN_TYPE = 10,
  SFH_M_LC_UNKNOWN_LOC = 11,
  SFH_M_LC_DUPLICATE = 12,
  SFH_M_LC_RETIRED = 13,
  SFH_M_LC_DROPPED = 14,
  SFH_M_LC_MESSAGES = 15
};

/* status codes of the sequencing calls */
enum {
  SFH_M_OK = 0,
  SFH_M_PENDING = 1,          /* an earlier sequence number is not known yet */
  SFH_M_ERR_LOST_APPLIED = -1, /* lost interval covers messages already applied */
  SFH_M_ERR_LOST_OFFERED = -2, /* lost interval covers a message offered in a good frame, and the window limit cannot explain it */
  SFH_M_ERR_LOST_ORDER = -3,   /* lost interval empty or overlapping an earlier one */
  SFH_M_ERR_NO_SESSION = -4,
  SFH_M_ERR_SESSION = -5,      /* session record for an unknown or current session */
  SFH_M_ERR_NO_SNAPSHOT = -6,  /* restore with no matching snapshot record offered */
  SFH_M_ERR_LATE_SNAPSHOT = -7, /* restore that the block must have discarded */
  SFH_M_ERR_NOT_STALE = -8,
  SFH_M_ERR_RANGE = -9
};

#define SFH_M_SYMBOLS 4096
#define SFH_M_TYPES 16
#define SFH_M_FIELDS 8
#define SFH_M_EXP_ENTRIES 1024
#define SFH_M_MAX_FRAME 1522
#define SFH_M_MAX_MSGS 800

/* normalized message */
typedef struct {
  uint64_t seq;      /* first + i, or N of a snapshot */
  uint8_t line;
  uint8_t action;    /* SIDE already resolved, NOOP for every no-op */
  uint16_t symbol;
  uint32_t locator;
  uint32_t price;
  uint32_t size;
  uint64_t tick;     /* timestamp >> TS_SHIFT, all 64 bits */
  uint32_t ask_price;
  uint32_t ask_size;
  uint8_t unknown_type; /* counted in UNKNOWN_TYPE */
  uint8_t unknown_loc;  /* counted in UNKNOWN_LOC */
  uint8_t cond_noop;    /* no-op by condition or by snapshot/sequenced mismatch, not counted */
  uint16_t body_len;
} sfh_msg_t;

/* per-symbol state of one bank, as in the symbol state entry */
typedef struct {
  uint32_t bid_px;
  uint32_t bid_sz;
  uint32_t ask_px;
  uint32_t ask_sz;
  uint64_t fv; /* 48 bits, 16 fraction bits */
  uint64_t last_tick;
  uint64_t applied;
  uint8_t fv_valid;
  uint8_t tick_valid;
} sfh_state_t;

/* exp tables, the arithmetic's only configuration */
typedef struct {
  uint32_t e[3][SFH_M_EXP_ENTRIES]; /* 25-bit entries */
} sfh_exp_t;

/* decoded frame */
typedef struct {
  int verdict;          /* 0 good, else the SFH_M_LC_* drop counter */
  int line;
  int snapshot;
  int vlan;
  uint64_t session;
  uint64_t first;
  uint32_t count;       /* header count */
  uint32_t n_msgs;      /* messages decoded (good frames only) */
  uint32_t unknown_type;
  uint32_t unknown_loc;
  sfh_msg_t msgs[SFH_M_MAX_MSGS];
} sfh_frame_t;

/* expected record */
typedef struct {
  uint64_t seq;
  uint64_t value;
  uint16_t symbol;
  uint8_t kind;
} sfh_rec_t;

typedef struct sfh_model sfh_model_t;

/* arithmetic helpers, exact as in the interface document */
uint16_t sfh_model_recip(unsigned index);
uint64_t sfh_model_microprice(uint32_t bid, uint32_t ask, uint32_t bid_size, uint32_t ask_size);
uint32_t sfh_model_alpha(const sfh_exp_t *exp, int tick_valid, uint64_t dt);
uint64_t sfh_model_ewma(uint64_t fv, int fv_valid, uint64_t x, uint32_t alpha);
/* returns 1 when the message produces a record (value is st->fv), 0 when at or below the applied point */
int sfh_model_apply(const sfh_exp_t *exp, sfh_state_t *st, const sfh_msg_t *msg);
/* snapshot record as of msg->seq; returns 1 when fv is valid afterwards */
int sfh_model_snap(sfh_state_t *st, const sfh_msg_t *msg);
/* state entry packed as SFH_STATE_W bits, 32-bit words, bit 0 first (9 words) */
void sfh_model_state_pack(const sfh_state_t *st, uint32_t words[9]);
void sfh_model_state_unpack(const uint32_t words[9], sfh_state_t *st);
/* hedge rule for one committed value; returns 1 when a hedge fires */
int sfh_model_hedge_rule(int *ref_valid, uint64_t *ref, uint64_t fv, uint32_t band, int *up);
/* locator hashes */
unsigned sfh_model_h0(uint32_t key);
unsigned sfh_model_h1(uint32_t key);

/* model life */
sfh_model_t *sfh_model_new(void);
void sfh_model_free(sfh_model_t *m);
/* reset and sweep: registers to reset values, tables cleared, sequencing restarted */
void sfh_model_reset(sfh_model_t *m);

/* configuration mirror */
void sfh_model_apb_write(sfh_model_t *m, uint32_t addr, uint32_t data);
uint32_t sfh_model_cfg_read(const sfh_model_t *m, uint32_t addr); /* RW registers and the mirrors of WO tables */
const sfh_exp_t *sfh_model_exp(const sfh_model_t *m);
int sfh_model_locate(const sfh_model_t *m, uint32_t locator, uint16_t *symbol);

/* frame classification and decoding, without sequencing effect */
int sfh_model_decode(const sfh_model_t *m, int line, const uint8_t *bytes, size_t len, int fcs_bad, int snapshot_flag, sfh_frame_t *out);
/* decode and offer to the in-order reference (good frames of lines A, B and R); returns the verdict */
int sfh_model_frame(sfh_model_t *m, int line, const uint8_t *bytes, size_t len, int fcs_bad, int snapshot_flag, sfh_frame_t *out);
/* strict check of lost intervals against good frames offered (default on) */
void sfh_model_set_strict_lost(sfh_model_t *m, int strict);

/* block events, taken from the record stream */
int sfh_model_lost(sfh_model_t *m, uint64_t first, uint64_t length);
int sfh_model_session(sfh_model_t *m, uint64_t session, uint64_t expected_low48);
int sfh_model_restore(sfh_model_t *m, unsigned symbol, uint64_t n, uint64_t *value, int *fv_valid);
/* recovery-stream frames and snapshot records as the block must count them: late fills, late or
   ignored snapshot records, restores still owed a RESTORE record, and records too close to the
   replay buffer limit to decide */
void sfh_model_recovery_counts(const sfh_model_t *m, uint32_t *late_fills, uint32_t *late_snaps, uint32_t *restores_due, uint32_t *undecided);
/* highest sequence number of a symbol's messages offered in the current session, zero if none */
uint64_t sfh_model_last_offered(const sfh_model_t *m, unsigned symbol);
/* lost intervals taken as window losses, because they cover messages offered in good frames */
uint32_t sfh_model_window_losses(const sfh_model_t *m);
/* every frame offered has been passed on, so the replay buffer limit of the next snapshot is exact */
void sfh_model_settled(sfh_model_t *m);
/* one past the highest number passed on, with every frame offered above it still held */
void sfh_model_passed_end(sfh_model_t *m, uint64_t end);

/* in-order reference */
int sfh_model_session_started(const sfh_model_t *m, uint64_t *session, uint64_t *start);
/* expected message record of one sequence number: has_record 0 for a no-op or a stale symbol */
int sfh_model_expect(sfh_model_t *m, uint64_t seq, int *has_record, unsigned *symbol, uint64_t *value);
/* applies everything known below seq; returns SFH_M_PENDING with *reached when a hole is met */
int sfh_model_advance(sfh_model_t *m, uint64_t seq, uint64_t *reached);
/* committed state and staleness of a symbol at the current reference point */
void sfh_model_symbol(const sfh_model_t *m, unsigned symbol, sfh_state_t *st, int *stale);
/* hedge rule with the model's per-symbol reference and band */
int sfh_model_hedge(sfh_model_t *m, unsigned symbol, uint64_t fv, int *up);

#endif

#ifndef SFH_VENUE_H
#define SFH_VENUE_H

#include <stddef.h>
#include <stdint.h>

/* lines */
enum { SFH_V_LINE_A = 0, SFH_V_LINE_B = 1, SFH_V_LINE_R = 2 };

/* per-frame plan for the directed mode */
enum {
  SFH_V_PLAN_RANDOM = 0,  /* loss and corruption drawn from the knobs */
  SFH_V_PLAN_BOTH = 1,    /* clean on both lines */
  SFH_V_PLAN_A_ONLY = 2,
  SFH_V_PLAN_B_ONLY = 3,
  SFH_V_PLAN_DROP = 4,    /* dropped on both lines, so the gap is real */
  SFH_V_PLAN_CORRUPT_A = 5, /* corrupted on A (kind from the knobs), clean on B */
  SFH_V_PLAN_CORRUPT_B = 6,
  SFH_V_PLAN_CORRUPT_BOTH = 7
};

/* corruption kinds */
enum {
  SFH_V_CORRUPT_FCS = 0,     /* bad fcs flag only */
  SFH_V_CORRUPT_FLIP = 1,    /* bit flip anywhere, with bad fcs */
  SFH_V_CORRUPT_TRUNC = 2,   /* cut short after the headers */
  SFH_V_CORRUPT_IPHDR = 3,   /* ip version or protocol */
  SFH_V_CORRUPT_CSUM = 4,    /* ip checksum */
  SFH_V_CORRUPT_UDPLEN = 5,  /* udp length */
  SFH_V_CORRUPT_MSGLEN = 6,  /* message length past the payload */
  SFH_V_CORRUPT_COUNT = 7,   /* header count off by one */
  SFH_V_CORRUPT_GROUP = 8,   /* destination port missing the filter */
  SFH_V_CORRUPT_KINDS = 9
};

/* header corruptions, drawn only when corrupt_mask has a bit above SFH_V_CORRUPT_GROUP */
enum {
  SFH_V_CORRUPT_ETHERTYPE = 9,
  SFH_V_CORRUPT_VERSION = 10,
  SFH_V_CORRUPT_IHL = 11,
  SFH_V_CORRUPT_FRAG = 12,
  SFH_V_CORRUPT_SHORT = 13,    /* udp payload shorter than the sequenced header */
  SFH_V_CORRUPT_OVERSIZE = 14  /* padded past 1,522 bytes */
};

/* sequence and count fields rewritten, with bad fcs; drawn only with the header corruptions */
enum { SFH_V_CORRUPT_SEQ = 16, SFH_V_CORRUPT_ALL = 17 };

/* knobs, probabilities in parts per million */
typedef struct {
  uint32_t seed;
  unsigned symbols;           /* 1 to 4,096 */
  unsigned unknown_syms;      /* extra locators never placed */
  uint64_t session;
  uint64_t first_seq;
  unsigned max_payload;       /* bytes of udp payload, up to 1,400 */
  unsigned max_msgs;          /* messages per frame */
  unsigned min_msgs;          /* at least this many in a frame that is no heartbeat, up to max_msgs */
  unsigned loss_a_ppm, loss_b_ppm;
  unsigned drop_both_ppm;
  unsigned corrupt_a_ppm, corrupt_b_ppm;
  unsigned corrupt_mask;      /* bit per SFH_V_CORRUPT_* kind allowed */
  unsigned heartbeat_ppm;     /* frame is a heartbeat */
  unsigned vlan_ppm;
  unsigned unknown_type_ppm;  /* message of the type the block is not told about */
  unsigned unknown_loc_ppm;
  unsigned cond_miss_ppm;     /* trade with a foreign condition code */
  unsigned lag_b;             /* cycles, 0 to 400 */
  unsigned idle_ppm;          /* chance per frame slot of an idle gap */
  unsigned idle_max;          /* cycles of such a gap */
  unsigned line_b_enable;
  unsigned loss_exclusive;    /* a frame drawn lost on both lines is sent on line B */
  unsigned hot_symbols;       /* symbols 0 to n-1 form the hot set; 0 keeps the built-in four at 30% */
  unsigned hot_share_ppm;     /* share of messages that go to the hot set */
  unsigned mute_symbol;       /* symbol index plus one that gets no message, 0 for none */
  unsigned lead_symbol;       /* symbol index plus one that takes the first message of every frame, 0 for none */
  unsigned round_robin;       /* messages go to the live symbols in turn */
  unsigned side_only;         /* every message a 32-byte side-coded bid or ask */
  unsigned symbol_walk;       /* messages outside the hot set visit the symbols in turn */
  unsigned live_symbols;      /* only symbols 0 to n-1 get messages, 0 for all */
  unsigned calm_time;         /* timestamps move by at most 3 ns a message */
  uint64_t time_jump;         /* added once to the timestamp of the next message */
  unsigned long_idle;         /* idle steps of up to 2^33 ns, for runs with no replay */
  unsigned empty_ppm;         /* message with an empty body, of unknown type */
  unsigned lane_end_ppm;      /* message of unknown type sized to end on the last byte lane of a beat */
  unsigned mark_frame;        /* source frame index plus one whose first message is of unknown type and second has an unknown locator */
  unsigned no_ifg;            /* the next frame starts in the cycle after the last beat */
  unsigned tau_ns;            /* decay constant of the exp tables */
  unsigned band;              /* hedge band, fv units */
  unsigned hedge_en;
  unsigned group;             /* group filter entry used, 0 to 7 */
  uint32_t group_ip;
  uint16_t group_port;
} sfh_venue_cfg_t;

typedef struct sfh_venue sfh_venue_t;

void sfh_venue_defaults(sfh_venue_cfg_t *cfg);
sfh_venue_t *sfh_venue_new(const sfh_venue_cfg_t *cfg);
void sfh_venue_free(sfh_venue_t *v);
/* knob by name after creation, returns -1 for an unknown name */
int sfh_venue_knob(sfh_venue_t *v, const char *name, uint64_t value);
int sfh_venue_cfg_knob(sfh_venue_cfg_t *cfg, const char *name, uint64_t value);

/* configuration, as apb writes in order */
unsigned sfh_venue_apb_count(const sfh_venue_t *v);
void sfh_venue_apb_get(const sfh_venue_t *v, unsigned index, uint32_t *addr, uint32_t *data);
uint32_t sfh_venue_locator(const sfh_venue_t *v, unsigned symbol);
/* host placement of one locator table; returns 0 when every locator found a place */
int sfh_venue_place(const uint32_t *keys, unsigned n, uint32_t *index_out);

/* live traffic: beat of a line for a cycle, cycles called in increasing order per line */
void sfh_venue_line_beat(sfh_venue_t *v, int line, uint64_t cycle, uint64_t *tdata, uint8_t *tkeep, int *tvalid, int *tlast, int *tuser);
/* stop producing new source frames after this many (0 means no limit) */
void sfh_venue_set_limit(sfh_venue_t *v, uint64_t frames);
/* directed plan of one source frame (index from 0) */
void sfh_venue_plan(sfh_venue_t *v, uint64_t frame, int plan, int corrupt_kind);
/* session change at a source frame */
void sfh_venue_session_at(sfh_venue_t *v, uint64_t frame, uint64_t session, uint64_t first_seq);
uint64_t sfh_venue_frames(const sfh_venue_t *v);   /* source frames built */
uint64_t sfh_venue_next_seq(const sfh_venue_t *v); /* one past the last sequence number built */
int sfh_venue_idle(const sfh_venue_t *v);          /* every line queue drained and the limit reached */

/* frames offered, reported at their last beat in cycle order (line A before B) */
int sfh_venue_pop_offered(sfh_venue_t *v, int *line, uint8_t *bytes, size_t *len, int *fcs_bad, int *snapshot, uint64_t *cycle);

/* recovery frames for the request agent, queued on line R */
int sfh_venue_build_retx(sfh_venue_t *v, uint64_t first, uint32_t count, unsigned max_msgs);
/* as above for a given session, current or earlier */
int sfh_venue_build_retx_session(sfh_venue_t *v, uint64_t session, uint64_t first, uint32_t count, unsigned max_msgs);
/* one frame of exactly count messages of a session, queued on line B after its last frame or on line R */
int sfh_venue_build_exact(sfh_venue_t *v, int line, uint64_t session, uint64_t first, uint32_t count);
int sfh_venue_build_snapshot(sfh_venue_t *v, const unsigned *symbols, unsigned n, uint64_t as_of, unsigned max_records);
/* recovery beats: peek the head beat, next accepts it */
int sfh_venue_r_peek(sfh_venue_t *v, uint64_t *tdata, uint8_t *tkeep, int *tlast, int *tuser);
void sfh_venue_r_next(sfh_venue_t *v, uint64_t cycle);
/* corrupt the next recovery frame built (SFH_V_CORRUPT_*) */
void sfh_venue_r_corrupt_next(sfh_venue_t *v, int kind);
/* corrupted frames queued so far per line (A, B, R) and kind */
unsigned sfh_venue_injected(const sfh_venue_t *v, int line, int kind);
/* every message of a source frame goes to one symbol */
void sfh_venue_frame_symbol(sfh_venue_t *v, uint64_t frame, unsigned symbol);

/* venue book of a symbol as of a sequence number */
void sfh_venue_book(const sfh_venue_t *v, unsigned symbol, uint64_t as_of, uint32_t *bid, uint32_t *bid_size, uint32_t *ask, uint32_t *ask_size, uint64_t *tick);

#endif

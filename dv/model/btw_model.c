#include "btw_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../sw/btw_regs.h"

#define NUM_LINES 2
#define NUM_SESSIONS 8
#define NUM_OPTIONS 16384
#define NUM_UND 1024
#define WINDOW 512
#define MAX_RECORDS 8
#define PARK_SLOTS 8
#define FRAME_RING 256
#define MAX_FRAME 2048
#define EVQ_MAX 4096
#define QTY_MAX 524287
#define DEP_RING 8192
#define HISTORY 32

/* a fill is in a message's dependency set for sure when it reached the window this many cycles
   before the message's first beat, and its verdict had not */
#define DEP_SURE_BEFORE 6
#define DEP_VERDICT_AFTER 4
/* a failed fill can cause an abort until its undo op's decision, well inside this many cycles */
#define DEP_FAILED_WINDOW 200
/* a failed verdict reaches the egress within this many cycles of its merge, and a kill takes
   effect up to KILL_LEAD cycles before the model is told of it */
#define DEP_MET_LATE 8
#define KILL_LEAD 3
/* an order starts at the earliest this many cycles after the fill that it hedges reached the
   window; the previous message of its underlying was in flight for at most RECENT_FLIGHT */
#define DECISION_LEAD 8
#define RECENT_FLIGHT 400
#define RECENT_HOST_OP 2000

typedef __int128 wide_t;

typedef struct {
  int valid;
  int und;
  int32_t units;
} option_t;

typedef struct {
  uint32_t lot;
  uint64_t recip;
  uint32_t mode;
  uint32_t band;
  uint32_t order_cap;
  uint32_t pos_cap;
  uint32_t instrument;
} lot_t;

typedef struct {
  int64_t r;
  int64_t n;
  int frozen;
} pos_t;

/* seen-map states */
enum { SLOT_UNSEEN = 0, SLOT_PENDING, SLOT_COMMITTED, SLOT_LOST };

enum { SES_DISABLED = 0, SES_LIVE = 1, SES_GAP = 2, SES_STALE = 3 };

typedef struct {
  int state;
  uint64_t next;
  uint8_t map[WINDOW];
  uint8_t pending_line[WINDOW];
  int has_mark;
  uint64_t mark;
  int timer_on;
  uint64_t timer_mark;
  long long timer_end;
} session_t;

typedef struct {
  uint32_t opt_raw;
  uint32_t side_raw;
  uint32_t qty_raw;
} record_t;

typedef struct {
  int und;
  int64_t contribution;
} fill_t;

typedef struct {
  int slot;
  uint64_t seq;
} tracked_t;

/* a line's open frame: issued records whose verdict has not arrived */
typedef struct {
  int open;
  int handle;
  int slot;
  int tracked_count;
  tracked_t tracked[2 * MAX_RECORDS];
  int fill_count;
  fill_t fills[4 * MAX_RECORDS];
  int has_prov;
  uint64_t prov;
  int beyond;
  uint64_t beyond_seq;
} open_frame_t;

typedef struct {
  int used;
  int slot;
  uint64_t seq;
  record_t rec;
  int handle;
  int frame_good;
} parked_t;

typedef struct {
  int line;
  int outcome;
  int slot;
  int record_count;
  int token_count;
  int token_byte[MAX_RECORDS + 1];
  uint64_t first_seq;
  record_t rec[MAX_RECORDS];
} frame_t;

typedef struct {
  uint32_t w[4];
  uint32_t mask[4];
} event_t;

/* an applied fill with its frame's verdict, for the dependency checks of messages */
typedef struct {
  int und;
  int line;
  int handle;
  int good;
  long long merge;
  long long verdict;
} dep_t;

enum { FAULT_NONE = 0, FAULT_SINGLE = 1, FAULT_DOUBLE = 2 };

/* a position as it stood from cycle t on */
typedef struct {
  long long t;
  int64_t r;
  int64_t n;
  int frozen;
} history_t;

static struct {
  int line_b;
  int coalesce;

  /* registers */
  uint32_t gap_timer;
  uint32_t scrub_interval;
  uint32_t clordid;
  uint32_t side_codes;
  uint32_t tpl_length;
  uint32_t field[4];
  uint32_t cmd_arg[8];
  uint32_t cmd_done;
  uint32_t cmd_result;
  uint32_t result[8];
  uint32_t line_ip[NUM_LINES][NUM_SESSIONS];
  uint32_t line_port[NUM_LINES][NUM_SESSIONS];
  uint32_t session_id[NUM_SESSIONS];
  uint8_t tpl[128];
  uint32_t counter[80];
  int armed;
  int evq_overflow;
  int opt_index_lost;
  int msg_in_flight;
  int killed_in_flight;
  long long msg_first;
  long long kill_cycle;

  /* tables */
  option_t opt[NUM_OPTIONS];
  lot_t lot[NUM_UND];
  pos_t pos[NUM_UND];
  pos_t snap_pos[NUM_UND];
  lot_t snap_lot[NUM_UND];

  /* window */
  session_t ses[NUM_SESSIONS];
  open_frame_t open[NUM_LINES];
  parked_t park[NUM_LINES][PARK_SLOTS];
  long long now;

  /* receive */
  uint8_t rx_bytes[MAX_FRAME];
  frame_t frame[FRAME_RING];
  int frame_next;

  /* events: every event raised; queued ones count toward the thresholds */
  event_t evq[EVQ_MAX];
  int evq_count;

  /* memory faults injected by the testbench; option bits 1:0 index word, 3:2 units word */
  uint8_t opt_fault[NUM_OPTIONS];
  uint8_t pos_fault[NUM_UND];
  uint8_t lot_fault[NUM_UND];

  dep_t dep[DEP_RING];
  int dep_next;

  /* recent positions, and the last message end and host op of each underlying */
  history_t history[NUM_UND][HISTORY];
  int history_next[NUM_UND];
  long long last_end[NUM_UND];
  long long last_units[NUM_UND];
  long long last_host_op[NUM_UND];
} m;

static void update_session(int slot, int reopened);

/* events */
static void raise_event_masked(const uint32_t w[4], const uint32_t mask[4]) {
  int critical = ((w[0] >> 24) & 0xFF) < 0x10;
  int limit = critical ? BTW_EVQ_DEPTH : BTW_EVQ_DEPTH - BTW_EVQ_CRITICAL_RESERVE;
  if (m.evq_count >= (int)limit || m.evq_count >= EVQ_MAX) {
    if (critical)
      m.evq_overflow = 1;
    else
      m.counter[BTW_CNT_PIPE_EVT_DROP]++;
    return;
  }
  event_t *e = &m.evq[m.evq_count++];
  memcpy(e->w, w, sizeof e->w);
  memcpy(e->mask, mask, sizeof e->mask);
}

static void raise_event(uint32_t w0, uint32_t w1, uint32_t w2, uint32_t w3, uint32_t w2_mask) {
  const uint32_t w[4] = {w0, w1, w2, w3};
  const uint32_t mask[4] = {0xFFFFFFFFu, 0xFFFFFFFFu, w2_mask, 0xFFFFFFFFu};
  raise_event_masked(w, mask);
}

static uint32_t evt_w0(uint32_t type, uint32_t low) { return (type << 24) | (low & 0xFFFFFFu); }

int btw_model_evt_match(int w0, int w1, int w2, int w3) {
  uint32_t w[4] = {(uint32_t)w0, (uint32_t)w1, (uint32_t)w2, (uint32_t)w3};
  for (int i = 0; i < m.evq_count; i++) {
    int hit = 1;
    for (int j = 0; j < 4; j++)
      if ((w[j] & m.evq[i].mask[j]) != (m.evq[i].w[j] & m.evq[i].mask[j])) hit = 0;
    if (hit) {
      memmove(&m.evq[i], &m.evq[i + 1], (size_t)(m.evq_count - i - 1) * sizeof(event_t));
      m.evq_count--;
      return 1;
    }
  }
  return 0;
}

int btw_model_evt_pending(void) { return m.evq_count; }

void btw_model_evt_clear(void) { m.evq_count = 0; }

int btw_model_evt_word(int index, int word) {
  if (index < 0 || index >= m.evq_count || word < 0 || word > 3) return 0;
  return (int)m.evq[index].w[word];
}

/* positions */
static int fits_signed(wide_t value, int bits) {
  wide_t limit = (wide_t)1 << (bits - 1);
  return value >= -limit && value < limit;
}

static void record_state(int und) {
  history_t *h = &m.history[und][m.history_next[und]];
  m.history_next[und] = (m.history_next[und] + 1) % HISTORY;
  h->t = m.now;
  h->r = m.pos[und].r;
  h->n = m.pos[und].n;
  h->frozen = m.pos[und].frozen;
}

static void freeze(int und, uint32_t reason) {
  m.pos[und].frozen = 1;
  record_state(und);
  raise_event(evt_w0(BTW_EVT_FROZEN, (reason << 20) | (uint32_t)und), 0, 0, 0, 0xFFFFFFFFu);
}

static void apply_residual(int und, wide_t delta) {
  wide_t result = (wide_t)m.pos[und].r + delta;
  if (!fits_signed(result, 64)) {
    freeze(und, BTW_FRZ_RESIDUAL_OVF);
    return;
  }
  m.pos[und].r = (int64_t)result;
  record_state(und);
}

static void apply_order(int und, wide_t units_delta_r, wide_t units_delta_n) {
  wide_t r = (wide_t)m.pos[und].r + units_delta_r * 65536;
  wide_t n = (wide_t)m.pos[und].n + units_delta_n;
  if (!fits_signed(r, 64)) {
    freeze(und, BTW_FRZ_RESIDUAL_OVF);
    return;
  }
  if (!fits_signed(n, 48)) {
    freeze(und, BTW_FRZ_NET_OVF);
    return;
  }
  m.pos[und].r = (int64_t)r;
  m.pos[und].n = (int64_t)n;
  record_state(und);
}

/* every op reads the position and the lot entry of its underlying */
static void pos_touch(int und) {
  if (m.pos_fault[und] == FAULT_SINGLE) m.counter[BTW_CNT_ECC_POS_CORR]++;
  if (m.pos_fault[und] == FAULT_DOUBLE) {
    m.counter[BTW_CNT_ECC_POS_UNCORR]++;
    m.pos[und].r = 0;
    m.pos[und].n = 0;
    freeze(und, BTW_FRZ_POS_ECC);
    m.last_host_op[und] = m.now;
  }
  m.pos_fault[und] = FAULT_NONE;
}

static void lot_touch(int und) {
  if (m.lot_fault[und] == FAULT_SINGLE) m.counter[BTW_CNT_ECC_LOT_CORR]++;
  if (m.lot_fault[und] == FAULT_DOUBLE) {
    m.counter[BTW_CNT_ECC_LOT_UNCORR]++;
    memset(&m.lot[und], 0, sizeof m.lot[und]);
    freeze(und, BTW_FRZ_LOT_ECC);
  }
  m.lot_fault[und] = FAULT_NONE;
}

static void op_touch(int und) {
  pos_touch(und);
  lot_touch(und);
}

void btw_model_fault(int array, int index, int part, int flips) {
  uint8_t kind = flips >= 2 ? FAULT_DOUBLE : flips == 1 ? FAULT_SINGLE : FAULT_NONE;
  if (array == BTW_MEM_OPT) {
    uint8_t *f = &m.opt_fault[index & (NUM_OPTIONS - 1)];
    int shift = part == BTW_OPT_PART_INDEX ? 0 : 2;
    *f = (uint8_t)((*f & ~(3u << shift)) | ((uint32_t)kind << shift));
  } else if (array == BTW_MEM_POS) {
    m.pos_fault[index & (NUM_UND - 1)] = kind;
  } else {
    m.lot_fault[index & (NUM_UND - 1)] = kind;
  }
}

/* the model keeps no copy of the order queue and event queue RAMs, so a test that flips bits
   there names the detections it expects */
void btw_model_ecc_expect(int counter, int count) {
  if (counter >= (int)BTW_CNT_ECC_OPT_CORR && counter <= (int)BTW_CNT_ECC_EVQ_UNCORR) m.counter[counter] += (uint32_t)count;
}

/* an uncorrectable word in the queue of underlyings, met by the order queue */
void btw_model_queue_lost(void) {
  m.counter[BTW_CNT_ECC_ORD_UNCORR]++;
  raise_event(evt_w0(BTW_EVT_QUEUE_REBUILD, 0), 0, 0, 0, 0xFFFFFFFFu);
}

/* every read of an option word counts what it meets, once per counter, and a word that can be
   corrected whole is written back */
static uint8_t opt_read(uint32_t opt) {
  uint8_t *fault = &m.opt_fault[opt & (NUM_OPTIONS - 1)];
  uint8_t seen = *fault;
  int index_fault = seen & 3;
  int units_fault = seen >> 2;
  if (index_fault == FAULT_DOUBLE || units_fault == FAULT_DOUBLE)
    m.counter[BTW_CNT_ECC_OPT_UNCORR]++;
  else
    *fault = 0;
  if (index_fault == FAULT_SINGLE || units_fault == FAULT_SINGLE) m.counter[BTW_CNT_ECC_OPT_CORR]++;
  return seen;
}

/* one scrub pass reads every entry once */
void btw_model_scrub_pass(void) {
  for (int i = 0; i < NUM_OPTIONS; i++) opt_read((uint32_t)i);
}

/* hedge decision, steps 1 to 8 */
static int decide(const pos_t *p, const lot_t *l, wide_t inflight, int *sell, int *lots, long long *qty) {
  *sell = 0;
  *lots = 0;
  *qty = 0;
  wide_t r_eff = (wide_t)p->r - inflight * 65536;
  if (p->frozen || l->lot == 0) return 0;

  wide_t a = r_eff < 0 ? -r_eff : r_eff;
  int is_sell = r_eff > 0;
  wide_t sigma = is_sell ? 1 : -1;
  if (a < (wide_t)l->band * 65536) return 0;

  wide_t d = a >> 16;
  wide_t f = a & 0xFFFF;
  wide_t d_cap = (wide_t)l->lot * 65536;
  if (d >= d_cap) {
    d = d_cap;
    f = 0;
  }

  wide_t q0 = d / l->lot;
  wide_t r = d - q0 * l->lot;
  wide_t q = q0;
  if (l->mode == BTW_ROUND_NEAREST && 2 * (r * 65536 + f) >= (wide_t)l->lot * 65536) q = q0 + 1;
  if (l->mode == BTW_ROUND_AWAY && (r != 0 || f != 0)) q = q0 + 1;

  wide_t headroom = (wide_t)l->pos_cap - sigma * ((wide_t)p->n + inflight);
  wide_t k_cap = 0;
  if (headroom > 0) k_cap = (headroom < d_cap ? headroom : d_cap) / l->lot;

  wide_t k = q;
  if ((wide_t)l->order_cap < k) k = l->order_cap;
  if (k_cap < k) k = k_cap;
  if (k <= 0) return 0;

  *sell = is_sell;
  *lots = (int)k;
  *qty = (long long)(k * l->lot);
  return 1;
}

int btw_model_gap_inhibit(void) {
  for (int s = 0; s < NUM_SESSIONS; s++) {
    if (m.ses[s].state == SES_GAP || m.ses[s].state == SES_STALE) return 1;
    for (int l = 0; l < NUM_LINES; l++)
      if (m.open[l].open && m.open[l].slot == s && m.open[l].beyond && m.ses[s].state != SES_DISABLED) return 1;
  }
  return 0;
}

int btw_model_inhibit(void) { return btw_model_gap_inhibit() || m.evq_overflow || m.opt_index_lost; }

int btw_model_armed(void) { return m.armed; }

/* window bookkeeping */
static uint8_t *map_at(session_t *s, uint64_t seq) { return &s->map[seq & (WINDOW - 1)]; }

static int in_window(const session_t *s, uint64_t seq) { return seq >= s->next && seq - s->next < WINDOW; }

static int is_pending_on(int line, int slot, uint64_t seq) {
  session_t *s = &m.ses[slot];
  if (!in_window(s, seq)) return 0;
  return *map_at(s, seq) == SLOT_PENDING && s->pending_line[seq & (WINDOW - 1)] == line;
}

static int parked_index(int line, int slot, uint64_t seq) {
  for (int i = 0; i < PARK_SLOTS; i++)
    if (m.park[line][i].used && m.park[line][i].slot == slot && m.park[line][i].seq == seq) return i;
  return -1;
}

static void advance_next(session_t *s) {
  while (*map_at(s, s->next) == SLOT_COMMITTED || *map_at(s, s->next) == SLOT_LOST) {
    *map_at(s, s->next) = SLOT_UNSEEN;
    s->next++;
  }
}

static int top_number(int slot, uint64_t *top) {
  session_t *s = &m.ses[slot];
  int have = 0;
  if (s->has_mark) {
    *top = s->mark;
    have = 1;
  }
  for (int l = 0; l < NUM_LINES; l++) {
    open_frame_t *f = &m.open[l];
    if (f->open && f->slot == slot && f->has_prov) {
      if (!have || f->prov > *top) *top = f->prov;
      have = 1;
    }
  }
  return have;
}

static int lowest_unseen(int slot, uint64_t limit_exclusive, uint64_t *first) {
  session_t *s = &m.ses[slot];
  for (uint64_t q = s->next; q < limit_exclusive && q - s->next < WINDOW; q++)
    if (*map_at(s, q) == SLOT_UNSEEN) {
      *first = q;
      return 1;
    }
  return 0;
}

/* a timer never runs while the period is zero */
static void timer_start(session_t *s) {
  s->timer_on = m.gap_timer != 0;
  s->timer_mark = s->mark;
  s->timer_end = m.now + (long long)m.gap_timer;
}

static void update_session(int slot, int reopened) {
  session_t *s = &m.ses[slot];
  if (s->state == SES_DISABLED) return;

  /* a stale session has no gap events and no timer */
  if (s->state == SES_STALE) {
    s->timer_on = 0;
    return;
  }

  uint64_t first = 0;
  int hole_below_mark = s->has_mark && lowest_unseen(slot, s->mark, &first);
  if (!hole_below_mark)
    s->timer_on = 0;
  else if (!s->timer_on || reopened)
    timer_start(s);

  uint64_t top = 0;
  int gap = top_number(slot, &top) && lowest_unseen(slot, top + 1, &first);
  if (gap && s->state == SES_LIVE) {
    s->state = SES_GAP;
    raise_event(evt_w0(BTW_EVT_GAP_OPEN, (uint32_t)slot << 16), (uint32_t)first, (uint32_t)(first >> 32), 0,
                0xFFFFFFFFu);
  } else if (!gap && s->state == SES_GAP) {
    s->state = SES_LIVE;
    raise_event(evt_w0(BTW_EVT_GAP_CLOSE, (uint32_t)slot << 16), (uint32_t)s->next, (uint32_t)(s->next >> 32), 0,
                0xFFFFFFFFu);
  }
}

static void timer_expire(int slot) {
  session_t *s = &m.ses[slot];
  uint64_t first = 0;
  uint32_t count = 0;
  for (uint64_t q = s->next; q <= s->timer_mark && q - s->next < WINDOW; q++)
    if (*map_at(s, q) == SLOT_UNSEEN) {
      if (count == 0) first = q;
      *map_at(s, q) = SLOT_LOST;
      count++;
    }
  if (count) {
    raise_event(evt_w0(BTW_EVT_LOST, (uint32_t)slot << 16), (uint32_t)first, (uint32_t)(first >> 32), count,
                0xFFFFFFFFu);
    m.counter[BTW_CNT_WIN_LOST]++;
  }
  advance_next(s);
  s->timer_on = 0;
  update_session(slot, 0);
}

void btw_model_tick(long long cycle) {
  for (int slot = 0; slot < NUM_SESSIONS; slot++) {
    session_t *s = &m.ses[slot];
    while (s->state != SES_DISABLED && s->timer_on && s->timer_end <= cycle) {
      long long saved = m.now;
      m.now = s->timer_end;
      timer_expire(slot);
      m.now = saved > m.now ? saved : m.now;
    }
  }
  if (cycle > m.now) m.now = cycle;
}

/* records through lookup into the positions */
static void reject(int line, int slot, uint64_t seq, const record_t *rec, uint32_t reason) {
  uint32_t low = (reason << 20) | ((uint32_t)line << 19) | ((uint32_t)slot << 16) | (rec->opt_raw & 0xFFFF);
  raise_event(evt_w0(BTW_EVT_RECORD_REJECTED, low), (uint32_t)seq, (uint32_t)(seq >> 32),
              ((rec->side_raw & 0xFF) << 24) | (rec->qty_raw & 0xFFFFFF), 0xFFFFFFFFu);
  m.counter[BTW_CNT_PIPE_REJECTED]++;
}

/* returns the underlying of an applied fill, or -1 */
static int issue_fill(int line, int slot, uint64_t seq, const record_t *rec, open_frame_t *pending_frame) {
  uint32_t reason = 0;
  if (rec->opt_raw >= NUM_OPTIONS)
    reason = BTW_REJ_OPT_ID;
  else if (rec->side_raw > 1)
    reason = BTW_REJ_SIDE;
  else if (rec->qty_raw == 0 || rec->qty_raw > QTY_MAX)
    reason = BTW_REJ_QTY;

  /* option lookup */
  uint8_t fault = rec->opt_raw < NUM_OPTIONS ? opt_read(rec->opt_raw) : 0;
  if (!reason) {
    if ((fault & 3) == FAULT_DOUBLE) {
      m.opt_index_lost = 1;
      raise_event(evt_w0(BTW_EVT_OPT_INDEX_LOST, rec->opt_raw & (NUM_OPTIONS - 1)), 0, 0, 0, 0xFFFFFFFFu);
      reason = BTW_REJ_OPT_UND_ECC;
    } else if ((fault >> 2) == FAULT_DOUBLE) {
      reason = m.opt[rec->opt_raw].valid ? BTW_REJ_OPT_DATA_ECC : BTW_REJ_OPT_INVALID;
    }
    if (!reason && !m.opt[rec->opt_raw].valid) reason = BTW_REJ_OPT_INVALID;
  }
  if (reason) {
    reject(line, slot, seq, rec, reason);
    if (reason == BTW_REJ_OPT_DATA_ECC) {
      op_touch(m.opt[rec->opt_raw].und);
      freeze(m.opt[rec->opt_raw].und, BTW_FRZ_OPT_ECC);
    }
    return -1;
  }

  const option_t *o = &m.opt[rec->opt_raw];
  int64_t c = (int64_t)rec->qty_raw * (int64_t)o->units;
  if (rec->side_raw) c = -c;
  op_touch(o->und);
  apply_residual(o->und, c);
  if (pending_frame && pending_frame->fill_count < (int)(sizeof pending_frame->fills / sizeof pending_frame->fills[0])) {
    pending_frame->fills[pending_frame->fill_count].und = o->und;
    pending_frame->fills[pending_frame->fill_count].contribution = c;
    pending_frame->fill_count++;

    dep_t *d = &m.dep[m.dep_next];
    m.dep_next = (m.dep_next + 1) % DEP_RING;
    d->und = o->und;
    d->line = line;
    d->handle = pending_frame->handle;
    d->good = m.frame[pending_frame->handle % FRAME_RING].outcome == BTW_RX_OK;
    d->merge = m.now;
    d->verdict = -1;
  }
  return o->und;
}

static void track(open_frame_t *f, int slot, uint64_t seq) {
  f->tracked[f->tracked_count].slot = slot;
  f->tracked[f->tracked_count].seq = seq;
  f->tracked_count++;
  if (!f->has_prov || seq > f->prov) f->prov = seq;
  f->has_prov = 1;
}

static void open_frame(int line, int handle, int slot) {
  open_frame_t *f = &m.open[line];
  if (f->open && f->handle == handle) return;
  memset(f, 0, sizeof *f);
  f->open = 1;
  f->handle = handle;
  f->slot = slot;
}

static int record_token(int line, int handle, const frame_t *fr, int index) {
  int slot = fr->slot;
  uint64_t seq = fr->first_seq + (uint64_t)index;
  const record_t *rec = &fr->rec[index];
  session_t *s = &m.ses[slot];
  int other = line ^ 1;

  open_frame(line, handle, slot);
  open_frame_t *f = &m.open[line];

  /* records that are not issued are looked up all the same */
  if (s->state == SES_DISABLED) {
    if (rec->opt_raw < NUM_OPTIONS) opt_read(rec->opt_raw);
    m.counter[BTW_CNT_WIN_DISABLED]++;
    return -1;
  }

  int und = -1;
  int issued = 0;
  int seen_done = in_window(s, seq) && (*map_at(s, seq) == SLOT_COMMITTED || *map_at(s, seq) == SLOT_LOST);
  if (seq < s->next || seen_done || parked_index(line, slot, seq) >= 0 || parked_index(other, slot, seq) >= 0 ||
      is_pending_on(line, slot, seq)) {
    m.counter[BTW_CNT_WIN_DUPLICATE]++;
  } else if (is_pending_on(other, slot, seq)) {
    int free_slot = -1;
    for (int i = 0; i < PARK_SLOTS && free_slot < 0; i++)
      if (!m.park[line][i].used) free_slot = i;
    if (free_slot < 0) {
      m.counter[BTW_CNT_WIN_DUPLICATE]++;
    } else {
      parked_t *p = &m.park[line][free_slot];
      p->used = 1;
      p->slot = slot;
      p->seq = seq;
      p->rec = *rec;
      p->handle = handle;
      p->frame_good = 0;
      m.counter[BTW_CNT_WIN_PARKED]++;
    }
  } else if (seq - s->next < WINDOW) {
    m.counter[BTW_CNT_WIN_ACCEPTED]++;
    *map_at(s, seq) = SLOT_PENDING;
    s->pending_line[seq & (WINDOW - 1)] = (uint8_t)line;
    track(f, slot, seq);
    und = issue_fill(line, slot, seq, rec, f);
    issued = 1;
  } else if (!f->beyond) {
    f->beyond = 1;
    f->beyond_seq = seq;
  }
  if (!issued && rec->opt_raw < NUM_OPTIONS) opt_read(rec->opt_raw);
  update_session(slot, 0);
  return und;
}

static void verdict_token(int line, int handle, int good) {
  open_frame_t *f = &m.open[line];
  int other = line ^ 1;
  if (!f->open || f->handle != handle) return;
  int slot = f->slot;
  session_t *s = &m.ses[slot];
  int reopened = 0;
  int had_mark = s->has_mark;
  uint64_t mark_before = s->mark;

  for (int i = 0; i < DEP_RING; i++)
    if (m.dep[i].verdict < 0 && m.dep[i].line == line && m.dep[i].handle == handle && m.dep[i].merge > 0)
      m.dep[i].verdict = m.now;

  if (good) {
    for (int i = 0; i < f->tracked_count; i++) {
      uint64_t seq = f->tracked[i].seq;
      if (!is_pending_on(line, slot, seq)) continue;
      *map_at(s, seq) = SLOT_COMMITTED;
      int p = parked_index(other, slot, seq);
      if (p >= 0) m.park[other][p].used = 0;
    }
    if (f->has_prov && (!s->has_mark || f->prov > s->mark)) {
      s->mark = f->prov;
      s->has_mark = 1;
    }
    advance_next(s);
    for (int i = 0; i < PARK_SLOTS; i++)
      if (m.park[line][i].used && m.park[line][i].handle == handle) m.park[line][i].frame_good = 1;
    if (f->beyond && s->state != SES_DISABLED && s->state != SES_STALE) {
      s->state = SES_STALE;
      s->timer_on = 0;
      raise_event(evt_w0(BTW_EVT_STALE, (uint32_t)slot << 16), (uint32_t)f->beyond_seq,
                  (uint32_t)(f->beyond_seq >> 32), 0, 0xFFFFFFFFu);
      m.counter[BTW_CNT_WIN_STALE]++;
    }
  } else {
    for (int i = 0; i < f->fill_count; i++) {
      op_touch(f->fills[i].und);
      apply_residual(f->fills[i].und, -(wide_t)f->fills[i].contribution);
      m.counter[BTW_CNT_PIPE_UNDONE]++;
    }
    f->fill_count = 0;
    for (int i = 0; i < f->tracked_count; i++) {
      uint64_t seq = f->tracked[i].seq;
      if (!is_pending_on(line, slot, seq)) continue;
      *map_at(s, seq) = SLOT_UNSEEN;
      int p = parked_index(other, slot, seq);
      if (p < 0) {
        /* a reopened hole lies below the committed mark as it stood before the verdict */
        if (had_mark && seq < mark_before) reopened = 1;
        continue;
      }
      parked_t copy = m.park[other][p];
      m.park[other][p].used = 0;
      m.counter[BTW_CNT_WIN_REPLAYED]++;
      open_frame_t *of = &m.open[other];
      if (!copy.frame_good && of->open && of->handle == copy.handle) {
        *map_at(s, seq) = SLOT_PENDING;
        s->pending_line[seq & (WINDOW - 1)] = (uint8_t)other;
        track(of, slot, seq);
        issue_fill(other, slot, seq, &copy.rec, of);
      } else {
        *map_at(s, seq) = SLOT_COMMITTED;
        if (!s->has_mark || seq > s->mark) {
          s->mark = seq;
          s->has_mark = 1;
        }
        issue_fill(other, slot, seq, &copy.rec, NULL);
      }
    }
    advance_next(s);
    for (int i = 0; i < PARK_SLOTS; i++)
      if (m.park[line][i].used && m.park[line][i].handle == handle) m.park[line][i].used = 0;
  }

  f->open = 0;
  f->has_prov = 0;
  f->beyond = 0;
  update_session(slot, reopened);
}

/* session commands detach the window from fills already issued */
static void session_command(int slot, int enable, uint64_t first) {
  session_t *s = &m.ses[slot];
  memset(s, 0, sizeof *s);
  s->state = enable ? SES_LIVE : SES_DISABLED;
  s->next = first;
  for (int l = 0; l < NUM_LINES; l++) {
    open_frame_t *f = &m.open[l];
    if (f->open && f->slot == slot) {
      f->tracked_count = 0;
      f->has_prov = 0;
      f->beyond = 0;
    }
    for (int i = 0; i < PARK_SLOTS; i++)
      if (m.park[l][i].slot == slot) m.park[l][i].used = 0;
  }
}

/* receive parsing */
void btw_model_rx_byte(int index, int value) {
  if (index >= 0 && index < MAX_FRAME) m.rx_bytes[index] = (uint8_t)value;
}

static uint32_t be16(const uint8_t *b) { return ((uint32_t)b[0] << 8) | b[1]; }
static uint32_t be32(const uint8_t *b) { return (be16(b) << 16) | be16(b + 2); }

static uint32_t ones_sum(const uint8_t *b, int len, uint32_t sum) {
  for (int i = 0; i < len; i += 2) sum += ((uint32_t)b[i] << 8) | (i + 1 < len ? b[i + 1] : 0);
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  return sum;
}

static int parse(frame_t *fr, int line, int len, int mac_error) {
  const uint8_t *b = m.rx_bytes;
  fr->token_count = 0;
  fr->record_count = 0;

  /* every check below decides at the last byte it needs */
  if (len < 14) return BTW_RX_DROP_SHORT;
  int ip = 14;
  uint32_t type = be16(b + 12);
  if (type == 0x8100) {
    if (len < 18) return BTW_RX_DROP_SHORT;
    if (be16(b + 16) != 0x0800) return BTW_RX_DROP_ETH;
    ip = 18;
  } else if (type != 0x0800) {
    return BTW_RX_DROP_ETH;
  }

  if (len <= ip) return BTW_RX_DROP_SHORT;
  if (b[ip] != 0x45) return BTW_RX_DROP_IP_HDR;
  if (len <= ip + 7) return BTW_RX_DROP_SHORT;
  if ((b[ip + 6] & 0x20) || (be16(b + ip + 6) & 0x1FFF)) return BTW_RX_DROP_IP_HDR;
  if (len <= ip + 9) return BTW_RX_DROP_SHORT;
  if (b[ip + 9] != 17) return BTW_RX_DROP_IP_HDR;
  if (len <= ip + 19) return BTW_RX_DROP_SHORT;
  if (ones_sum(b + ip, 20, 0) != 0xFFFF) return BTW_RX_DROP_IP_CSUM;

  int udp = ip + 20;
  if (len <= udp + 3) return BTW_RX_DROP_SHORT;
  uint32_t dst = be32(b + ip + 16);
  uint32_t port = be16(b + udp + 2);
  int slot = -1;
  for (int s = 0; s < NUM_SESSIONS && slot < 0; s++)
    if (m.line_port[line][s] != 0 && m.line_port[line][s] == port && m.line_ip[line][s] == dst) slot = s;
  if (slot < 0) return BTW_RX_DROP_NO_MATCH;
  fr->slot = slot;

  int feed = udp + 8;
  if (len <= feed + 3) return BTW_RX_DROP_SHORT;
  if (be32(b + feed) != m.session_id[slot]) return BTW_RX_DROP_FEED_HDR;
  if (len <= feed + 13) return BTW_RX_DROP_SHORT;
  uint32_t count = be16(b + feed + 12);
  uint32_t udp_len = be16(b + udp + 4);
  uint32_t ip_len = be16(b + ip + 2);
  if (count < 1 || count > MAX_RECORDS || udp_len != 24 + 32 * count || ip_len != 20 + udp_len)
    return BTW_RX_DROP_FEED_HDR;
  fr->first_seq = ((uint64_t)be32(b + feed + 4) << 32) | be32(b + feed + 8);

  /* a record whose quantity completes in the last beat is never issued */
  int rec0 = feed + 16;
  int last_beat = (len - 1) / 8;
  if (len <= rec0 + 11 || (rec0 + 11) / 8 >= last_beat) return BTW_RX_DROP_SHORT;

  for (uint32_t i = 0; i < count; i++) {
    int start = rec0 + 32 * (int)i;
    if (len <= start + 11 || (start + 11) / 8 >= last_beat) break;
    fr->rec[i].opt_raw = be32(b + start);
    fr->rec[i].side_raw = b[start + 4];
    fr->rec[i].qty_raw = be32(b + start + 8);
    fr->token_byte[fr->record_count++] = start + 11;
  }
  fr->token_byte[fr->record_count] = len - 1;
  fr->token_count = fr->record_count + 1;

  if (mac_error) return BTW_RX_MAC_ERR;
  if (len != ip + (int)ip_len) return BTW_RX_LEN;
  uint32_t csum = be16(b + udp + 6);
  if (csum != 0) {
    uint8_t pseudo[12];
    memcpy(pseudo, b + ip + 12, 8);
    pseudo[8] = 0;
    pseudo[9] = 17;
    pseudo[10] = (uint8_t)(udp_len >> 8);
    pseudo[11] = (uint8_t)udp_len;
    uint32_t sum = ones_sum(pseudo, 12, 0);
    sum = ones_sum(b + udp, (int)udp_len, sum);
    if (sum != 0xFFFF) return BTW_RX_UDP_CSUM;
  }
  return BTW_RX_OK;
}

int btw_model_rx_frame(int line, int length, int mac_error, int init_busy) {
  int handle = m.frame_next;
  m.frame_next = (m.frame_next + 1) % FRAME_RING;
  frame_t *fr = &m.frame[handle];
  memset(fr, 0, sizeof *fr);
  fr->line = line;
  if (length > MAX_FRAME) length = MAX_FRAME;

  uint32_t base = BTW_CNT_RX_BASE(line);
  if (init_busy) {
    fr->outcome = BTW_RX_DROP_INIT;
    m.counter[base + BTW_CNT_RX_DROP_INIT]++;
    return handle;
  }
  fr->outcome = parse(fr, line, length, mac_error);

  static const uint32_t drop_counter[] = {0,
                                          BTW_CNT_RX_VRD_MAC_ERR,
                                          BTW_CNT_RX_VRD_UDP_CSUM,
                                          BTW_CNT_RX_VRD_LEN,
                                          BTW_CNT_RX_DROP_ETH,
                                          BTW_CNT_RX_DROP_IP_HDR,
                                          BTW_CNT_RX_DROP_IP_CSUM,
                                          BTW_CNT_RX_DROP_NO_MATCH,
                                          BTW_CNT_RX_DROP_FEED_HDR,
                                          BTW_CNT_RX_DROP_SHORT,
                                          BTW_CNT_RX_DROP_INIT};
  if (fr->outcome != BTW_RX_OK) m.counter[base + drop_counter[fr->outcome]]++;
  if (fr->record_count) {
    m.counter[base + BTW_CNT_RX_FRAMES]++;
    m.counter[base + BTW_CNT_RX_RECORDS] += (uint32_t)fr->record_count;
  }
  return handle;
}

int btw_model_rx_outcome(int handle) { return m.frame[handle % FRAME_RING].outcome; }

int btw_model_rx_tokens(int handle) { return m.frame[handle % FRAME_RING].token_count; }

int btw_model_rx_token_byte(int handle, int token) {
  const frame_t *fr = &m.frame[handle % FRAME_RING];
  if (token < 0 || token >= fr->token_count) return -1;
  return fr->token_byte[token];
}

/* one token through the merge; a fill returns its underlying and, in bit 16, whether the
   decision after it is an order with nothing in flight */
int btw_model_merge(int handle, int token, long long cycle) {
  const frame_t *fr = &m.frame[handle % FRAME_RING];
  btw_model_tick(cycle);
  if (token < 0 || token >= fr->token_count) return -1;
  if (token == fr->record_count) {
    verdict_token(fr->line, handle, fr->outcome == BTW_RX_OK);
    return -1;
  }
  int und = record_token(fr->line, handle, fr, token);
  if (und < 0) return -1;
  int sell, lots;
  long long qty;
  int order = m.armed && !btw_model_inhibit() && decide(&m.pos[und], &m.lot[und], 0, &sell, &lots, &qty);
  return und | (order << 16);
}

/* egress */
void btw_model_msg_start(void) {
  memcpy(m.snap_pos, m.pos, sizeof m.pos);
  memcpy(m.snap_lot, m.lot, sizeof m.lot);
  m.msg_in_flight = 1;
  m.msg_first = m.now;
  /* a first beat in the cycle after a kill belongs to an order that started no later than
     the kill, so the kill aborts it */
  m.killed_in_flight = m.kill_cycle >= 0 && m.kill_cycle >= m.now - 1;
}

int btw_model_msg_decide(int und, int *sell, int *lots, long long *qty) {
  und &= NUM_UND - 1;
  return decide(&m.snap_pos[und], &m.snap_lot[und], 0, sell, lots, qty);
}

int btw_model_decide_now(int und, int *sell, int *lots, long long *qty) {
  und &= NUM_UND - 1;
  return decide(&m.pos[und], &m.lot[und], 0, sell, lots, qty);
}

void btw_model_msg_commit(int und, long long units) {
  und &= NUM_UND - 1;
  op_touch(und);
  apply_order(und, -(wide_t)units, units);
  m.last_end[und] = m.now;
  m.last_units[und] = units;
  raise_event(evt_w0(BTW_EVT_MSG_COMMIT, (uint32_t)und), m.clordid, (uint32_t)units, m.lot[und].instrument,
              0xFFFFFFFFu);
  m.clordid++;
  m.counter[BTW_CNT_PIPE_COMMITTED]++;
  m.msg_in_flight = 0;
}

/* the first cause met gives the abort reason, and a tie goes to the failed dependency; where
   the model cannot order a failed verdict against the kill, the reason is left unchecked */
static uint32_t abort_reason(int und, int *known) {
  *known = 1;
  if (!m.killed_in_flight) return BTW_ABT_DEP;
  long long first = m.msg_first;
  long long kill = m.kill_cycle;
  int unsure = 0;
  for (int i = 0; i < DEP_RING; i++) {
    const dep_t *d = &m.dep[i];
    if (d->merge <= 0 || d->und != und || d->good || d->verdict < 0) continue;
    if (d->merge > first + 2 || d->verdict < first - DEP_FAILED_WINDOW) continue;
    long long met_early = d->verdict > first - 1 ? d->verdict : first - 1;
    long long met_late = d->verdict + DEP_MET_LATE > first + 1 ? d->verdict + DEP_MET_LATE : first + 1;
    int in_set = d->merge <= first - DEP_SURE_BEFORE;
    if (in_set && met_late < kill - KILL_LEAD) return BTW_ABT_DEP;
    if (met_early <= kill) unsure = 1;
  }
  *known = !unsure;
  return BTW_ABT_KILL;
}

/* an order aborted before its first beat leaves only its id to compare */
void btw_model_msg_abort(int und, long long units, int units_known) {
  if (und < 0) {
    const uint32_t w[4] = {(uint32_t)BTW_EVT_MSG_ABORT << 24, m.clordid, 0, 0};
    const uint32_t mask[4] = {0xFF000000u, 0xFFFFFFFFu, 0, 0};
    raise_event_masked(w, mask);
    m.counter[BTW_CNT_PIPE_ABORTED]++;
    m.msg_in_flight = 0;
    return;
  }
  und &= NUM_UND - 1;
  op_touch(und);
  m.last_end[und] = m.now;
  m.last_units[und] = 0;
  record_state(und);
  int reason_known;
  uint32_t reason = abort_reason(und, &reason_known);
  const uint32_t w[4] = {evt_w0(BTW_EVT_MSG_ABORT, (reason << 20) | (uint32_t)und), m.clordid, (uint32_t)units,
                         m.lot[und].instrument};
  const uint32_t mask[4] = {reason_known ? 0xFFFFFFFFu : 0xFF0FFFFFu, 0xFFFFFFFFu, units_known ? 0xFFFFFFFFu : 0,
                            0xFFFFFFFFu};
  raise_event_masked(w, mask);
  m.counter[BTW_CNT_PIPE_ABORTED]++;
  m.msg_in_flight = 0;
}

int btw_model_und_of_instrument(int instrument) {
  for (int u = 0; u < NUM_UND; u++)
    if (m.lot[u].lot != 0 && m.lot[u].instrument == (uint32_t)instrument) return u;
  return -1;
}

int btw_model_clordid(void) { return (int)m.clordid; }

/* fills of the underlying that were surely pending when the message started and later failed */
int btw_model_msg_bad_commit(int und, long long first) {
  int count = 0;
  for (int i = 0; i < DEP_RING; i++) {
    const dep_t *d = &m.dep[i];
    if (d->merge <= 0 || d->und != und || d->good) continue;
    if (d->merge <= first - DEP_SURE_BEFORE && (d->verdict < 0 || d->verdict > first - DEP_VERDICT_AFTER)) count++;
  }
  return count;
}

/* whether a committed order is the decision on a position that the underlying held before
   the order started, either after its previous message ended or while that message was in
   flight and counted as such; host ops reorder against fills, so an underlying with recent
   host ops is not checked */
static int decides(const history_t *h, int und, wide_t inflight, int sell, long long qty) {
  pos_t p = {h->r, h->n, h->frozen};
  int s, lots;
  long long q;
  return decide(&p, &m.lot[und], inflight, &s, &lots, &q) && s == sell && q == qty;
}

int btw_model_msg_recent(int und, long long first, int sell, long long qty) {
  und &= NUM_UND - 1;
  if (m.last_host_op[und] > 0 && first - m.last_host_op[und] < RECENT_HOST_OP) return 1;
  long long end = m.last_end[und];
  for (int i = 0; i < HISTORY; i++) {
    const history_t *h = &m.history[und][i];
    if (h->t <= 0 || h->t > first - DECISION_LEAD) continue;
    if (h->t >= end && decides(h, und, 0, sell, qty)) return 1;
    if (h->t < end && h->t >= end - RECENT_FLIGHT && decides(h, und, m.last_units[und], sell, qty)) return 1;
  }
  return 0;
}

/* whether a failed fill of the underlying can explain an abort of a message started before first */
int btw_model_msg_abort_cause(int und, long long first) {
  if (m.killed_in_flight) return 1;
  for (int i = 0; i < DEP_RING; i++) {
    const dep_t *d = &m.dep[i];
    if (d->merge <= 0 || d->und != und || d->good) continue;
    if (d->merge <= first + 2 && (d->verdict < 0 || d->verdict >= first - DEP_FAILED_WINDOW)) return 1;
  }
  return 0;
}

long long btw_model_lot_field(int und, int field) {
  const lot_t *l = &m.lot[und & (NUM_UND - 1)];
  switch (field) {
    case BTW_LOT_F_LOT: return l->lot;
    case BTW_LOT_F_RECIP: return (long long)l->recip;
    case BTW_LOT_F_MODE: return l->mode;
    case BTW_LOT_F_BAND: return l->band;
    case BTW_LOT_F_ORDER_CAP: return l->order_cap;
    case BTW_LOT_F_POS_CAP: return l->pos_cap;
    default: return l->instrument;
  }
}

long long btw_model_pos_field(int und, int field) {
  const pos_t *p = &m.pos[und & (NUM_UND - 1)];
  if (field == BTW_POS_F_R) return p->r;
  if (field == BTW_POS_F_N) return p->n;
  return p->frozen;
}

int btw_model_session_state(int slot) { return m.ses[slot & 7].state; }

long long btw_model_session_next(int slot) { return (long long)m.ses[slot & 7].next; }

/* host commands */
static uint32_t lot_check(uint32_t lot, uint64_t recip, uint32_t mode, uint32_t band) {
  if (lot == 0) return BTW_LOT_REJ_LOT;
  if ((wide_t)lot * recip > ((wide_t)1 << 32) || (wide_t)lot * (recip + 1) <= ((wide_t)1 << 32))
    return BTW_LOT_REJ_RECIP;
  if (mode == 3) return BTW_LOT_REJ_MODE;
  if (mode == BTW_ROUND_NEAREST && (uint64_t)band * 2 <= lot) return BTW_LOT_REJ_BAND;
  if (mode == BTW_ROUND_AWAY && band < lot) return BTW_LOT_REJ_BAND;
  return 0;
}

static void execute(uint32_t op) {
  uint32_t *a = m.cmd_arg;
  int und = (int)(a[0] & (NUM_UND - 1));
  if (op == BTW_OP_LOT_WRITE || op == BTW_OP_ADJUST || op == BTW_OP_IOC_REMAINDER || op == BTW_OP_POS_WRITE ||
      op == BTW_OP_UNFREEZE)
    m.last_host_op[und] = m.now;
  uint32_t result = BTW_CMD_RESULT_DONE;
  uint32_t out[8];
  memcpy(out, m.result, sizeof out);

  switch (op) {
    case BTW_OP_OPT_WRITE: {
      m.opt_fault[a[0] & (NUM_OPTIONS - 1)] = 0;
      option_t *o = &m.opt[a[0] & (NUM_OPTIONS - 1)];
      o->valid = (a[1] >> 31) & 1;
      o->und = (int)(a[1] & BTW_OPT_UND_MASK);
      o->units = (int32_t)a[2];
      break;
    }
    case BTW_OP_OPT_READ: {
      opt_read(a[0]);
      const option_t *o = &m.opt[a[0] & (NUM_OPTIONS - 1)];
      memset(out, 0, sizeof out);
      out[0] = ((uint32_t)o->valid << 31) | (uint32_t)o->und;
      out[1] = (uint32_t)o->units;
      break;
    }
    case BTW_OP_LOT_WRITE: {
      lot_t l;
      l.lot = a[1] & BTW_LOT_MASK;
      l.mode = (a[1] >> BTW_LOT_MODE_SHIFT) & 3;
      l.recip = ((uint64_t)(a[3] & 1) << 32) | a[2];
      l.band = a[4];
      l.order_cap = a[5] & 0xFFFF;
      l.pos_cap = a[6];
      l.instrument = a[7];
      uint32_t reason = lot_check(l.lot, l.recip, l.mode, l.band);
      pos_touch(und);
      if (!reason) m.lot_fault[und] = FAULT_NONE;
      lot_touch(und);
      if (reason) {
        raise_event(evt_w0(BTW_EVT_LOT_REJECTED, (reason << 20) | (uint32_t)und), l.lot, (uint32_t)l.recip, l.band,
                    0xFFFFFFFFu);
        result = BTW_CMD_RESULT_REJECTED;
      } else {
        m.lot[und] = l;
      }
      break;
    }
    case BTW_OP_LOT_READ: {
      op_touch(und);
      const lot_t *l = &m.lot[und];
      out[1] = l->lot | (l->mode << BTW_LOT_MODE_SHIFT);
      out[2] = (uint32_t)l->recip;
      out[3] = (uint32_t)(l->recip >> 32) & 1;
      out[4] = l->band;
      out[5] = l->order_cap;
      out[6] = l->pos_cap;
      out[7] = l->instrument;
      break;
    }
    case BTW_OP_ADJUST:
      op_touch(und);
      apply_residual(und, (wide_t)(int64_t)(((uint64_t)a[2] << 32) | a[1]));
      break;
    case BTW_OP_IOC_REMAINDER:
      op_touch(und);
      apply_order(und, (int32_t)a[1], -(wide_t)(int32_t)a[1]);
      break;
    case BTW_OP_POS_WRITE: {
      m.pos_fault[und] = FAULT_NONE;
      lot_touch(und);
      m.pos[und].r = (int64_t)(((uint64_t)a[2] << 32) | a[1]);
      uint64_t n = ((uint64_t)(a[4] & 0xFFFF) << 32) | a[3];
      if (n & ((uint64_t)1 << 47)) n |= ~(((uint64_t)1 << 48) - 1);
      m.pos[und].n = (int64_t)n;
      record_state(und);
      break;
    }
    case BTW_OP_POS_READ: {
      op_touch(und);
      const pos_t *p = &m.pos[und];
      memset(out, 0, sizeof out);
      out[0] = (uint32_t)p->r;
      out[1] = (uint32_t)((uint64_t)p->r >> 32);
      out[2] = (uint32_t)p->n;
      out[3] = (uint32_t)((uint64_t)p->n >> 32);
      out[4] = (uint32_t)p->frozen;
      break;
    }
    case BTW_OP_UNFREEZE:
      op_touch(und);
      m.pos[und].frozen = 0;
      record_state(und);
      break;
    case BTW_OP_EVALUATE:
      op_touch(und);
      break;
    case BTW_OP_SESSION_ENABLE:
    case BTW_OP_SESSION_RESYNC:
      session_command((int)(a[0] & 7), 1, ((uint64_t)a[2] << 32) | a[1]);
      break;
    case BTW_OP_SESSION_DISABLE:
      session_command((int)(a[0] & 7), 0, 0);
      break;
    case BTW_OP_ARM:
      if (m.tpl_length < 9)
        result = BTW_CMD_RESULT_REJECTED;
      else {
        m.armed = 1;
        for (int u = 0; u < NUM_UND; u++) op_touch(u);
      }
      break;
    case BTW_OP_KILL:
      m.armed = 0;
      /* the first kill of a message in flight sets the time its abort reason is judged by */
      if (!(m.msg_in_flight && m.killed_in_flight)) m.kill_cycle = m.now;
      if (m.msg_in_flight) m.killed_in_flight = 1;
      break;
    default:
      result = BTW_CMD_RESULT_REJECTED;
      break;
  }

  m.cmd_done++;
  m.cmd_result = result;
  memcpy(m.result, out, sizeof out);
}

/* running timers keep their end, zero stops them all, and a non-zero period starts every
   stopped timer of a session with a hole below its mark */
static void gap_timer_write(uint32_t period) {
  m.gap_timer = period;
  for (int slot = 0; slot < NUM_SESSIONS; slot++) {
    session_t *s = &m.ses[slot];
    uint64_t first = 0;
    if (!period) {
      s->timer_on = 0;
      continue;
    }
    if (s->timer_on || s->state == SES_DISABLED || s->state == SES_STALE) continue;
    if (s->has_mark && lowest_unseen(slot, s->mark, &first)) timer_start(s);
  }
}

/* register map */
static int tpl_locked(void) { return m.armed || m.msg_in_flight; }

static int counter_mapped(int i) {
  return (i >= 0 && i <= 11) || (i >= 16 && i <= 27) || (i >= 32 && i <= 38) || (i >= 48 && i <= 57) ||
         (i >= 64 && i <= 68);
}

int btw_model_reg_write(int addr_in, int data_in) {
  uint32_t addr = (uint32_t)addr_in & 0xFFF;
  uint32_t data = (uint32_t)data_in;
  const int okay = 0, slverr = 2;

  if (addr >= 0x400 && addr < 0x480) {
    if (tpl_locked()) return slverr;
    for (int i = 0; i < 4; i++) m.tpl[addr - 0x400 + (uint32_t)i] = (uint8_t)(data >> (8 * i));
    return okay;
  }
  if (addr >= 0x100 && addr < 0x180) {
    int line = (int)((addr - 0x100) / 0x40);
    int slot = (int)(((addr - 0x100) % 0x40) / 8);
    if (addr & 4)
      m.line_port[line][slot] = data & 0xFFFF;
    else
      m.line_ip[line][slot] = data;
    return okay;
  }
  if (addr >= 0x180 && addr < 0x1A0) {
    m.session_id[(addr - 0x180) / 4] = data;
    return okay;
  }
  if (addr >= 0x040 && addr < 0x060) {
    m.cmd_arg[(addr - 0x040) / 4] = data;
    return okay;
  }

  switch (addr) {
    case BTW_STATUS_CLEAR:
      if (data & BTW_STATUS_EVQ_OVERFLOW) m.evq_overflow = 0;
      if (data & BTW_STATUS_OPT_INDEX_LOST) m.opt_index_lost = 0;
      return okay;
    case BTW_GAP_TIMER:
      gap_timer_write(data);
      return okay;
    case BTW_SCRUB_INTERVAL:
      m.scrub_interval = data & 0xFFFF;
      return okay;
    case BTW_CLORDID:
      if (tpl_locked()) return slverr;
      m.clordid = data;
      return okay;
    case BTW_SIDE_CODES:
      if (tpl_locked()) return slverr;
      m.side_codes = data & 0xFFFF;
      return okay;
    case BTW_TPL_LENGTH:
      if (tpl_locked() || data < 9 || data > 128) return slverr;
      m.tpl_length = data;
      return okay;
    case BTW_FIELD_SIDE:
    case BTW_FIELD_QTY:
    case BTW_FIELD_CLORDID:
    case BTW_FIELD_INSTRUMENT:
      if (tpl_locked()) return slverr;
      m.field[(addr - BTW_FIELD_SIDE) / 4] = data & (BTW_FIELD_ENABLE | BTW_FIELD_LITTLE | BTW_FIELD_OFFSET_MASK);
      return okay;
    case BTW_CMD_OP:
      execute(data & 0xFF);
      return okay;
    case BTW_EVQ_POP:
      /* the testbench removes events by content, see btw_model_evt_match */
      return okay;
    default:
      return slverr;
  }
}

/* whether the model predicts the register exactly at quiescence */
int btw_model_reg_known(int addr_in) {
  uint32_t addr = (uint32_t)addr_in & 0xFFF;
  if (addr == BTW_EVQ_W(0) || addr == BTW_EVQ_W(1) || addr == BTW_EVQ_W(2) || addr == BTW_EVQ_W(3)) return 0;
  if (addr == BTW_CMD_OP || addr == BTW_EVQ_POP || addr == BTW_STATUS_CLEAR) return 0;
  return 1;
}

int btw_model_reg_read(int addr_in, int *data) {
  uint32_t addr = (uint32_t)addr_in & 0xFFF;
  uint32_t value = 0;
  int resp = 0;

  if (addr >= 0x400 && addr < 0x480) {
    uint32_t j = addr - 0x400;
    value = m.tpl[j] | ((uint32_t)m.tpl[j + 1] << 8) | ((uint32_t)m.tpl[j + 2] << 16) | ((uint32_t)m.tpl[j + 3] << 24);
  } else if (addr >= 0x100 && addr < 0x180) {
    int line = (int)((addr - 0x100) / 0x40);
    int slot = (int)(((addr - 0x100) % 0x40) / 8);
    value = (addr & 4) ? m.line_port[line][slot] : m.line_ip[line][slot];
  } else if (addr >= 0x180 && addr < 0x1A0) {
    value = m.session_id[(addr - 0x180) / 4];
  } else if (addr >= 0x040 && addr < 0x060) {
    value = m.cmd_arg[(addr - 0x040) / 4];
  } else if (addr >= 0x070 && addr < 0x090) {
    value = m.result[(addr - 0x070) / 4];
  } else if (addr >= 0x200 && addr < 0x400 && counter_mapped((int)(addr - 0x200) / 4)) {
    value = m.counter[(addr - 0x200) / 4];
  } else {
    switch (addr) {
      case BTW_ID: value = BTW_ID_VALUE; break;
      case BTW_BUILD: value = (m.line_b ? BTW_BUILD_LINE_B : 0) | (m.coalesce ? BTW_BUILD_COALESCE : 0); break;
      case BTW_STATUS:
        value = (m.armed ? BTW_STATUS_ARMED : 0) | (btw_model_inhibit() ? BTW_STATUS_INHIBIT : 0) |
                (btw_model_gap_inhibit() ? BTW_STATUS_GAP_INHIBIT : 0) |
                (m.evq_overflow ? BTW_STATUS_EVQ_OVERFLOW : 0) | (m.opt_index_lost ? BTW_STATUS_OPT_INDEX_LOST : 0) |
                (m.msg_in_flight ? BTW_STATUS_MSG_IN_FLIGHT : 0);
        break;
      case BTW_GAP_TIMER: value = m.gap_timer; break;
      case BTW_SCRUB_INTERVAL: value = m.scrub_interval; break;
      case BTW_CLORDID: value = m.clordid; break;
      case BTW_SIDE_CODES: value = m.side_codes; break;
      case BTW_TPL_LENGTH: value = m.tpl_length; break;
      case BTW_FIELD_SIDE:
      case BTW_FIELD_QTY:
      case BTW_FIELD_CLORDID:
      case BTW_FIELD_INSTRUMENT: value = m.field[(addr - BTW_FIELD_SIDE) / 4]; break;
      case BTW_SESSION_STATE:
        for (int s = 0; s < NUM_SESSIONS; s++) value |= (uint32_t)m.ses[s].state << (2 * s);
        break;
      case BTW_CMD_PENDING: value = 0; break;
      case BTW_CMD_DONE: value = m.cmd_done; break;
      case BTW_CMD_RESULT: value = m.cmd_result; break;
      case BTW_EVQ_COUNT: value = (uint32_t)m.evq_count; break;
      case BTW_EVQ_W(0):
      case BTW_EVQ_W(1):
      case BTW_EVQ_W(2):
      case BTW_EVQ_W(3): value = m.evq_count ? m.evq[0].w[(addr - BTW_EVQ_W(0)) / 4] : 0; break;
      default: resp = 2; break;
    }
  }
  *data = (int)value;
  return resp;
}

void btw_model_reset(int line_b_enable, int coalesce) {
  memset(&m, 0, sizeof m);
  m.kill_cycle = -1;
  m.line_b = line_b_enable != 0;
  m.coalesce = coalesce != 0;
}

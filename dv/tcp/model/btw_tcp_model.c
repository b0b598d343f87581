#include "btw_tcp_model.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define NUM_CONNS 8
#define MAX_MSG_BYTES 512
#define LENGTH_SATURATE 2047
#define DEFAULT_MSS 536
#define NUM_COUNTERS 6

/* the ring is twice the kept history, because a message that commits in a
   race window is written ahead of NXT before the status decides it */
#define STREAM_KEEP 65536
#define STREAM_RING (2 * STREAM_KEEP)

#define QUEUE_SIZE 4096
#define RX_PACKET_MAX 65536
#define RX_COMPACT 1048576

enum { GRAMMAR_IDLE = 0, GRAMMAR_OPEN, GRAMMAR_HELD, GRAMMAR_DISCARD };

enum { STS_OK = 0, STS_UNEXPECTED = 1, STS_MISMATCH = 2, STS_OVERFLOW = 3 };

enum { RX_OK = 0, RX_DISCARD_BEAT = 1, RX_KEEP = 2, RX_DEST = 3, RX_MISMATCH = 4, RX_BEYOND = 5, RX_TOO_LONG = 6 };

typedef struct {
  int conn;
  int epoch;
  int outcome;
  int race;
  int seq_known;
  uint32_t seq;
  int length;
  int length_known;
  uint8_t bytes[MAX_MSG_BYTES];
} expect_t;

typedef struct {
  int opened;
  int epoch;
  uint32_t iss;
  uint32_t nxt;
  int takes;
  int mss;
  uint8_t ring[STREAM_RING];

  /* received side: expected[i] is stream byte expected_base + i */
  uint8_t *expected;
  size_t expected_capacity;
  long long expected_base;
  long long expected_length;
  long long delivered;
} conn_t;

static struct {
  conn_t conn[NUM_CONNS];
  uint32_t counter[NUM_COUNTERS];

  /* s_msg grammar */
  int skip;
  int state;
  int msg_conn;
  int msg_saw_no;
  int msg_saw_race;
  int msg_grammar;
  int msg_keep_error;
  int msg_length;
  uint8_t msg_bytes[MAX_MSG_BYTES];

  /* expected statuses, oldest at head */
  expect_t queue[QUEUE_SIZE];
  int head;
  int count;
  int overflow;
  int queued;

  /* m_rx packet being collected */
  int rx_first;
  int rx_open;
  int rx_dest;
  int rx_broken;
  int rx_count;
  uint8_t rx_bytes[RX_PACKET_MAX];

  char error[512];
} m;

static const char *outcome_name(int outcome) {
  static const char *const names[] = {"COMMIT", "ABORT", "REJ_CONN", "REJ_LENGTH", "REJ_GRAMMAR"};
  if (outcome < 0 || outcome > TCPM_REJ_GRAMMAR) return "unknown";
  return names[outcome];
}

static int keep_contiguous(int keep) {
  keep &= 0xFF;
  return keep != 0 && (keep & (keep + 1)) == 0;
}

static int valid_conn(int conn) { return conn >= 0 && conn < NUM_CONNS; }

/* reset */
static void rx_stream_clear(conn_t *c) {
  c->expected_base = 0;
  c->expected_length = 0;
  c->delivered = 0;
}

void tcpm_reset(void) {
  for (int i = 0; i < NUM_CONNS; i++) {
    conn_t *c = &m.conn[i];
    c->opened = 0;
    c->epoch++;
    c->iss = 0;
    c->nxt = 0;
    c->takes = TCPM_TAKES_NO;
    c->mss = DEFAULT_MSS;
    rx_stream_clear(c);
  }
  memset(m.counter, 0, sizeof m.counter);
  m.skip = 1;
  m.state = GRAMMAR_IDLE;
  m.head = 0;
  m.count = 0;
  m.queued = 0;
  m.overflow = 0;
  m.rx_first = 1;
  m.rx_open = 0;
  m.error[0] = 0;
}

/* committed stream */
static void stream_write(conn_t *c, uint32_t seq, const uint8_t *bytes, int length) {
  for (int i = 0; i < length; i++) c->ring[(seq + (uint32_t)i) % STREAM_RING] = bytes[i];
}

static int counter_of(int outcome) {
  switch (outcome) {
    case TCPM_COMMIT: return TCPM_CNT_MSG_COMMIT;
    case TCPM_ABORT: return TCPM_CNT_MSG_ABORT;
    case TCPM_REJ_CONN: return TCPM_CNT_MSG_REJ_CONN;
    case TCPM_REJ_LENGTH: return TCPM_CNT_MSG_REJ_LENGTH;
    default: return -1;
  }
}

static void count_outcome(int outcome) {
  int index = counter_of(outcome);
  if (index >= 0) m.counter[index]++;
}

/* give an expected status its place in its connection's stream */
static void place(expect_t *e) {
  conn_t *c = &m.conn[e->conn];
  e->seq_known = c->opened;
  e->seq = c->nxt;
  if (e->outcome != TCPM_COMMIT || !c->opened) return;
  stream_write(c, c->nxt, e->bytes, e->length);
  c->nxt += (uint32_t)e->length;
}

/* messages */
static void message_start(int conn) {
  m.state = GRAMMAR_OPEN;
  m.msg_conn = conn;
  m.msg_saw_no = m.conn[conn].takes == TCPM_TAKES_NO;
  m.msg_saw_race = m.conn[conn].takes == TCPM_TAKES_RACE;
  m.msg_grammar = 0;
  m.msg_keep_error = 0;
  m.msg_length = 0;
}

static void message_bytes(unsigned long long data, int keep) {
  for (int lane = 0; lane < 8; lane++) {
    if (!((keep >> lane) & 1)) continue;
    if (m.msg_length < MAX_MSG_BYTES) m.msg_bytes[m.msg_length] = (uint8_t)(data >> (8 * lane));
    m.msg_length++;
  }
}

static void grammar_error(int keep_error) {
  m.counter[TCPM_CNT_MSG_GRAMMAR]++;
  m.msg_grammar = 1;
  if (keep_error) m.msg_keep_error = 1;
}

static void message_end(int aborted) {
  conn_t *c = &m.conn[m.msg_conn];
  m.state = GRAMMAR_IDLE;

  int limit = c->mss < MAX_MSG_BYTES ? c->mss : MAX_MSG_BYTES;
  int outcome;
  if (m.msg_saw_no)
    outcome = TCPM_REJ_CONN;
  else if (m.msg_grammar)
    outcome = TCPM_REJ_GRAMMAR;
  else if (m.msg_length > limit)
    outcome = TCPM_REJ_LENGTH;
  else if (aborted)
    outcome = TCPM_ABORT;
  else
    outcome = TCPM_COMMIT;

  m.queued++;
  if (m.count == QUEUE_SIZE) {
    m.overflow = 1;
    return;
  }
  expect_t *e = &m.queue[(m.head + m.count) % QUEUE_SIZE];
  m.count++;
  e->conn = m.msg_conn;
  e->epoch = c->epoch;
  e->outcome = outcome;
  e->race = !m.msg_saw_no && m.msg_saw_race;
  e->length = m.msg_length > LENGTH_SATURATE ? LENGTH_SATURATE : m.msg_length;

  /* a tkeep error leaves the status length open, since bytes outside tkeep have no defined count */
  e->length_known = !m.msg_keep_error;
  if (outcome == TCPM_COMMIT) memcpy(e->bytes, m.msg_bytes, (size_t)m.msg_length);

  /* a race is placed as its normal outcome, and the status check takes it back if it was rejected */
  place(e);
  if (!e->race) count_outcome(outcome);
}

void tcpm_msg_cycle(int valid, int moved, unsigned long long data, int keep, int last, int user, int dest) {
  moved = valid && moved;
  keep &= 0xFF;
  dest &= NUM_CONNS - 1;

  /* after reset, up to an idle cycle or a tlast beat, moved or not */
  if (m.skip) {
    if (!valid || last) m.skip = 0;
    return;
  }
  if (!moved) return;

  int abort_flag = user & 1;
  int hold_flag = (user >> 1) & 1;
  switch (m.state) {
    case GRAMMAR_DISCARD:
      if (last) m.state = GRAMMAR_IDLE;
      return;

    case GRAMMAR_HELD:
      if (last) {
        message_end(abort_flag);
      } else {
        grammar_error(0);
        message_end(1);
        m.state = GRAMMAR_DISCARD;
      }
      return;

    case GRAMMAR_IDLE:
      if (last && abort_flag) {
        m.counter[TCPM_CNT_MSG_LONE_ABORT]++;
        return;
      }
      message_start(dest);
      break;

    default:
      break;
  }

  if (!last) {
    if (keep != 0xFF) grammar_error(1);
    message_bytes(data, keep);
    return;
  }
  if (abort_flag) {
    message_end(1);
    return;
  }
  if (!keep_contiguous(keep)) grammar_error(1);
  message_bytes(data, keep);
  if (hold_flag)
    m.state = GRAMMAR_HELD;
  else
    message_end(0);
}

/* connections */
void tcpm_open(int conn, unsigned iss) {
  if (!valid_conn(conn)) return;
  conn_t *c = &m.conn[conn];
  c->opened = 1;
  c->epoch++;
  c->iss = iss;
  c->nxt = iss + 1;
  c->takes = TCPM_TAKES_NO;
  c->mss = DEFAULT_MSS;
  rx_stream_clear(c);
  if (m.state != GRAMMAR_IDLE && m.state != GRAMMAR_DISCARD && m.msg_conn == conn) m.msg_saw_no = 1;
}

void tcpm_takes(int conn, int takes, int mss) {
  if (!valid_conn(conn)) return;
  conn_t *c = &m.conn[conn];
  c->takes = takes;
  if (takes != TCPM_TAKES_NO && mss > 0) c->mss = mss;
  if (m.state != GRAMMAR_OPEN && m.state != GRAMMAR_HELD) return;
  if (m.msg_conn != conn) return;
  if (takes == TCPM_TAKES_NO) m.msg_saw_no = 1;
  if (takes == TCPM_TAKES_RACE) m.msg_saw_race = 1;
}

/* statuses */
static int describe(char *text, size_t size, const expect_t *e) {
  char seq[16] = "any";
  char length[16] = "any";
  if (e->seq_known) snprintf(seq, sizeof seq, "0x%08x", e->seq);
  if (e->length_known) snprintf(length, sizeof length, "%d", e->length);
  return snprintf(text, size, "conn %d %s%s seq %s length %s", e->conn, outcome_name(e->outcome),
                  e->race ? " or REJ_CONN" : "", seq, length);
}

int tcpm_sts_check(int conn, int outcome, unsigned seq, int length) {
  if (m.overflow) {
    snprintf(m.error, sizeof m.error, "more than %d statuses pending, expectations lost", QUEUE_SIZE);
    return STS_OVERFLOW;
  }
  if (m.count == 0) {
    snprintf(m.error, sizeof m.error, "status with none expected: conn %d %s seq 0x%08x length %d", conn,
             outcome_name(outcome), seq, length);
    return STS_UNEXPECTED;
  }

  expect_t e = m.queue[m.head];
  m.head = (m.head + 1) % QUEUE_SIZE;
  m.count--;

  int outcome_ok = outcome == e.outcome || (e.race && outcome == TCPM_REJ_CONN);
  int ok = conn == e.conn && outcome_ok && (!e.seq_known || seq == e.seq) &&
           (!e.length_known || length == e.length);
  if (!ok) {
    char expected[160];
    describe(expected, sizeof expected, &e);
    snprintf(m.error, sizeof m.error, "status: expected %s, observed conn %d %s seq 0x%08x length %d", expected, conn,
             outcome_name(outcome), seq, length);
    if (e.race) count_outcome(e.outcome);
    return STS_MISMATCH;
  }
  if (!e.race) return STS_OK;

  count_outcome(outcome);
  if (outcome != TCPM_REJ_CONN || e.outcome != TCPM_COMMIT) return STS_OK;

  /* take the message back out of the stream and move the later ones of its connection down */
  conn_t *c = &m.conn[e.conn];
  if (c->epoch != e.epoch) return STS_OK;
  c->nxt = e.seq;
  for (int i = 0; i < m.count; i++) {
    expect_t *later = &m.queue[(m.head + i) % QUEUE_SIZE];
    if (later->conn == e.conn && later->epoch == e.epoch) place(later);
  }
  return STS_OK;
}

int tcpm_sts_pending(void) { return m.count; }

int tcpm_sts_queued(void) { return m.queued; }

unsigned tcpm_nxt(int conn) {
  if (!valid_conn(conn)) return 0;
  return m.conn[conn].nxt;
}

int tcpm_committed(int conn, unsigned seq) {
  if (!valid_conn(conn) || !m.conn[conn].opened) return -1;
  const conn_t *c = &m.conn[conn];
  uint32_t first = c->iss + 1;
  if (seq - first >= c->nxt - first) return -1;
  if (c->nxt - seq > STREAM_KEEP) return -2;
  return c->ring[seq % STREAM_RING];
}

/* received side */
void tcpm_rx_expect(int conn, int byte) {
  if (!valid_conn(conn)) return;
  conn_t *c = &m.conn[conn];
  size_t held = (size_t)(c->expected_length - c->expected_base);

  /* drop delivered bytes now and then, so that a long run keeps a bounded buffer */
  if (c->delivered - c->expected_base >= RX_COMPACT) {
    size_t drop = (size_t)(c->delivered - c->expected_base);
    memmove(c->expected, c->expected + drop, held - drop);
    c->expected_base += (long long)drop;
    held -= drop;
  }
  if (held == c->expected_capacity) {
    size_t capacity = c->expected_capacity ? 2 * c->expected_capacity : 4096;
    uint8_t *grown = (uint8_t *)realloc(c->expected, capacity);
    if (!grown) {
      fprintf(stderr, "tcp model: out of memory for the received stream of conn %d\n", conn);
      exit(2);
    }
    c->expected = grown;
    c->expected_capacity = capacity;
  }
  c->expected[held] = (uint8_t)byte;
  c->expected_length++;
}

static int rx_packet_end(int discard) {
  m.rx_open = 0;
  if (discard || m.rx_broken) return RX_OK;

  conn_t *c = &m.conn[m.rx_dest];
  for (int i = 0; i < m.rx_count; i++) {
    long long position = c->delivered + i;
    if (position >= c->expected_length) {
      snprintf(m.error, sizeof m.error,
               "m_rx conn %d: packet of %d bytes carries stream byte %lld, beyond the %lld bytes the venue sent",
               m.rx_dest, m.rx_count, position, c->expected_length);
      return RX_BEYOND;
    }
    int expected = c->expected[position - c->expected_base];
    if (m.rx_bytes[i] != expected) {
      snprintf(m.error, sizeof m.error,
               "m_rx conn %d: packet byte %d (stream byte %lld) expected 0x%02x, observed 0x%02x", m.rx_dest, i,
               position, expected, m.rx_bytes[i]);
      return RX_MISMATCH;
    }
  }
  c->delivered += m.rx_count;
  return RX_OK;
}

int tcpm_rx_beat(unsigned long long data, int keep, int last, int user, int dest) {
  keep &= 0xFF;
  dest &= NUM_CONNS - 1;
  user &= 1;

  if (m.rx_first) {
    m.rx_first = 0;
    if (!last || !user || keep != 0x01 || dest != 0 || data != 0) {
      snprintf(m.error, sizeof m.error,
               "m_rx: first beat after reset is not the lone discard beat: tlast %d tuser %d tkeep 0x%02x tdest %d "
               "tdata 0x%016llx",
               last != 0, user, keep, dest, data);
      return RX_DISCARD_BEAT;
    }
    return RX_OK;
  }

  if (!m.rx_open) {
    m.rx_open = 1;
    m.rx_dest = dest;
    m.rx_broken = 0;
    m.rx_count = 0;
  }

  int result = RX_OK;
  if (dest != m.rx_dest) {
    snprintf(m.error, sizeof m.error, "m_rx: tdest changed from %d to %d inside a packet, at byte %d", m.rx_dest, dest,
             m.rx_count);
    m.rx_broken = 1;
    result = RX_DEST;
  } else if (!last && keep != 0xFF) {
    snprintf(m.error, sizeof m.error, "m_rx conn %d: tkeep 0x%02x on a beat before the last, at byte %d", m.rx_dest,
             keep, m.rx_count);
    m.rx_broken = 1;
    result = RX_KEEP;
  } else if (last && !keep_contiguous(keep)) {
    snprintf(m.error, sizeof m.error, "m_rx conn %d: last beat tkeep 0x%02x is not contiguous from lane 0",
             m.rx_dest, keep);
    m.rx_broken = 1;
    result = RX_KEEP;
  }

  for (int lane = 0; lane < 8; lane++) {
    if (!((keep >> lane) & 1)) continue;
    if (m.rx_count == RX_PACKET_MAX) {
      if (!m.rx_broken) {
        snprintf(m.error, sizeof m.error, "m_rx conn %d: packet longer than %d bytes", m.rx_dest, RX_PACKET_MAX);
        result = RX_TOO_LONG;
      }
      m.rx_broken = 1;
      break;
    }
    m.rx_bytes[m.rx_count++] = (uint8_t)(data >> (8 * lane));
  }

  if (!last) return result;
  int end = rx_packet_end(user);
  return result != RX_OK ? result : end;
}

int tcpm_rx_delivered(int conn) {
  if (!valid_conn(conn)) return 0;
  return (int)m.conn[conn].delivered;
}

unsigned tcpm_count(int which) {
  if (which < 0 || which >= NUM_COUNTERS) return 0;
  return m.counter[which];
}

const char *tcpm_error_text(void) { return m.error; }

#include "btw_tcp_venue.h"

#include <stdarg.h>
#include <stddef.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "btw_tcp_model.h"

#define NUM_CONN 8
#define NUM_STATS 10
#define FRAME_IN_MAX 16384
#define FRAME_OUT_MAX 1536
#define MIN_FRAME 60
#define ENGINE_SEGMENT_MAX 512
#define VENUE_PAYLOAD_MAX 1460
#define DEFAULT_MSS 536
#define ERROR_TEXT_MAX 2048

/* venue timers in cycles (2.56 ns each) */
#define RTO_CYCLES 20000
#define DELAYED_ACK_CYCLES 4000
#define TIME_WAIT_CYCLES 20000
#define REORDER_HOLD_CYCLES 2000

/* an RST from the engine is taken anywhere in the largest window above RCV.NXT, because the
   engine's RST carries its MAX, which can be ahead of bytes lost on the way */
#define RST_RANGE 65536u

/* a gap in the engine's stream larger than this is reported and not stored */
#define GAP_STORE_MAX (1u << 20)

enum { FLAG_FIN = 0x01, FLAG_SYN = 0x02, FLAG_RST = 0x04, FLAG_PSH = 0x08, FLAG_ACK = 0x10, FLAG_URG = 0x20 };

typedef struct {
  uint8_t *data;
  size_t length;
  size_t capacity;
} bytes_t;

typedef struct {
  int conn;
  long long due;
  unsigned long long serial;
  int length;
  int error_flag;
  int corrupt;
  int flags;
  uint32_t seq;
  uint32_t ack;
  int window;
  int payload_length;
  uint8_t bytes[FRAME_OUT_MAX];
} out_frame_t;

typedef struct {
  int conn;
  int flags;
  uint32_t seq;
  uint32_t ack;
  int window;
  int mss;
  int length;
  const uint8_t *payload;
} segment_t;

/* what the venue has seen the engine send, checked frame by frame */
typedef struct {
  int have_syn;
  int syn_only;
  uint32_t iss;
  uint32_t high;
  int window;
  int fin;
  uint32_t fin_seq;
  uint32_t previous_max;
  bytes_t seen;
  bytes_t known;
} check_t;

/* the engine's send state as the frames given to it imply */
typedef struct {
  int synced;
  uint32_t una;
  uint32_t wnd;
  uint32_t wl1;
  uint32_t wl2;
  uint32_t edge;
  uint32_t sent_end;
  int have_bad_ack;
  uint32_t bad_ack;
  int dup_count;
  int armed;
  long long armed_cycle;
  uint32_t hole;
} view_t;

typedef struct {
  int configured;
  uint64_t venue_mac;
  uint64_t engine_mac;
  int tag_enable;
  int tci;
  uint32_t venue_ip;
  uint32_t engine_ip;
  int venue_port;
  int engine_port;
  uint32_t iss;
  int mss;
  int window;

  int ack_every;
  int ack_delay;
  int loss_pm;
  int dup_pm;
  int reorder_pm;
  int corrupt_pm;
  uint64_t rng;
  int refuse;
  int bad_ack;
  int mute;
  int segment_max;
  int overlap_left;
  int lose_armed;
  uint32_t lose_seq;

  int state;
  int closing;
  uint32_t irs;
  uint32_t rcv_nxt;
  uint32_t snd_una;
  uint32_t snd_nxt;
  uint32_t snd_max;
  int peer_window;
  int peer_mss;
  bytes_t app;
  int fin_req;
  int fin_sent;
  uint32_t own_fin_seq;
  long long rto_due;
  long long ack_due;
  long long time_wait_due;
  int unacked_segments;
  int hole;
  bytes_t stream;
  int fin_seen;
  uint32_t fin_seq;

  out_frame_t *held_out;
  long long held_out_release;
  int held_in;
  int held_in_copies;
  long long held_in_release;
  segment_t held_segment;
  uint8_t *held_payload;

  check_t check;
  view_t view;
  long long stats[NUM_STATS];
  long long fastrx_max;
  long long fastrx_worst_cycle;
  long long *fastrx_cycles;
  size_t fastrx_length;
  size_t fastrx_capacity;
} conn_t;

static conn_t conns[NUM_CONN];
static long long unmatched_stats[NUM_STATS];

static out_frame_t **queue;
static size_t queue_length;
static size_t queue_capacity;
static out_frame_t *current;
static unsigned long long serial_next;

static uint8_t frame_in[FRAME_IN_MAX];
static int frame_in_length;
static int frame_in_overflow;
static unsigned long long frame_number;

static int initialized;
static long long now;
static long long error_count;
static int frame_errors;
static char error_text[ERROR_TEXT_MAX];

static int seq_lt(uint32_t a, uint32_t b) { return (int32_t)(a - b) < 0; }
static int seq_le(uint32_t a, uint32_t b) { return (int32_t)(a - b) <= 0; }
static int min_int(int a, int b) { return a < b ? a : b; }

static void *resize(void *data, size_t size) {
  data = realloc(data, size);
  if (!data) {
    fprintf(stderr, "venue: out of memory\n");
    exit(2);
  }
  return data;
}

static void bytes_reserve(bytes_t *buffer, size_t length) {
  if (length <= buffer->capacity) return;
  size_t capacity = buffer->capacity ? buffer->capacity : 4096;
  while (capacity < length) capacity *= 2;
  uint8_t *data = (uint8_t *)resize(buffer->data, capacity);
  memset(data + buffer->capacity, 0, capacity - buffer->capacity);
  buffer->data = data;
  buffer->capacity = capacity;
}

static void bytes_push(bytes_t *buffer, uint8_t value) {
  bytes_reserve(buffer, buffer->length + 1);
  buffer->data[buffer->length++] = value;
}

static void bytes_free(bytes_t *buffer) {
  free(buffer->data);
  memset(buffer, 0, sizeof *buffer);
}

/* fast retransmits in order, as pairs of the third duplicate ACK's tlast and the resend's first beat */
static void fastrx_record(conn_t *c, long long third, long long resend) {
  if (c->fastrx_length + 2 > c->fastrx_capacity) {
    size_t capacity = c->fastrx_capacity ? 2 * c->fastrx_capacity : 32;
    long long *cycles = (long long *)realloc(c->fastrx_cycles, capacity * sizeof *cycles);
    if (!cycles) return;
    c->fastrx_cycles = cycles;
    c->fastrx_capacity = capacity;
  }
  c->fastrx_cycles[c->fastrx_length++] = third;
  c->fastrx_cycles[c->fastrx_length++] = resend;
}

/* error reporting */

static void fail(int conn, const char *format, ...) {
  size_t used;
  va_list args;

  if (frame_errors == 0) {
    snprintf(error_text, sizeof error_text, "frame %llu conn %d: ", frame_number, conn);
  } else {
    used = strlen(error_text);
    snprintf(error_text + used, sizeof error_text - used, "; ");
  }
  used = strlen(error_text);
  va_start(args, format);
  vsnprintf(error_text + used, sizeof error_text - used, format, args);
  va_end(args);
  frame_errors++;
  error_count++;
}

static void expect_value(int conn, const char *field, unsigned long long expected,
                         unsigned long long observed) {
  if (expected != observed)
    fail(conn, "%s expected 0x%llx observed 0x%llx", field, expected, observed);
}

/* policy generator */

static uint64_t rng_next(conn_t *c) {
  uint64_t z = (c->rng += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static int rng_hit(conn_t *c, int per_mille) { return (int)(rng_next(c) % 1000) < per_mille; }

/* byte fields */

static unsigned get16(const uint8_t *p) { return (unsigned)p[0] << 8 | p[1]; }
static uint32_t get32(const uint8_t *p) { return (uint32_t)get16(p) << 16 | get16(p + 2); }
static uint64_t get48(const uint8_t *p) { return (uint64_t)get16(p) << 32 | get32(p + 2); }

static void put16(uint8_t *p, unsigned value) {
  p[0] = (uint8_t)(value >> 8);
  p[1] = (uint8_t)value;
}

static void put32(uint8_t *p, uint32_t value) {
  put16(p, value >> 16);
  put16(p + 2, value & 0xFFFF);
}

static void put48(uint8_t *p, uint64_t value) {
  put16(p, (unsigned)(value >> 32) & 0xFFFF);
  put32(p + 2, (uint32_t)value);
}

static uint32_t sum16(const uint8_t *p, int length, uint32_t sum) {
  for (int i = 0; i + 1 < length; i += 2) sum += get16(p + i);
  if (length & 1) sum += (uint32_t)p[length - 1] << 8;
  return sum;
}

static unsigned fold(uint32_t sum) {
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  return sum;
}

static uint32_t pseudo_sum(const uint8_t *ip, int tcp_length) {
  return sum16(ip + 12, 8, 0) + 6 + (uint32_t)tcp_length;
}

/* frames to the engine */

static int out_window(const conn_t *c) {
  if (c->window < 0) return 0;
  return c->window > 0xFFFF ? 0xFFFF : c->window;
}

static out_frame_t *build_frame(int conn, int flags, uint32_t seq, uint32_t ack, const uint8_t *payload,
                                int length) {
  conn_t *c = &conns[conn];
  out_frame_t *f = (out_frame_t *)resize(NULL, sizeof *f);
  memset(f, 0, sizeof *f);
  int options = (flags & FLAG_SYN) ? 4 : 0;
  int total = 40 + options + length;
  uint8_t *p = f->bytes;
  int offset = 12;

  put48(p, c->engine_mac);
  put48(p + 6, c->venue_mac);
  if (c->tag_enable) {
    put16(p + 12, 0x8100);
    put16(p + 14, (unsigned)c->tci & 0xFFFF);
    offset = 16;
  }
  put16(p + offset, 0x0800);
  uint8_t *ip = p + offset + 2;

  ip[0] = 0x45;
  put16(ip + 2, (unsigned)total);
  put16(ip + 6, 0x4000);
  ip[8] = 64;
  ip[9] = 6;
  put32(ip + 12, c->venue_ip);
  put32(ip + 16, c->engine_ip);
  put16(ip + 10, ~fold(sum16(ip, 20, 0)) & 0xFFFF);

  uint8_t *tcp = ip + 20;
  put16(tcp, (unsigned)c->venue_port);
  put16(tcp + 2, (unsigned)c->engine_port);
  put32(tcp + 4, seq);
  put32(tcp + 8, ack);
  tcp[12] = (uint8_t)((5 + options / 4) << 4);
  tcp[13] = (uint8_t)flags;
  put16(tcp + 14, (unsigned)out_window(c));
  if (options) {
    tcp[20] = 2;
    tcp[21] = 4;
    put16(tcp + 22, (unsigned)c->mss & 0xFFFF);
  }
  if (length) memcpy(tcp + 20 + options, payload, (size_t)length);
  put16(tcp + 16, ~fold(pseudo_sum(ip, total - 20) + sum16(tcp, total - 20, 0)) & 0xFFFF);

  f->conn = conn;
  f->length = (int)(ip - p) + total;
  if (f->length < MIN_FRAME) f->length = MIN_FRAME;
  f->flags = flags;
  f->seq = seq;
  f->ack = ack;
  f->window = out_window(c);
  f->payload_length = length;
  return f;
}

static void queue_push(out_frame_t *f, long long due) {
  if (queue_length == queue_capacity) {
    queue_capacity = queue_capacity ? 2 * queue_capacity : 64;
    queue = (out_frame_t **)resize(queue, queue_capacity * sizeof *queue);
  }
  f->due = due;
  f->serial = serial_next++;
  queue[queue_length++] = f;
}

static void corrupt_frame(conn_t *c, out_frame_t *f) {
  int tcp = (c->tag_enable ? 18 : 14) + 20;
  int header = (f->flags & FLAG_SYN) ? 24 : 20;
  int kind = (int)(rng_next(c) % 3);
  uint64_t r = rng_next(c);

  f->corrupt = 1;
  if (kind == 2) {
    f->error_flag = 1;
  } else if (kind == 0 && f->payload_length > 0) {
    f->bytes[tcp + header + (int)(r % (uint64_t)f->payload_length)] ^= (uint8_t)(1u << ((r >> 32) % 8));
  } else {
    f->bytes[tcp + 16 + (int)(r % 2)] ^= (uint8_t)(1u << ((r >> 32) % 8));
  }
}

/* policy on a frame to the engine: loss, corruption, duplication, then reordering against the
   connection's next frame */
static void send_frame(out_frame_t *f) {
  conn_t *c = &conns[f->conn];

  if (c->mute || rng_hit(c, c->loss_pm)) {
    free(f);
    return;
  }
  if (rng_hit(c, c->corrupt_pm)) corrupt_frame(c, f);

  out_frame_t *copy = NULL;
  if (rng_hit(c, c->dup_pm)) {
    copy = (out_frame_t *)resize(NULL, sizeof *copy);
    memcpy(copy, f, sizeof *copy);
  }

  if (!c->held_out && rng_hit(c, c->reorder_pm)) {
    c->held_out = f;
    c->held_out_release = now + REORDER_HOLD_CYCLES;
  } else {
    queue_push(f, now);
  }
  if (copy) queue_push(copy, now);
  if (c->held_out && c->held_out != f) {
    queue_push(c->held_out, now);
    c->held_out = NULL;
  }
}

static void send_control(int conn, int flags, uint32_t seq, uint32_t ack) {
  send_frame(build_frame(conn, flags, seq, ack, NULL, 0));
}

static void send_ack_now(int conn) {
  conn_t *c = &conns[conn];
  c->ack_due = -1;
  c->unacked_segments = 0;
  send_control(conn, FLAG_ACK, c->snd_nxt, c->rcv_nxt);
}

static void send_syn_ack(int conn) {
  conn_t *c = &conns[conn];
  c->ack_due = -1;
  send_frame(build_frame(conn, FLAG_SYN | FLAG_ACK, c->iss, c->rcv_nxt, NULL, 0));
}

static void schedule_ack(conn_t *c, long long due) {
  if (c->ack_due < 0 || due < c->ack_due) c->ack_due = due;
}

static void restart_rto(conn_t *c) {
  if (seq_lt(c->snd_una, c->snd_max))
    c->rto_due = now + RTO_CYCLES;
  else
    c->rto_due = -1;
}

/* venue send side */

static uint32_t data_end(const conn_t *c) { return c->iss + 1 + (uint32_t)c->app.length; }

static void send_data(int conn, uint32_t seq, int length) {
  conn_t *c = &conns[conn];
  const uint8_t *payload = c->app.data + (seq - c->iss - 1);

  c->ack_due = -1;
  c->unacked_segments = 0;
  if (c->overlap_left > 0 && length >= 4) {
    c->overlap_left--;
    send_frame(build_frame(conn, FLAG_ACK | FLAG_PSH, seq, c->rcv_nxt, payload, length / 2));
  }
  send_frame(build_frame(conn, FLAG_ACK | FLAG_PSH, seq, c->rcv_nxt, payload, length));
  c->snd_nxt = seq + (uint32_t)length;
  if (seq_lt(c->snd_max, c->snd_nxt)) c->snd_max = c->snd_nxt;
  if (c->rto_due < 0) c->rto_due = now + RTO_CYCLES;
}

static void output(int conn, int probe) {
  conn_t *c = &conns[conn];
  int sending = c->state == VENUE_ESTABLISHED || c->state == VENUE_CLOSE_WAIT ||
                c->state == VENUE_FIN_WAIT_1 || c->state == VENUE_LAST_ACK;
  if (!sending) return;

  uint32_t end = c->fin_sent ? c->own_fin_seq : data_end(c);
  while (seq_lt(c->snd_nxt, end)) {
    uint32_t right = c->snd_una + (uint32_t)c->peer_window;
    int usable = seq_lt(c->snd_nxt, right) ? (int)(right - c->snd_nxt) : 0;
    int segment = c->segment_max > 0 ? min_int(c->segment_max, c->peer_mss) : c->peer_mss;
    int length = min_int(min_int((int)(end - c->snd_nxt), segment), usable);
    if (length == 0 && probe) length = 1;
    probe = 0;
    if (length <= 0) {
      /* persist timer for a closed window */
      if (c->rto_due < 0) c->rto_due = now + RTO_CYCLES;
      return;
    }
    send_data(conn, c->snd_nxt, length);
  }

  int may_close = c->state == VENUE_ESTABLISHED || c->state == VENUE_CLOSE_WAIT;
  if (c->fin_req && !c->fin_sent && may_close) {
    c->fin_sent = 1;
    c->own_fin_seq = end;
    c->state = c->state == VENUE_ESTABLISHED ? VENUE_FIN_WAIT_1 : VENUE_LAST_ACK;
  } else if (!(c->fin_sent && c->snd_nxt == c->own_fin_seq)) {
    return;
  }
  c->ack_due = -1;
  c->unacked_segments = 0;
  send_control(conn, FLAG_FIN | FLAG_ACK, c->own_fin_seq, c->rcv_nxt);
  c->snd_nxt = c->own_fin_seq + 1;
  if (seq_lt(c->snd_max, c->snd_nxt)) c->snd_max = c->snd_nxt;
  if (c->rto_due < 0) c->rto_due = now + RTO_CYCLES;
}

/* venue receive side */

static void stack_to_listen(conn_t *c) {
  c->state = VENUE_LISTEN;
  c->closing = 0;
  c->app.length = 0;
  c->fin_req = 0;
  c->fin_sent = 0;
  c->rto_due = -1;
  c->ack_due = -1;
  c->time_wait_due = -1;
  c->unacked_segments = 0;
  c->hole = 0;
}

static void enter_time_wait(conn_t *c) {
  c->state = VENUE_TIME_WAIT;
  c->closing = 0;
  c->rto_due = -1;
  c->time_wait_due = now + TIME_WAIT_CYCLES;
}

static void listen_input(int conn, const segment_t *s) {
  conn_t *c = &conns[conn];

  if (s->flags & FLAG_RST) return;
  if (!(s->flags & FLAG_SYN)) {
    if (s->flags & FLAG_ACK) send_control(conn, FLAG_RST, s->ack, 0);
    return;
  }
  if (c->refuse) {
    send_control(conn, FLAG_RST | FLAG_ACK, 0, s->seq + 1);
    return;
  }
  if (c->bad_ack) {
    send_frame(build_frame(conn, FLAG_SYN | FLAG_ACK, c->iss, s->seq + 2, NULL, 0));
    return;
  }

  c->irs = s->seq;
  c->rcv_nxt = s->seq + 1;
  c->stream.length = 0;
  c->fin_seen = 0;
  c->fin_seq = 0;
  c->peer_window = s->window;
  c->peer_mss = s->mss > 0 ? min_int(s->mss, VENUE_PAYLOAD_MAX) : DEFAULT_MSS;
  c->snd_una = c->iss;
  c->snd_nxt = c->iss + 1;
  c->snd_max = c->iss + 1;
  c->fin_sent = 0;
  c->hole = 0;
  c->unacked_segments = 0;
  c->state = VENUE_SYN_RCVD;
  send_syn_ack(conn);
  c->rto_due = now + RTO_CYCLES;
}

static void data_input(int conn, const segment_t *s) {
  conn_t *c = &conns[conn];
  int fin = (s->flags & FLAG_FIN) != 0;
  if (s->length == 0 && !fin) return;

  int takes = c->state == VENUE_ESTABLISHED || c->state == VENUE_FIN_WAIT_1 || c->state == VENUE_FIN_WAIT_2;
  if (!takes) {
    if (c->state == VENUE_TIME_WAIT && fin) c->time_wait_due = now + TIME_WAIT_CYCLES;
    send_ack_now(conn);
    return;
  }

  if (seq_lt(c->rcv_nxt, s->seq)) {
    c->hole = 1;
    send_ack_now(conn);
    return;
  }
  uint32_t end = s->seq + (uint32_t)s->length;
  if (seq_lt(end, c->rcv_nxt) || (end == c->rcv_nxt && !fin)) {
    send_ack_now(conn);
    return;
  }

  /* in-order bytes from RCV.NXT, as many as the window takes */
  int skip = (int)(c->rcv_nxt - s->seq);
  int available = s->length - skip;
  int take = min_int(available, c->window > 0 ? c->window : 0);
  for (int i = 0; i < take; i++) bytes_push(&c->stream, s->payload[skip + i]);
  c->rcv_nxt += (uint32_t)take;

  int fin_in = fin && take == available;
  if (fin_in) {
    c->rcv_nxt += 1;
    c->fin_seen = 1;
    c->fin_seq = end;
    if (c->state == VENUE_ESTABLISHED)
      c->state = VENUE_CLOSE_WAIT;
    else if (c->state == VENUE_FIN_WAIT_1)
      c->closing = 1;
    else
      enter_time_wait(c);
  }

  if (take < available || c->hole) {
    c->hole = 0;
    send_ack_now(conn);
  } else if (fin_in) {
    schedule_ack(c, now + c->ack_delay);
  } else if (take > 0) {
    c->unacked_segments++;
    if (c->unacked_segments >= c->ack_every)
      schedule_ack(c, now + c->ack_delay);
    else
      schedule_ack(c, now + (c->ack_delay > DELAYED_ACK_CYCLES ? c->ack_delay : DELAYED_ACK_CYCLES));
  }
}

static void stack_input(int conn, const segment_t *s) {
  conn_t *c = &conns[conn];

  if (c->state == VENUE_CLOSED) return;
  if (c->state == VENUE_LISTEN) {
    listen_input(conn, s);
    return;
  }

  /* a SYN with a new ISS starts a new connection, as after an RST that was lost */
  if (s->flags & FLAG_SYN) {
    if (s->seq != c->irs) {
      stack_to_listen(c);
      listen_input(conn, s);
    } else if (c->state == VENUE_SYN_RCVD) {
      send_syn_ack(conn);
    } else {
      send_ack_now(conn);
    }
    return;
  }

  if (s->flags & FLAG_RST) {
    if (s->seq - c->rcv_nxt < RST_RANGE) stack_to_listen(c);
    return;
  }
  if (!(s->flags & FLAG_ACK)) return;

  if (c->state == VENUE_SYN_RCVD) {
    if (s->ack != c->iss + 1) return;
    c->state = VENUE_ESTABLISHED;
  }

  if (seq_lt(c->snd_max, s->ack)) {
    send_ack_now(conn);
    return;
  }
  if (seq_lt(c->snd_una, s->ack)) {
    c->snd_una = s->ack;
    if (seq_lt(c->snd_nxt, c->snd_una)) c->snd_nxt = c->snd_una;
    restart_rto(c);
  }
  c->peer_window = s->window;

  if (c->fin_sent && s->ack == c->own_fin_seq + 1) {
    if (c->state == VENUE_FIN_WAIT_1) {
      if (c->closing)
        enter_time_wait(c);
      else
        c->state = VENUE_FIN_WAIT_2;
    } else if (c->state == VENUE_LAST_ACK) {
      stack_to_listen(c);
      return;
    }
  }

  data_input(conn, s);
  output(conn, 0);
}

/* policy on a segment from the engine: loss, duplication, then reordering against the
   connection's next segment */
static void hold_segment(conn_t *c, const segment_t *s, int copies) {
  if (!c->held_payload) c->held_payload = (uint8_t *)resize(NULL, FRAME_IN_MAX);
  c->held_segment = *s;
  if (s->length > 0) memcpy(c->held_payload, s->payload, (size_t)s->length);
  c->held_segment.payload = c->held_payload;
  c->held_in = 1;
  c->held_in_copies = copies;
  c->held_in_release = now + REORDER_HOLD_CYCLES;
}

static void release_segment(int conn) {
  conn_t *c = &conns[conn];
  segment_t held = c->held_segment;
  int copies = c->held_in_copies;

  c->held_in = 0;
  for (int i = 0; i < copies; i++) stack_input(conn, &held);
}

static void policy_input(int conn, const segment_t *s) {
  conn_t *c = &conns[conn];

  if (c->lose_armed && s->length > 0 && s->seq == c->lose_seq) {
    c->lose_armed = 0;
    c->stats[VENUE_STAT_DROPPED_IN]++;
    return;
  }

  if (rng_hit(c, c->loss_pm)) {
    c->stats[VENUE_STAT_DROPPED_IN]++;
    return;
  }
  int copies = rng_hit(c, c->dup_pm) ? 2 : 1;
  if (!c->held_in && rng_hit(c, c->reorder_pm)) {
    hold_segment(c, s, copies);
    return;
  }
  for (int i = 0; i < copies; i++) stack_input(conn, s);
  if (c->held_in) release_segment(conn);
}

/* checks of the engine's frames */

static int identify(const uint8_t *f, int length) {
  int l2 = 14;
  if (length >= 18 && get16(f + 12) == 0x8100) l2 = 18;
  if (length < l2 + 20) return -1;
  const uint8_t *ip = f + l2;
  int ihl = (ip[0] & 15) * 4;
  if (ihl < 20) ihl = 20;
  if (length < l2 + ihl + 4) return -1;
  const uint8_t *tcp = ip + ihl;

  for (int n = 0; n < NUM_CONN; n++) {
    const conn_t *c = &conns[n];
    if (c->configured && get32(ip + 12) == c->engine_ip && get32(ip + 16) == c->venue_ip &&
        (int)get16(tcp) == c->engine_port && (int)get16(tcp + 2) == c->venue_port)
      return n;
  }
  return -1;
}

static void check_reset(check_t *k, view_t *v, uint32_t iss, int window) {
  k->have_syn = 1;
  k->syn_only = 1;
  k->iss = iss;
  k->high = iss + 1;
  k->window = window;
  k->fin = 0;
  k->fin_seq = 0;
  k->previous_max = iss + 1;
  k->seen.length = 0;
  k->known.length = 0;
  memset(v, 0, sizeof *v);
}

static void check_payload(int conn, const segment_t *s) {
  conn_t *c = &conns[conn];
  check_t *k = &c->check;
  view_t *v = &c->view;
  uint32_t first = s->seq;
  uint32_t end = s->seq + (uint32_t)s->length;
  int limit = min_int(ENGINE_SEGMENT_MAX, c->mss);

  if (s->length > limit) fail(conn, "payload length expected at most %d observed %d", limit, s->length);
  if (!v->synced) fail(conn, "data before a SYN-ACK reached the engine");
  if (seq_lt(first, k->iss + 1))
    fail(conn, "data seq expected at least 0x%x (ISS + 1) observed 0x%x", k->iss + 1, first);
  if (seq_lt(k->high, first))
    fail(conn, "data seq not contiguous: expected at most 0x%x (end of bytes sent) observed 0x%x", k->high,
         first);
  if (k->fin && seq_lt(k->fin_seq, end))
    fail(conn, "data end expected at most 0x%x (FIN) observed 0x%x", k->fin_seq, end);

  /* the engine's right edge is at most the highest one given to it, and a one-byte probe may pass
     a closed window */
  uint32_t bound = seq_lt(v->edge, k->high) ? k->high : v->edge;
  int probe = s->length == 1 && first == bound && v->wnd == 0;
  if (v->synced && seq_lt(bound, end) && !probe)
    fail(conn, "data end expected at most 0x%x (venue window) observed 0x%x", bound, end);

  /* bytes against the committed stream and against their first copy */
  int missing = 0;
  int wrong = 0;
  int changed = 0;
  uint32_t missing_seq = 0;
  uint32_t wrong_seq = 0;
  uint32_t changed_seq = 0;
  int wrong_expected = 0;
  int wrong_observed = 0;
  int changed_expected = 0;
  int changed_observed = 0;
  for (int i = 0; i < s->length; i++) {
    uint32_t seq = first + (uint32_t)i;
    int byte = s->payload[i];
    int committed = tcpm_committed(conn, seq);
    if (committed == -1) {
      if (!missing++) missing_seq = seq;
    } else if (committed >= 0 && committed != byte) {
      if (!wrong++) {
        wrong_seq = seq;
        wrong_expected = committed;
        wrong_observed = byte;
      }
    }
    if (seq_lt(seq, k->iss + 1)) continue;
    uint32_t offset = seq - k->iss - 1;
    if (offset < k->seen.length && k->known.data[offset] && k->seen.data[offset] != byte) {
      if (!changed++) {
        changed_seq = seq;
        changed_expected = k->seen.data[offset];
        changed_observed = byte;
      }
    }
  }
  if (missing)
    fail(conn, "payload byte at seq 0x%x expected a committed byte observed none (%d bytes of aborted or "
               "rejected messages or beyond NXT)",
         missing_seq, missing);
  if (wrong)
    fail(conn, "payload byte at seq 0x%x expected 0x%02x observed 0x%02x (%d bytes differ from the committed "
               "stream)",
         wrong_seq, wrong_expected, wrong_observed, wrong);
  if (changed)
    fail(conn, "resent byte at seq 0x%x expected 0x%02x (first copy) observed 0x%02x (%d bytes differ)",
         changed_seq, changed_expected, changed_observed, changed);

  /* keep the first copy of new bytes */
  if (seq_lt(first, k->iss + 1) || !seq_lt(k->high, end)) return;
  uint32_t from = seq_lt(k->high, first) ? first : k->high;
  uint32_t gap = from - k->high;
  if (gap > GAP_STORE_MAX) return;
  for (uint32_t i = 0; i < gap; i++) {
    bytes_push(&k->seen, 0);
    bytes_push(&k->known, 0);
  }
  for (uint32_t seq = from; seq != end; seq++) {
    bytes_push(&k->seen, s->payload[seq - first]);
    bytes_push(&k->known, 1);
  }
  k->high = end;
}

static void check_sequence(int conn, const segment_t *s, long long first_beat_cycle) {
  conn_t *c = &conns[conn];
  check_t *k = &c->check;
  view_t *v = &c->view;
  int flags = s->flags;
  uint32_t max_seq = k->high + (uint32_t)k->fin;
  uint32_t low_seq = k->previous_max;

  if (flags & FLAG_SYN) {
    if (!(k->syn_only && s->seq == k->iss)) check_reset(k, v, s->seq, s->window);
    expect_value(conn, "SYN ack", 0, s->ack);
    return;
  }
  if (!k->have_syn) {
    fail(conn, "flags 0x%02x before any SYN of the connection", flags);
    return;
  }
  k->syn_only = 0;
  k->previous_max = max_seq;

  expect_value(conn, "window (as in the SYN)", (unsigned)k->window, (unsigned)s->window);

  if (flags & FLAG_ACK) {
    if (!v->synced) {
      fail(conn, "ACK 0x%x before a SYN-ACK reached the engine", s->ack);
    } else if (seq_lt(s->ack, c->iss + 1) || seq_lt(v->sent_end, s->ack)) {
      fail(conn, "ack expected in [0x%x, 0x%x] (venue bytes given to the engine) observed 0x%x", c->iss + 1,
           v->sent_end, s->ack);
    }
  }

  if (s->length > 0) {
    if (v->armed && seq_le(s->seq, v->hole) && seq_lt(v->hole, s->seq + (uint32_t)s->length) &&
        first_beat_cycle >= v->armed_cycle) {
      long long latency = first_beat_cycle - v->armed_cycle;
      v->armed = 0;
      c->stats[VENUE_STAT_FASTRX_COUNT]++;
      fastrx_record(c, v->armed_cycle, first_beat_cycle);
      if (latency > c->fastrx_max) {
        c->fastrx_max = latency;
        c->fastrx_worst_cycle = v->armed_cycle;
      }
    }
    c->stats[VENUE_STAT_DATA_FRAMES]++;
    if (seq_lt(s->seq, k->high)) c->stats[VENUE_STAT_RETRANS_FRAMES]++;
    check_payload(conn, s);
    return;
  }

  switch (flags) {
  /* the header of a pure ACK or an RST can be built while the connection's previous frame is
     still on the wire, so MAX from before that frame is also right */
  case FLAG_ACK:
  case FLAG_RST | FLAG_ACK:
    if (seq_lt(s->seq, low_seq) || seq_lt(max_seq, s->seq))
      fail(conn, "%s seq expected MAX (+ 1 after the FIN) in [0x%x, 0x%x] observed 0x%x",
           flags == FLAG_ACK ? "pure ACK" : "RST", low_seq, max_seq, s->seq);
    break;
  case FLAG_FIN | FLAG_ACK:
    if (k->fin) {
      expect_value(conn, "FIN seq (as first sent)", k->fin_seq, s->seq);
    } else {
      expect_value(conn, "FIN seq (end of the bytes sent)", k->high, s->seq);
      if (s->seq == k->high) {
        k->fin = 1;
        k->fin_seq = s->seq;
      }
    }
    if (tcpm_committed(conn, s->seq) != -1)
      fail(conn, "FIN at seq 0x%x expected no committed byte from there observed byte 0x%02x", s->seq,
           tcpm_committed(conn, s->seq));
    break;
  case FLAG_RST:
    if (s->seq != k->iss + 1 && !(v->have_bad_ack && s->seq == v->bad_ack))
      fail(conn, "RST seq expected 0x%x (ISS + 1)%s observed 0x%x", k->iss + 1,
           v->have_bad_ack ? " or the refused ack" : "", s->seq);
    expect_value(conn, "RST ack", 0, s->ack);
    break;
  default:
    break;
  }
}

static const char *flags_name(int flags) {
  switch (flags) {
  case FLAG_SYN: return "SYN";
  case FLAG_ACK | FLAG_PSH: return "data";
  case FLAG_ACK: return "pure ACK";
  case FLAG_FIN | FLAG_ACK: return "FIN";
  case FLAG_RST | FLAG_ACK: return "RST";
  case FLAG_RST: return "RST";
  default: return NULL;
  }
}

/* returns whether the frame reaches the venue's stack (its addresses and checksums are right) */
static int check_frame(int conn, const uint8_t *f, int length, segment_t *s) {
  const conn_t *c = &conns[conn];
  int wire_ok = 1;
  int l2 = 14;

  expect_value(conn, "ethernet destination", c->venue_mac, get48(f));
  expect_value(conn, "ethernet source", c->engine_mac, get48(f + 6));
  if (get48(f) != c->venue_mac) wire_ok = 0;
  unsigned type = get16(f + 12);
  if (c->tag_enable) {
    if (type != 0x8100) {
      expect_value(conn, "802.1Q tag type", 0x8100, type);
      return 0;
    }
    expect_value(conn, "802.1Q TCI", (unsigned)c->tci & 0xFFFF, get16(f + 14));
    l2 = 18;
  } else if (type == 0x8100) {
    fail(conn, "802.1Q tag expected none observed TCI 0x%x", get16(f + 14));
    l2 = 18;
  }
  if (get16(f + l2 - 2) != 0x0800) {
    expect_value(conn, "EtherType", 0x0800, get16(f + l2 - 2));
    return 0;
  }

  const uint8_t *ip = f + l2;
  int total = (int)get16(ip + 2);
  expect_value(conn, "IPv4 version and IHL", 0x45, ip[0]);
  expect_value(conn, "IPv4 TOS", 0, ip[1]);
  expect_value(conn, "IPv4 identification", 0, get16(ip + 4));
  expect_value(conn, "IPv4 flags and fragment offset", 0x4000, get16(ip + 6));
  expect_value(conn, "IPv4 TTL", 64, ip[8]);
  expect_value(conn, "IPv4 protocol", 6, ip[9]);
  if (ip[0] != 0x45 || ip[9] != 6) return 0;
  if (total < 40 || l2 + total > length) {
    fail(conn, "IPv4 total length expected 40 to %d (frame of %d bytes) observed %d", length - l2, length, total);
    return 0;
  }
  if (fold(sum16(ip, 20, 0)) != 0xFFFF) {
    uint8_t header[20];
    memcpy(header, ip, sizeof header);
    put16(header + 10, 0);
    expect_value(conn, "IPv4 header checksum", ~fold(sum16(header, 20, 0)) & 0xFFFF, get16(ip + 10));
    wire_ok = 0;
  }

  /* padding and stretch */
  if (length < MIN_FRAME) fail(conn, "frame length expected at least %d observed %d", MIN_FRAME, length);
  for (int i = l2 + total; i < length; i++) {
    if (f[i]) {
      fail(conn, "byte %d after the IPv4 datagram (%d bytes) expected 0x00 observed 0x%02x", i, l2 + total, f[i]);
      break;
    }
  }

  const uint8_t *tcp = ip + 20;
  int tcp_length = total - 20;
  int header = (tcp[12] >> 4) * 4;
  int flags = tcp[13] & 0x3F;
  if (header < 20 || header > tcp_length) {
    fail(conn, "TCP data offset expected 5 or 6 observed %d (TCP length %d)", tcp[12] >> 4, tcp_length);
    return 0;
  }
  if (fold(pseudo_sum(ip, tcp_length) + sum16(tcp, tcp_length, 0)) != 0xFFFF) {
    uint8_t head[24];
    int part = header < 24 ? header : 24;
    memcpy(head, tcp, (size_t)part);
    put16(head + 16, 0);
    uint32_t sum = pseudo_sum(ip, tcp_length) + sum16(head, part, 0) + sum16(tcp + part, tcp_length - part, 0);
    expect_value(conn, "TCP checksum", ~fold(sum) & 0xFFFF, get16(tcp + 16));
    wire_ok = 0;
  }
  if ((tcp[12] & 0x0F) || (tcp[13] & 0xC0))
    fail(conn, "TCP reserved bits expected 0 observed 0x%x", (tcp[12] & 0x0F) << 8 | (tcp[13] & 0xC0));
  expect_value(conn, "TCP urgent pointer", 0, get16(tcp + 18));

  s->conn = conn;
  s->flags = flags;
  s->seq = get32(tcp + 4);
  s->ack = get32(tcp + 8);
  s->window = (int)get16(tcp + 14);
  s->mss = -1;
  s->length = tcp_length - header;
  s->payload = tcp + header;

  /* flags and options */
  const char *name = flags_name(flags);
  if (!name) fail(conn, "TCP flags expected SYN, ACK+PSH, ACK, FIN+ACK, RST+ACK or RST observed 0x%02x", flags);
  if (flags == (FLAG_ACK | FLAG_PSH) && s->length == 0) fail(conn, "data frame expected payload observed none");
  if (name && flags != (FLAG_ACK | FLAG_PSH) && s->length > 0)
    fail(conn, "%s frame expected no payload observed %d bytes", name, s->length);
  if (flags & FLAG_SYN) {
    expect_value(conn, "SYN data offset", 6, (unsigned)header / 4);
    if (header == 24) {
      if (tcp[20] != 2 || tcp[21] != 4) {
        fail(conn, "SYN option expected MSS (kind 2, length 4) observed kind %d length %d", tcp[20], tcp[21]);
      } else {
        s->mss = (int)get16(tcp + 22);
        if (s->mss == 0) fail(conn, "SYN MSS option expected non-zero observed 0");
      }
    }
  } else {
    expect_value(conn, "TCP data offset", 5, (unsigned)header / 4);
  }
  return wire_ok;
}

/* interface */

void venue_reset(void) {
  initialized = 1;
  for (int n = 0; n < NUM_CONN; n++) {
    conn_t *c = &conns[n];
    bytes_free(&c->app);
    bytes_free(&c->stream);
    bytes_free(&c->check.seen);
    bytes_free(&c->check.known);
    free(c->held_out);
    free(c->held_payload);
    free(c->fastrx_cycles);
    memset(c, 0, sizeof *c);
    c->ack_every = 1;
    c->rng = 1;
    c->rto_due = -1;
    c->ack_due = -1;
    c->time_wait_due = -1;
    c->fastrx_max = -1;
    c->fastrx_worst_cycle = -1;
  }
  memset(unmatched_stats, 0, sizeof unmatched_stats);
  for (size_t i = 0; i < queue_length; i++) free(queue[i]);
  queue_length = 0;
  free(current);
  current = NULL;
  frame_in_length = 0;
  frame_in_overflow = 0;
  now = 0;
}

void venue_conn(int conn, unsigned long long venue_mac, unsigned long long engine_mac, int tag_enable, int tci,
                unsigned venue_ip, unsigned engine_ip, int venue_port, int engine_port, unsigned venue_iss,
                int venue_mss, int window) {
  if (!initialized) venue_reset();
  if (conn < 0 || conn >= NUM_CONN) return;
  conn_t *c = &conns[conn];

  c->configured = 1;
  c->venue_mac = venue_mac & 0xFFFFFFFFFFFFull;
  c->engine_mac = engine_mac & 0xFFFFFFFFFFFFull;
  c->tag_enable = tag_enable != 0;
  c->tci = tci & 0xFFFF;
  c->venue_ip = venue_ip;
  c->engine_ip = engine_ip;
  c->venue_port = venue_port & 0xFFFF;
  c->engine_port = engine_port & 0xFFFF;
  c->iss = venue_iss;
  c->mss = venue_mss;
  c->window = window;

  stack_to_listen(c);
  free(c->held_out);
  c->held_out = NULL;
  c->held_in = 0;
  c->stream.length = 0;
  c->fin_seen = 0;
  c->fin_seq = 0;
  memset(&c->check, 0, offsetof(check_t, seen));
  c->check.seen.length = 0;
  c->check.known.length = 0;
  memset(&c->view, 0, sizeof c->view);
  memset(c->stats, 0, sizeof c->stats);
  c->fastrx_max = -1;
  c->fastrx_worst_cycle = -1;
  c->fastrx_length = 0;
  c->segment_max = 0;
  c->overlap_left = 0;
  c->lose_armed = 0;
}

void venue_policy(int conn, int ack_every, int ack_delay, int loss_pm, int dup_pm, int reorder_pm, int corrupt_pm,
                  int seed) {
  if (!initialized) venue_reset();
  for (int n = 0; n < NUM_CONN; n++) {
    if (conn >= 0 && conn != n) continue;
    conn_t *c = &conns[n];
    c->ack_every = ack_every > 0 ? ack_every : 1;
    c->ack_delay = ack_delay > 0 ? ack_delay : 0;
    c->loss_pm = loss_pm;
    c->dup_pm = dup_pm;
    c->reorder_pm = reorder_pm;
    c->corrupt_pm = corrupt_pm;
    c->rng = (uint64_t)(unsigned)seed * 0x100000001B3ull + (uint64_t)n;
  }
}

void venue_tx_byte(int byte) {
  if (frame_in_length < FRAME_IN_MAX)
    frame_in[frame_in_length++] = (uint8_t)byte;
  else
    frame_in_overflow = 1;
}

int venue_tx_end(int error_flag, long long first_beat_cycle) {
  int length = frame_in_length;
  int overflow = frame_in_overflow;
  int conn = identify(frame_in, length);
  long long *stats = conn >= 0 ? conns[conn].stats : unmatched_stats;
  segment_t segment;

  frame_in_length = 0;
  frame_in_overflow = 0;
  frame_number++;
  frame_errors = 0;
  if (first_beat_cycle > now) now = first_beat_cycle;

  stats[VENUE_STAT_FRAMES_IN]++;
  if (error_flag) {
    stats[VENUE_STAT_ERROR_FRAMES]++;
    return 0;
  }
  if (overflow) fail(conn, "frame length expected at most %d observed more", FRAME_IN_MAX);
  if (conn < 0) {
    if (length < 54)
      fail(conn, "frame length expected at least %d observed %d", MIN_FRAME, length);
    else
      fail(conn, "no venue connection for the frame's addresses and ports");
    return frame_errors;
  }

  int wire_ok = check_frame(conn, frame_in, length, &segment);
  if (wire_ok) {
    check_sequence(conn, &segment, first_beat_cycle);
    policy_input(conn, &segment);
  }
  return frame_errors;
}

static void run_timers(int conn) {
  conn_t *c = &conns[conn];

  if (c->held_in && now >= c->held_in_release) release_segment(conn);
  if (c->held_out && now >= c->held_out_release) {
    queue_push(c->held_out, now);
    c->held_out = NULL;
  }
  if (c->time_wait_due >= 0 && now >= c->time_wait_due) stack_to_listen(c);
  if (c->ack_due >= 0 && now >= c->ack_due) send_ack_now(conn);

  int probe = 0;
  if (c->rto_due >= 0 && now >= c->rto_due) {
    c->rto_due = -1;
    if (c->state == VENUE_SYN_RCVD) {
      send_syn_ack(conn);
    } else if (seq_lt(c->snd_una, c->snd_max)) {
      c->snd_nxt = c->snd_una;
    } else {
      probe = 1;
    }
    if (seq_lt(c->snd_una, c->snd_max)) c->rto_due = now + RTO_CYCLES;
  }
  output(conn, probe);
}

int venue_poll(long long cycle) {
  if (cycle > now) now = cycle;
  for (int n = 0; n < NUM_CONN; n++)
    if (conns[n].configured) run_timers(n);
  if (current) return current->length;

  for (;;) {
    size_t best = queue_length;
    for (size_t i = 0; i < queue_length; i++) {
      const out_frame_t *f = queue[i];
      if (f->due > cycle) continue;
      if (best == queue_length || f->due < queue[best]->due ||
          (f->due == queue[best]->due && f->serial < queue[best]->serial))
        best = i;
    }
    if (best == queue_length) return 0;
    out_frame_t *f = queue[best];
    memmove(queue + best, queue + best + 1, (queue_length - best - 1) * sizeof *queue);
    queue_length--;
    if (conns[f->conn].mute) {
      free(f);
      continue;
    }
    current = f;
    return f->length;
  }
}

int venue_rx_byte(int index) {
  if (!current || index < 0 || index >= current->length) return 0;
  return current->bytes[index];
}

int venue_rx_error(void) { return current ? current->error_flag : 0; }

/* the engine's view of the venue, advanced by each frame that it takes */
void venue_rx_done(long long tlast_cycle) {
  out_frame_t *f = current;
  if (!f) return;
  current = NULL;
  if (tlast_cycle > now) now = tlast_cycle;

  conn_t *c = &conns[f->conn];
  view_t *v = &c->view;
  check_t *k = &c->check;
  c->stats[VENUE_STAT_FRAMES_OUT]++;
  if (f->corrupt || (f->flags & FLAG_RST) || !k->have_syn) {
    free(f);
    return;
  }

  if (f->flags & FLAG_SYN) {
    if (f->ack != k->iss + 1) {
      v->have_bad_ack = 1;
      v->bad_ack = f->ack;
    } else if (!v->synced) {
      v->synced = 1;
      v->una = f->ack;
      v->wnd = (uint32_t)f->window;
      v->wl1 = f->seq;
      v->wl2 = f->ack;
      v->edge = f->ack + (uint32_t)f->window;
      v->sent_end = f->seq + 1;
      v->dup_count = 0;
    }
    free(f);
    return;
  }
  if (!(f->flags & FLAG_ACK) || !v->synced) {
    free(f);
    return;
  }

  uint32_t end = f->seq + (uint32_t)f->payload_length + ((f->flags & FLAG_FIN) ? 1u : 0u);
  if (seq_lt(v->sent_end, end)) v->sent_end = end;

  uint32_t engine_max = k->high + (uint32_t)k->fin;
  int pure = f->payload_length == 0 && !(f->flags & FLAG_FIN);
  if (pure && f->ack == v->una && (uint32_t)f->window == v->wnd && seq_lt(v->una, engine_max)) {
    c->stats[VENUE_STAT_DUPACKS_SENT]++;
    if (++v->dup_count == 3) {
      v->armed = 1;
      v->armed_cycle = tlast_cycle;
      v->hole = f->ack;
    }
  }
  if (seq_lt(v->una, f->ack) && seq_le(f->ack, engine_max)) {
    v->una = f->ack;
    v->dup_count = 0;
    if (v->armed && seq_lt(v->hole, v->una)) v->armed = 0;
  }
  if (seq_le(v->una, f->ack) && (seq_lt(v->wl1, f->seq) || (f->seq == v->wl1 && seq_le(v->wl2, f->ack)))) {
    v->wnd = (uint32_t)f->window;
    v->wl1 = f->seq;
    v->wl2 = f->ack;
  }
  if (seq_lt(v->edge, v->una + v->wnd)) v->edge = v->una + v->wnd;
  if (seq_lt(v->edge, f->ack + (uint32_t)f->window)) v->edge = f->ack + (uint32_t)f->window;
  free(f);
}

void venue_app_send(int conn, int byte) {
  if (conn < 0 || conn >= NUM_CONN || conns[conn].fin_req) return;
  bytes_push(&conns[conn].app, (uint8_t)byte);
}

void venue_set_window(int conn, int window) {
  if (conn < 0 || conn >= NUM_CONN) return;
  conn_t *c = &conns[conn];
  int changed = c->window != window;
  c->window = window;
  int synced = c->state != VENUE_CLOSED && c->state != VENUE_LISTEN && c->state != VENUE_SYN_RCVD;
  if (changed && synced) send_ack_now(conn);
}

void venue_fin(int conn) {
  if (conn < 0 || conn >= NUM_CONN) return;
  conn_t *c = &conns[conn];
  if (c->state == VENUE_SYN_RCVD || c->state == VENUE_ESTABLISHED || c->state == VENUE_CLOSE_WAIT)
    c->fin_req = 1;
}

void venue_rst(int conn) {
  if (conn < 0 || conn >= NUM_CONN) return;
  conn_t *c = &conns[conn];
  if (c->state == VENUE_CLOSED || c->state == VENUE_LISTEN) return;
  send_control(conn, FLAG_RST | FLAG_ACK, c->snd_max, c->rcv_nxt);
  stack_to_listen(c);
}

void venue_refuse(int conn, int refuse, int bad_ack) {
  if (conn < 0 || conn >= NUM_CONN) return;
  conns[conn].refuse = refuse != 0;
  conns[conn].bad_ack = bad_ack != 0;
}

void venue_mute(int conn, int mute) {
  if (conn < 0 || conn >= NUM_CONN) return;
  conn_t *c = &conns[conn];
  c->mute = mute != 0;
  if (c->mute && c->held_out) {
    free(c->held_out);
    c->held_out = NULL;
  }
}

void venue_segment(int conn, int max_payload) {
  if (conn < 0 || conn >= NUM_CONN) return;
  conns[conn].segment_max = max_payload > 0 ? max_payload : 0;
}

void venue_overlap(int conn, int count) {
  if (conn < 0 || conn >= NUM_CONN) return;
  conns[conn].overlap_left = count > 0 ? count : 0;
}

void venue_lose(int conn, unsigned seq) {
  if (conn < 0 || conn >= NUM_CONN) return;
  conns[conn].lose_armed = 1;
  conns[conn].lose_seq = seq;
}

long long venue_fastrx_worst_cycle(int conn) {
  long long best = -1;
  long long cycle = -1;
  for (int n = 0; n < NUM_CONN; n++) {
    if (conn >= 0 && conn < NUM_CONN && conn != n) continue;
    if (conns[n].fastrx_max > best) {
      best = conns[n].fastrx_max;
      cycle = conns[n].fastrx_worst_cycle;
    }
  }
  return cycle;
}

long long venue_fastrx_event(int conn, int index, int which) {
  if (conn < 0 || conn >= NUM_CONN || index < 0 || which < 0 || which > 1) return -1;
  size_t at = 2 * (size_t)index + (size_t)which;
  return at < conns[conn].fastrx_length ? conns[conn].fastrx_cycles[at] : -1;
}

int venue_state(int conn) { return conn >= 0 && conn < NUM_CONN ? conns[conn].state : VENUE_CLOSED; }

int venue_stream_len(int conn) { return conn >= 0 && conn < NUM_CONN ? (int)conns[conn].stream.length : 0; }

int venue_stream_byte(int conn, int index) {
  if (conn < 0 || conn >= NUM_CONN || index < 0 || (size_t)index >= conns[conn].stream.length) return -1;
  return conns[conn].stream.data[index];
}

int venue_fin_seen(int conn) { return conn >= 0 && conn < NUM_CONN ? conns[conn].fin_seen : 0; }

unsigned venue_fin_seq(int conn) { return conn >= 0 && conn < NUM_CONN ? conns[conn].fin_seq : 0; }

/* a connection outside 0 to 7 gives the totals, frames that matched no connection included */
int venue_stat(int conn, int which) {
  if (which < 0 || which >= NUM_STATS) return 0;
  if (which == VENUE_STAT_FASTRX_MAX) {
    long long best = -1;
    for (int n = 0; n < NUM_CONN; n++)
      if ((conn < 0 || conn >= NUM_CONN || conn == n) && conns[n].fastrx_max > best) best = conns[n].fastrx_max;
    return (int)best;
  }
  if (conn >= 0 && conn < NUM_CONN) return (int)conns[conn].stats[which];
  long long total = unmatched_stats[which];
  for (int n = 0; n < NUM_CONN; n++) total += conns[n].stats[which];
  return (int)total;
}

int venue_errors(void) { return (int)error_count; }

const char *venue_error_text(void) { return error_text; }

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "btw_tcp_model.h"
#include "btw_tcp_venue.h"

#define NUM_CONN 8
#define STREAM_MAX 65536

enum { FIN = 0x01, SYN = 0x02, RST = 0x04, PSH = 0x08, ACK = 0x10, URG = 0x20 };

static int passed;
static int failed;
static long long cycle = 1000;

static void check(int ok, const char *what, long long got, long long expected) {
  if (ok) {
    passed++;
    return;
  }
  failed++;
  printf("FAIL %s: got %lld expected %lld\n", what, got, expected);
}

static void check_eq(const char *what, long long got, long long expected) { check(got == expected, what, got, expected); }

#define CHECK_EQ(what, got, expected) check_eq(what, (long long)(got), (long long)(expected))

static void check_text(const char *what, const char *part) {
  const char *text = venue_error_text();
  if (strstr(text, part)) {
    passed++;
    return;
  }
  failed++;
  printf("FAIL %s: error text \"%s\" lacks \"%s\"\n", what, text, part);
}

/* stand-in for the reference model's committed streams */

static struct {
  uint32_t iss;
  uint32_t nxt;
  uint32_t old;
  uint8_t bytes[STREAM_MAX];
} committed[NUM_CONN];

static int seq_lt(uint32_t a, uint32_t b) { return (int32_t)(a - b) < 0; }

int tcpm_committed(int conn, unsigned seq) {
  if (conn < 0 || conn >= NUM_CONN) return -1;
  if (seq_lt(seq, committed[conn].iss + 1) || !seq_lt(seq, committed[conn].nxt)) return -1;
  if (seq_lt(seq, committed[conn].old)) return -2;
  return committed[conn].bytes[seq - committed[conn].iss - 1];
}

static void commit_open(int conn, uint32_t iss) {
  committed[conn].iss = iss;
  committed[conn].nxt = iss + 1;
  committed[conn].old = iss + 1;
  for (int i = 0; i < STREAM_MAX; i++) committed[conn].bytes[i] = (uint8_t)(i * 7 + conn * 31 + 3);
}

static void commit(int conn, int length) { committed[conn].nxt += (uint32_t)length; }

static const uint8_t *stream_at(int conn, uint32_t seq) {
  return committed[conn].bytes + (seq - committed[conn].iss - 1);
}

/* the engine end of a connection */

typedef struct {
  int conn;
  uint64_t venue_mac;
  uint64_t engine_mac;
  int tag;
  int tci;
  uint32_t venue_ip;
  uint32_t engine_ip;
  int venue_port;
  int engine_port;
  uint32_t venue_iss;
  int venue_mss;
  int venue_window;
  uint32_t iss;
  int window;
  int mss;
  uint32_t high;
  int fin;
  uint32_t rcv_nxt;
} peer_t;

static peer_t peers[NUM_CONN];

static peer_t *peer_setup(int conn, uint32_t iss, int venue_window, int tag) {
  peer_t *p = &peers[conn];
  memset(p, 0, sizeof *p);
  p->conn = conn;
  p->venue_mac = 0x020000AA0000ull + (uint64_t)conn;
  p->engine_mac = 0x020000EE0000ull + (uint64_t)conn;
  p->tag = tag;
  p->tci = 0x0123 + conn;
  p->venue_ip = 0x0A000001u;
  p->engine_ip = 0x0A000100u + (uint32_t)conn;
  p->venue_port = 5001;
  p->engine_port = 40000 + conn;
  p->venue_iss = 0x10000000u * (uint32_t)(conn + 1);
  p->venue_mss = 1460;
  p->venue_window = venue_window;
  p->iss = iss;
  p->window = 4096;
  p->mss = 1000;
  p->high = iss + 1;
  p->rcv_nxt = 0;
  venue_conn(conn, p->venue_mac, p->engine_mac, tag, p->tci, p->venue_ip, p->engine_ip, p->venue_port, p->engine_port,
             p->venue_iss, p->venue_mss, venue_window);
  commit_open(conn, iss);
  return p;
}

static unsigned get16(const uint8_t *b) { return (unsigned)b[0] << 8 | b[1]; }
static uint32_t get32(const uint8_t *b) { return (uint32_t)get16(b) << 16 | get16(b + 2); }

static void put16(uint8_t *b, unsigned value) {
  b[0] = (uint8_t)(value >> 8);
  b[1] = (uint8_t)value;
}

static void put32(uint8_t *b, uint32_t value) {
  put16(b, value >> 16);
  put16(b + 2, value & 0xFFFF);
}

static uint32_t ones_sum(const uint8_t *b, int length) {
  uint32_t sum = 0;
  for (int i = 0; i < length; i++) sum += (i & 1) ? b[i] : (uint32_t)b[i] << 8;
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  return sum;
}

static int l2_length(const uint8_t *f) { return get16(f + 12) == 0x8100 ? 18 : 14; }

static uint32_t tcp_sum(const uint8_t *ip) {
  int tcp_length = (int)get16(ip + 2) - 20;
  uint8_t pseudo[12];
  memcpy(pseudo, ip + 12, 8);
  pseudo[8] = 0;
  pseudo[9] = 6;
  put16(pseudo + 10, (unsigned)tcp_length);
  uint32_t sum = ones_sum(pseudo, 12) + ones_sum(ip + 20, tcp_length);
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  return sum;
}

/* recompute both checksums after a field was changed */
static void reseal(uint8_t *f) {
  uint8_t *ip = f + l2_length(f);
  put16(ip + 10, 0);
  put16(ip + 10, ~ones_sum(ip, 20) & 0xFFFF);
  put16(ip + 36, 0);
  put16(ip + 36, ~tcp_sum(ip) & 0xFFFF);
}

static int engine_frame(const peer_t *p, uint8_t *f, int flags, uint32_t seq, uint32_t ack, const uint8_t *payload,
                        int length, int stretch) {
  int options = (flags & SYN) ? 4 : 0;
  int total = 40 + options + length;
  int offset = 12;

  memset(f, 0, 2048);
  for (int i = 0; i < 6; i++) {
    f[i] = (uint8_t)(p->venue_mac >> (40 - 8 * i));
    f[6 + i] = (uint8_t)(p->engine_mac >> (40 - 8 * i));
  }
  if (p->tag) {
    put16(f + 12, 0x8100);
    put16(f + 14, (unsigned)p->tci);
    offset = 16;
  }
  put16(f + offset, 0x0800);
  uint8_t *ip = f + offset + 2;
  ip[0] = 0x45;
  put16(ip + 2, (unsigned)total);
  put16(ip + 6, 0x4000);
  ip[8] = 64;
  ip[9] = 6;
  put32(ip + 12, p->engine_ip);
  put32(ip + 16, p->venue_ip);
  uint8_t *tcp = ip + 20;
  put16(tcp, (unsigned)p->engine_port);
  put16(tcp + 2, (unsigned)p->venue_port);
  put32(tcp + 4, seq);
  put32(tcp + 8, ack);
  tcp[12] = (uint8_t)((5 + options / 4) << 4);
  tcp[13] = (uint8_t)flags;
  put16(tcp + 14, (unsigned)p->window);
  if (options) {
    tcp[20] = 2;
    tcp[21] = 4;
    put16(tcp + 22, (unsigned)p->mss);
  }
  if (length) memcpy(tcp + 20 + options, payload, (size_t)length);
  reseal(f);

  int frame = offset + 2 + total + stretch;
  return frame < 60 ? 60 : frame;
}

static int feed_at(const uint8_t *f, int length, int error_flag, long long first_beat) {
  for (int i = 0; i < length; i++) venue_tx_byte(f[i]);
  cycle = first_beat + (length + 7) / 8;
  return venue_tx_end(error_flag, first_beat);
}

static int feed(const uint8_t *f, int length, int error_flag) { return feed_at(f, length, error_flag, cycle + 1); }

/* frames of the engine, advancing its own state */

static int send_syn(peer_t *p) {
  uint8_t f[2048];
  int length = engine_frame(p, f, SYN, p->iss, 0, NULL, 0, 0);
  p->high = p->iss + 1;
  p->fin = 0;
  return feed(f, length, 0);
}

static int send_ack(peer_t *p) {
  uint8_t f[2048];
  int length = engine_frame(p, f, ACK, p->high + (uint32_t)p->fin, p->rcv_nxt, NULL, 0, 0);
  return feed(f, length, 0);
}

static int send_data_at(peer_t *p, uint32_t seq, int length, long long first_beat) {
  uint8_t f[2048];
  int frame = engine_frame(p, f, ACK | PSH, seq, p->rcv_nxt, stream_at(p->conn, seq), length, 0);
  if (seq_lt(p->high, seq + (uint32_t)length)) p->high = seq + (uint32_t)length;
  return feed_at(f, frame, 0, first_beat);
}

static int send_data(peer_t *p, uint32_t seq, int length) { return send_data_at(p, seq, length, cycle + 1); }

static int send_fin(peer_t *p) {
  uint8_t f[2048];
  int length = engine_frame(p, f, FIN | ACK, p->high, p->rcv_nxt, NULL, 0, 0);
  p->fin = 1;
  return feed(f, length, 0);
}

/* frames of the venue */

typedef struct {
  int length;
  int error_flag;
  int tagged;
  int tci;
  uint64_t destination;
  int ip_ok;
  int tcp_ok;
  int flags;
  uint32_t seq;
  uint32_t ack;
  int window;
  int mss;
  int payload_length;
  uint8_t payload[2048];
} got_t;

static int take(got_t *g) {
  int length = venue_poll(cycle);
  uint8_t f[2048];

  memset(g, 0, sizeof *g);
  if (!length) return 0;
  for (int i = 0; i < length && i < (int)sizeof f; i++) f[i] = (uint8_t)venue_rx_byte(i);
  g->length = length;
  g->error_flag = venue_rx_error();
  cycle += (length + 7) / 8;
  venue_rx_done(cycle);
  cycle++;

  int l2 = l2_length(f);
  g->tagged = l2 == 18;
  g->tci = g->tagged ? (int)get16(f + 14) : -1;
  g->destination = (uint64_t)get16(f) << 32 | get32(f + 2);
  uint8_t *ip = f + l2;
  uint8_t *tcp = ip + 20;
  int header = (tcp[12] >> 4) * 4;
  g->ip_ok = ones_sum(ip, 20) == 0xFFFF;
  g->tcp_ok = tcp_sum(ip) == 0xFFFF;
  g->flags = tcp[13];
  g->seq = get32(tcp + 4);
  g->ack = get32(tcp + 8);
  g->window = (int)get16(tcp + 14);
  g->mss = header == 24 && tcp[20] == 2 ? (int)get16(tcp + 22) : -1;
  g->payload_length = (int)get16(ip + 2) - 20 - header;
  memcpy(g->payload, tcp + header, (size_t)g->payload_length);
  return 1;
}

/* the next venue frame must be a pure ACK with this ack number and window */
static void expect_ack(const char *what, uint32_t ack, int window) {
  got_t g;
  char name[160];
  int present = take(&g);
  snprintf(name, sizeof name, "%s: frame present", what);
  CHECK_EQ(name, present, 1);
  if (!present) return;
  snprintf(name, sizeof name, "%s: flags", what);
  CHECK_EQ(name, g.flags, ACK);
  snprintf(name, sizeof name, "%s: ack", what);
  CHECK_EQ(name, g.ack, ack);
  snprintf(name, sizeof name, "%s: window", what);
  CHECK_EQ(name, g.window, window);
  snprintf(name, sizeof name, "%s: checksums", what);
  CHECK_EQ(name, g.ip_ok && g.tcp_ok && !g.error_flag, 1);
}

static void expect_none(const char *what) {
  got_t g;
  int present = take(&g);
  check(!present, what, g.flags, 0);
}

static void expect_stream(const char *what, int conn, int length) {
  int same = venue_stream_len(conn) == length;
  for (int i = 0; same && i < length; i++) same = venue_stream_byte(conn, i) == committed[conn].bytes[i];
  check(same, what, venue_stream_len(conn), length);
}

/* SYN, SYN-ACK and ACK */
static void drain(void) {
  got_t g;
  while (take(&g)) {
  }
}

static void establish(peer_t *p) {
  got_t g;
  drain();
  CHECK_EQ("open: SYN failures", send_syn(p), 0);
  take(&g);
  CHECK_EQ("open: SYN-ACK flags", g.flags, SYN | ACK);
  p->rcv_nxt = g.seq + 1;
  CHECK_EQ("open: ACK failures", send_ack(p), 0);
  CHECK_EQ("open: state", venue_state(p->conn), VENUE_ESTABLISHED);
}

static void test_handshake(void) {
  got_t g;
  peer_t *p = peer_setup(0, 0xFFFFFF00u, 8192, 0);

  CHECK_EQ("listen after configuration", venue_state(0), VENUE_LISTEN);
  CHECK_EQ("SYN failures", send_syn(p), 0);
  CHECK_EQ("SYN-ACK present", take(&g), 1);
  CHECK_EQ("SYN-ACK flags", g.flags, SYN | ACK);
  CHECK_EQ("SYN-ACK seq", g.seq, p->venue_iss);
  CHECK_EQ("SYN-ACK ack", g.ack, p->iss + 1);
  CHECK_EQ("SYN-ACK MSS option", g.mss, 1460);
  CHECK_EQ("SYN-ACK window", g.window, 8192);
  CHECK_EQ("SYN-ACK IPv4 checksum", g.ip_ok, 1);
  CHECK_EQ("SYN-ACK TCP checksum", g.tcp_ok, 1);
  CHECK_EQ("SYN-ACK padded length", g.length, 60);
  CHECK_EQ("SYN-ACK destination", g.destination, p->engine_mac);
  CHECK_EQ("syn received", venue_state(0), VENUE_SYN_RCVD);
  p->rcv_nxt = g.seq + 1;
  CHECK_EQ("ACK failures", send_ack(p), 0);
  CHECK_EQ("established", venue_state(0), VENUE_ESTABLISHED);
  expect_none("no answer to the handshake ACK");
}

static void test_data(void) {
  peer_t *p = &peers[0];
  uint32_t base = p->iss + 1;

  commit(0, 300);
  CHECK_EQ("data across the sequence wrap", send_data(p, base, 100), 0);
  expect_ack("ACK of each segment", base + 100, 8192);
  expect_stream("stream after one segment", 0, 100);

  venue_policy(0, 2, 50, 0, 0, 0, 0, 1);
  CHECK_EQ("second segment", send_data(p, base + 100, 100), 0);
  expect_none("no ACK after one of two segments");
  CHECK_EQ("third segment", send_data(p, base + 200, 100), 0);
  expect_none("ACK delayed");
  cycle += 50;
  expect_ack("ACK after the second segment and its delay", base + 300, 8192);
  expect_stream("stream after three segments", 0, 300);
  CHECK_EQ("data frames counted", venue_stat(0, VENUE_STAT_DATA_FRAMES), 3);
  CHECK_EQ("no retransmission counted", venue_stat(0, VENUE_STAT_RETRANS_FRAMES), 0);
}

static void test_fast_retransmit(void) {
  peer_t *p = &peers[0];
  uint32_t base = p->iss + 1;
  long long third = 0;

  commit(0, 400);
  venue_policy(0, 1, 0, 1000, 0, 0, 0, 1);
  CHECK_EQ("lost segment still checked", send_data(p, base + 300, 100), 0);
  CHECK_EQ("lost segment counted", venue_stat(0, VENUE_STAT_DROPPED_IN), 1);
  expect_none("no answer to a lost segment");

  venue_policy(0, 1, 0, 0, 0, 0, 0, 1);
  for (int i = 0; i < 3; i++) {
    char name[64];
    snprintf(name, sizeof name, "out-of-order segment %d", i + 1);
    CHECK_EQ(name, send_data(p, base + 400 + 100 * (uint32_t)i, 100), 0);
    snprintf(name, sizeof name, "duplicate ACK %d", i + 1);
    expect_ack(name, base + 300, 8192);
    third = cycle - 1;
  }
  CHECK_EQ("duplicate ACKs sent", venue_stat(0, VENUE_STAT_DUPACKS_SENT), 3);
  CHECK_EQ("no fast retransmit yet", venue_stat(0, VENUE_STAT_FASTRX_MAX), -1);
  expect_stream("out-of-order data not kept", 0, 300);

  CHECK_EQ("resend of the hole", send_data_at(p, base + 300, 100, third + 40), 0);
  CHECK_EQ("fast retransmit measured", venue_stat(0, VENUE_STAT_FASTRX_COUNT), 1);
  CHECK_EQ("fast retransmit latency", venue_stat(0, VENUE_STAT_FASTRX_MAX), 40);
  CHECK_EQ("fast retransmit worst case cycle", venue_fastrx_worst_cycle(0), third);
  CHECK_EQ("fast retransmit event third duplicate ACK", venue_fastrx_event(0, 0, 0), third);
  CHECK_EQ("fast retransmit event resend", venue_fastrx_event(0, 0, 1), third + 40);
  CHECK_EQ("no second fast retransmit event", venue_fastrx_event(0, 1, 0), -1);
  CHECK_EQ("fast retransmit event of another connection", venue_fastrx_event(1, 0, 0), -1);
  CHECK_EQ("fast retransmit event field out of range", venue_fastrx_event(0, 0, 2), -1);
  expect_ack("ACK at once when the hole fills", base + 400, 8192);

  for (int i = 0; i < 3; i++) {
    send_data(p, base + 400 + 100 * (uint32_t)i, 100);
    expect_ack("ACK of a resent segment", base + 500 + 100 * (uint32_t)i, 8192);
  }
  expect_stream("stream after recovery", 0, 700);
  CHECK_EQ("retransmissions counted", venue_stat(0, VENUE_STAT_RETRANS_FRAMES), 4);
  CHECK_EQ("fast retransmit counted once", venue_stat(0, VENUE_STAT_FASTRX_COUNT), 1);
  CHECK_EQ("fast retransmit recorded once", venue_fastrx_event(0, 1, 1), -1);
  CHECK_EQ("venue errors so far", venue_errors(), 0);
}

static void test_frame_faults(void) {
  peer_t *p = &peers[0];
  uint8_t f[2048];
  int length;
  int errors = venue_errors();

  /* an aborted message in a frame with the error flag */
  uint8_t junk[80];
  memset(junk, 0xA5, sizeof junk);
  length = engine_frame(p, f, ACK | PSH, p->high, p->rcv_nxt, junk, sizeof junk, 24);
  CHECK_EQ("error-flag frame ignored", feed(f, length, 1), 0);
  CHECK_EQ("error-flag frame counted", venue_stat(0, VENUE_STAT_ERROR_FRAMES), 1);
  expect_none("no answer to an error-flag frame");
  expect_stream("error-flag frame not reassembled", 0, 700);

  /* bad TCP checksum */
  commit(0, 50);
  length = engine_frame(p, f, ACK | PSH, p->high, p->rcv_nxt, stream_at(0, p->high), 50, 0);
  f[14 + 20 + 16] ^= 0x01;
  CHECK_EQ("bad TCP checksum", feed(f, length, 0), 1);
  check_text("checksum failure named", "TCP checksum");
  expect_none("no answer to a bad checksum");
  expect_stream("bad checksum frame not reassembled", 0, 700);
  CHECK_EQ("failures add up", venue_errors(), errors + 1);

  /* the same bytes in a good frame, stretched with zero bytes */
  length = engine_frame(p, f, ACK | PSH, p->high, p->rcv_nxt, stream_at(0, p->high), 50, 40);
  CHECK_EQ("stretched good frame", feed(f, length, 0), 0);
  p->high += 50;
  expect_ack("ACK of the stretched frame", p->high, 8192);

  /* a pure ACK whose header was built while the previous frame was on the wire */
  length = engine_frame(p, f, ACK, p->high - 50, p->rcv_nxt, NULL, 0, 0);
  CHECK_EQ("pure ACK with MAX from before the previous frame", feed(f, length, 0), 0);
  CHECK_EQ("the same MAX a frame later", feed(f, length, 0), 1);
  check_text("the same MAX a frame later", "pure ACK seq");

  /* field faults, one pure ACK each */
  struct {
    const char *name;
    int offset;
    int value;
    const char *text;
  } faults[] = {
      {"TTL", 14 + 8, 63, "TTL"},
      {"DF clear", 14 + 6, 0x00, "flags and fragment"},
      {"TOS", 14 + 1, 0x10, "TOS"},
      {"window change", 14 + 20 + 14, 0x20, "window"},
      {"URG flag", 14 + 20 + 13, ACK | URG, "TCP flags"},
      {"source MAC", 6, 0x12, "ethernet source"},
  };
  for (size_t i = 0; i < sizeof faults / sizeof faults[0]; i++) {
    char name[80];
    length = engine_frame(p, f, ACK, p->high, p->rcv_nxt, NULL, 0, 0);
    f[faults[i].offset] = (uint8_t)faults[i].value;
    reseal(f);
    snprintf(name, sizeof name, "fault %s", faults[i].name);
    CHECK_EQ(name, feed(f, length, 0), 1);
    check_text(name, faults[i].text);
  }

  length = engine_frame(p, f, ACK, p->high, p->rcv_nxt, NULL, 0, 0);
  f[14 + 10] ^= 0x40;
  CHECK_EQ("fault IPv4 checksum", feed(f, length, 0), 1);
  check_text("fault IPv4 checksum", "IPv4 header checksum");

  length = engine_frame(p, f, ACK, p->high, p->rcv_nxt, NULL, 0, 0);
  f[58] = 0x01;
  CHECK_EQ("fault padding", feed(f, length, 0), 1);
  check_text("fault padding", "after the IPv4 datagram");

  length = engine_frame(p, f, ACK, p->high + 1, p->rcv_nxt, NULL, 0, 0);
  CHECK_EQ("fault pure ACK seq", feed(f, length, 0), 1);
  check_text("fault pure ACK seq", "pure ACK seq");

  length = engine_frame(p, f, ACK, p->high, p->rcv_nxt + 5, NULL, 0, 0);
  CHECK_EQ("fault ack beyond the venue's data", feed(f, length, 0), 1);
  check_text("fault ack beyond the venue's data", "venue bytes");
  expect_ack("ACK answering an ack of unsent data", p->high, 8192);

  length = engine_frame(p, f, ACK, p->high, p->rcv_nxt, NULL, 0, 0);
  f[0] ^= 0x02;
  CHECK_EQ("fault destination MAC", feed(f, length, 0), 1);
  check_text("fault destination MAC", "ethernet destination");

  CHECK_EQ("good pure ACK after the faults", send_ack(p), 0);
  expect_none("no answer to pure ACKs");
}

static void test_content_faults(void) {
  got_t g;
  peer_t *p = peer_setup(1, 0x00001000u, 8192, 0);
  uint8_t f[2048];
  uint8_t bytes[100];
  int length;
  uint32_t base = p->iss + 1;

  establish(p);
  commit(1, 200);
  CHECK_EQ("content: first segment", send_data(p, base, 100), 0);
  take(&g);

  /* a resent byte that differs from its first copy, too old for the model to know */
  committed[1].old = base + 100;
  memcpy(bytes, stream_at(1, base), sizeof bytes);
  bytes[17] ^= 0xFF;
  length = engine_frame(p, f, ACK | PSH, base, p->rcv_nxt, bytes, 100, 0);
  CHECK_EQ("resent byte changed", feed(f, length, 0), 1);
  check_text("resent byte changed", "first copy");
  take(&g);
  committed[1].old = base;

  /* a byte that differs from the committed stream */
  memcpy(bytes, stream_at(1, base + 100), sizeof bytes);
  bytes[3] ^= 0x10;
  length = engine_frame(p, f, ACK | PSH, base + 100, p->rcv_nxt, bytes, 100, 0);
  CHECK_EQ("byte differs from the committed stream", feed(f, length, 0), 1);
  check_text("byte differs from the committed stream", "committed stream");
  p->high = base + 200;
  take(&g);

  /* bytes beyond NXT, as of an aborted message */
  length = engine_frame(p, f, ACK | PSH, p->high, p->rcv_nxt, stream_at(1, p->high), 40, 0);
  CHECK_EQ("bytes beyond NXT", feed(f, length, 0), 1);
  check_text("bytes beyond NXT", "aborted or rejected");
  p->high += 40;
  take(&g);

  /* a gap in the sequence numbers */
  commit(1, 600);
  length = engine_frame(p, f, ACK | PSH, p->high + 10, p->rcv_nxt, stream_at(1, p->high + 10), 20, 0);
  CHECK_EQ("sequence gap", feed(f, length, 0), 1);
  check_text("sequence gap", "not contiguous");
  take(&g);

  /* too long a segment */
  length = engine_frame(p, f, ACK | PSH, base + 240, p->rcv_nxt, stream_at(1, base + 240), 513, 0);
  CHECK_EQ("segment over 512 bytes", feed(f, length, 0), 1);
  check_text("segment over 512 bytes", "payload length");
  take(&g);

  /* a FIN with committed bytes after it */
  p->high = base + 240 + 513;
  length = engine_frame(p, f, FIN | ACK, p->high, p->rcv_nxt, NULL, 0, 0);
  CHECK_EQ("FIN before committed bytes", feed(f, length, 0), 1);
  check_text("FIN before committed bytes", "no committed byte");

  /* a FIN behind the end of the bytes sent */
  length = engine_frame(p, f, FIN | ACK, p->high - 1, p->rcv_nxt, NULL, 0, 0);
  CHECK_EQ("FIN inside the stream", feed(f, length, 0), 2);
  check_text("FIN inside the stream: seq", "FIN seq");
  check_text("FIN inside the stream: byte after it", "no committed byte");

  /* the venue's RST */
  drain();
  venue_rst(1);
  CHECK_EQ("RST: venue listens again", venue_state(1), VENUE_LISTEN);
  CHECK_EQ("RST: frame present", take(&g), 1);
  CHECK_EQ("RST: flags", g.flags, RST | ACK);
  CHECK_EQ("RST: seq", g.seq, p->venue_iss + 1);
  CHECK_EQ("RST: ack after the FIN", g.ack, committed[1].iss + 1 + 240 + 513 + 1);
}

static void test_venue_data(void) {
  got_t g;
  peer_t *p = &peers[0];
  uint32_t start = p->venue_iss + 1;
  int lengths[3];

  for (int i = 0; i < 2500; i++) venue_app_send(0, (i * 13 + 5) & 0xFF);
  for (int i = 0; i < 3; i++) {
    int present = take(&g);
    CHECK_EQ("venue data present", present, 1);
    lengths[i] = g.payload_length;
    CHECK_EQ("venue data flags", g.flags, ACK | PSH);
    CHECK_EQ("venue data seq", g.seq, start + 1000 * (uint32_t)i);
    CHECK_EQ("venue data ack", g.ack, p->high);
    CHECK_EQ("venue data checksums", g.ip_ok && g.tcp_ok, 1);
    int same = 1;
    for (int j = 0; j < g.payload_length; j++) same &= g.payload[j] == (((1000 * i + j) * 13 + 5) & 0xFF);
    CHECK_EQ("venue data bytes", same, 1);
  }
  CHECK_EQ("segment of the engine's MSS", lengths[0], 1000);
  CHECK_EQ("last segment", lengths[2], 500);
  expect_none("nothing more to send");

  p->rcv_nxt = start + 2000;
  CHECK_EQ("engine ACK of two segments", send_ack(p), 0);
  cycle += 20000;
  CHECK_EQ("retransmission after the timer", take(&g), 1);
  CHECK_EQ("retransmission seq", g.seq, start + 2000);
  CHECK_EQ("retransmission length", g.payload_length, 500);
  expect_none("one retransmission");
  p->rcv_nxt = start + 2500;
  CHECK_EQ("engine ACK of everything", send_ack(p), 0);
  cycle += 30000;
  expect_none("no retransmission after the ACK");
}

static void test_segment_controls(void) {
  got_t g;
  peer_t *p = peer_setup(6, 0x0000FFF0u, 8192, 0);
  uint32_t base = p->iss + 1;
  uint32_t start = p->venue_iss + 1;
  int errors = venue_errors();

  establish(p);

  /* small segments back to back, each acknowledged as the engine takes it */
  venue_segment(6, 10);
  for (int i = 0; i < 25; i++) venue_app_send(6, i);
  for (int i = 0; i < 3; i++) {
    CHECK_EQ("small segment present", take(&g), 1);
    CHECK_EQ("small segment seq", g.seq, start + 10 * (uint32_t)i);
    CHECK_EQ("small segment length", g.payload_length, i < 2 ? 10 : 5);
    p->rcv_nxt = g.seq + (uint32_t)g.payload_length;
    CHECK_EQ("ACK of a small segment", send_ack(p), 0);
  }
  expect_none("small segments: nothing more");
  venue_segment(6, 0);

  /* an overlapping pair: the first half, then the whole segment */
  venue_overlap(6, 1);
  for (int i = 0; i < 40; i++) venue_app_send(6, i);
  CHECK_EQ("overlap head present", take(&g), 1);
  CHECK_EQ("overlap head seq", g.seq, start + 25);
  CHECK_EQ("overlap head length", g.payload_length, 20);
  p->rcv_nxt = start + 45;
  CHECK_EQ("ACK of the overlap head", send_ack(p), 0);
  CHECK_EQ("overlapping segment present", take(&g), 1);
  CHECK_EQ("overlapping segment seq", g.seq, start + 25);
  CHECK_EQ("overlapping segment length", g.payload_length, 40);
  p->rcv_nxt = start + 65;
  CHECK_EQ("ACK of the overlapping segment", send_ack(p), 0);
  expect_none("overlap: nothing more");

  /* an ACK beyond what the venue gave is still reported */
  p->rcv_nxt = start + 66;
  CHECK_EQ("ACK beyond the venue's bytes", send_ack(p), 1);
  check_text("ACK beyond the venue's bytes", "venue bytes given");
  expect_ack("ACK beyond the venue's bytes answered", base, 8192);
  p->rcv_nxt = start + 65;

  /* a segment lost on its way, after its checks */
  commit(6, 100);
  int dropped = venue_stat(6, VENUE_STAT_DROPPED_IN);
  venue_lose(6, base);
  CHECK_EQ("lost segment checked", send_data(p, base, 50), 0);
  CHECK_EQ("lost segment counted", venue_stat(6, VENUE_STAT_DROPPED_IN), dropped + 1);
  expect_none("lost segment not answered");
  CHECK_EQ("segment after the lost one", send_data(p, base + 50, 50), 0);
  expect_ack("duplicate ACK at the lost segment", base, 8192);
  CHECK_EQ("resend of the lost segment", send_data(p, base, 50), 0);
  expect_ack("ACK once the hole fills", base + 50, 8192);
  CHECK_EQ("second copy of the later segment", send_data(p, base + 50, 50), 0);
  expect_ack("ACK of everything", base + 100, 8192);
  expect_stream("stream after the loss", 6, 100);
  CHECK_EQ("segment controls: venue errors", venue_errors(), errors + 1);
}

static void test_window(void) {
  peer_t *p = peer_setup(2, 0x7FFFFFF0u, 100, 0);
  uint32_t base = p->iss + 1;

  establish(p);
  commit(2, 1000);
  CHECK_EQ("window: fill it", send_data(p, base, 100), 0);
  expect_ack("window: ACK", base + 100, 100);
  venue_set_window(2, 0);
  expect_ack("window update to zero", base + 100, 0);

  CHECK_EQ("window: data sent before the update", send_data(p, base + 100, 100), 0);
  expect_ack("window: closed window refuses data", base + 100, 0);
  expect_stream("window: nothing taken", 2, 100);
  CHECK_EQ("window: one-byte probe", send_data(p, base + 200, 1), 0);
  expect_ack("window: probe answered", base + 100, 0);
  CHECK_EQ("window: data past the window", send_data(p, base + 201, 2), 1);
  check_text("window: data past the window", "venue window");
  expect_ack("window: answered", base + 100, 0);

  venue_set_window(2, 300);
  expect_ack("window reopened", base + 100, 300);
  CHECK_EQ("window: resend", send_data(p, base + 100, 103), 0);
  expect_ack("window: resend taken", base + 203, 300);
  expect_stream("window: stream", 2, 203);
}

static void test_close(void) {
  got_t g;
  peer_t *p = &peers[0];

  CHECK_EQ("engine FIN", send_fin(p), 0);
  CHECK_EQ("close wait", venue_state(0), VENUE_CLOSE_WAIT);
  CHECK_EQ("FIN seen", venue_fin_seen(0), 1);
  CHECK_EQ("FIN seq", venue_fin_seq(0), p->high);
  expect_ack("ACK of the FIN", p->high + 1, 8192);

  venue_fin(0);
  CHECK_EQ("venue FIN present", take(&g), 1);
  CHECK_EQ("venue FIN flags", g.flags, FIN | ACK);
  CHECK_EQ("venue FIN seq", g.seq, p->venue_iss + 1 + 2500);
  CHECK_EQ("last ack", venue_state(0), VENUE_LAST_ACK);
  p->rcv_nxt = g.seq + 1;
  CHECK_EQ("engine ACK of the FIN", send_ack(p), 0);
  CHECK_EQ("listen after the close", venue_state(0), VENUE_LISTEN);
  expect_stream("final stream", 0, 750);

  /* venue closes first */
  peer_t *q = peer_setup(3, 0x55555555u, 8192, 0);
  establish(q);
  venue_fin(3);
  CHECK_EQ("venue FIN first", take(&g), 1);
  CHECK_EQ("fin wait 1", venue_state(3), VENUE_FIN_WAIT_1);
  q->rcv_nxt = g.seq + 1;
  CHECK_EQ("engine ACK of the venue FIN", send_ack(q), 0);
  CHECK_EQ("fin wait 2", venue_state(3), VENUE_FIN_WAIT_2);
  CHECK_EQ("engine FIN after", send_fin(q), 0);
  CHECK_EQ("time wait", venue_state(3), VENUE_TIME_WAIT);
  expect_ack("ACK of the engine FIN", q->high + 1, 8192);
  cycle += 25000;
  venue_poll(cycle);
  CHECK_EQ("listen after time wait", venue_state(3), VENUE_LISTEN);

  /* the engine's RST */
  q = peer_setup(3, 0x66666666u, 8192, 0);
  establish(q);
  uint8_t f[2048];
  int length = engine_frame(q, f, RST | ACK, q->high, q->rcv_nxt, NULL, 0, 0);
  CHECK_EQ("engine RST", feed(f, length, 0), 0);
  CHECK_EQ("listen after the engine RST", venue_state(3), VENUE_LISTEN);
}

static void test_refuse(void) {
  got_t g;
  peer_t *p = peer_setup(4, 0x01020304u, 8192, 0);
  uint8_t f[2048];
  int length;

  venue_refuse(4, 1, 0);
  CHECK_EQ("refused SYN", send_syn(p), 0);
  CHECK_EQ("refusal present", take(&g), 1);
  CHECK_EQ("refusal flags", g.flags, RST | ACK);
  CHECK_EQ("refusal ack", g.ack, p->iss + 1);
  CHECK_EQ("refused: still listening", venue_state(4), VENUE_LISTEN);

  venue_refuse(4, 0, 1);
  CHECK_EQ("SYN again", send_syn(p), 0);
  CHECK_EQ("bad SYN-ACK present", take(&g), 1);
  CHECK_EQ("bad SYN-ACK flags", g.flags, SYN | ACK);
  CHECK_EQ("bad SYN-ACK ack", g.ack, p->iss + 2);
  length = engine_frame(p, f, RST, p->iss + 2, 0, NULL, 0, 0);
  CHECK_EQ("RST at the refused ack", feed(f, length, 0), 0);
  length = engine_frame(p, f, RST, p->iss + 5, 0, NULL, 0, 0);
  CHECK_EQ("RST at a wrong seq", feed(f, length, 0), 1);
  check_text("RST at a wrong seq", "RST seq");

  venue_refuse(4, 0, 0);
  length = engine_frame(p, f, ACK, p->iss, 0, NULL, 0, 0);
  f[14 + 20 + 12] = 0x50;
  f[14 + 20 + 13] = SYN;
  reseal(f);
  CHECK_EQ("SYN without the MSS option", feed(f, length, 0), 1);
  check_text("SYN without the MSS option", "SYN data offset");
  drain();

  CHECK_EQ("SYN accepted at last", send_syn(p), 0);
  CHECK_EQ("good SYN-ACK present", take(&g), 1);
  CHECK_EQ("good SYN-ACK ack", g.ack, p->iss + 1);
  p->rcv_nxt = g.seq + 1;
  CHECK_EQ("established at last", send_ack(p), 0);
  CHECK_EQ("established after the refusals", venue_state(4), VENUE_ESTABLISHED);
}

static void test_mute(void) {
  got_t g;
  peer_t *p = peer_setup(5, 0x0BADF00Du, 8192, 0);
  uint32_t base = p->iss + 1;

  establish(p);
  commit(5, 100);
  venue_mute(5, 1);
  CHECK_EQ("muted: data", send_data(p, base, 100), 0);
  cycle += 50000;
  expect_none("muted: no frame");
  venue_mute(5, 0);
  CHECK_EQ("unmuted: resend", send_data(p, base, 100), 0);
  CHECK_EQ("unmuted: answer", take(&g), 1);
  CHECK_EQ("unmuted: ack", g.ack, base + 100);
}

static void test_tag(void) {
  got_t g;
  peer_t *p = peer_setup(7, 0x3000u, 8192, 1);
  uint8_t f[2048];

  CHECK_EQ("tagged SYN", send_syn(p), 0);
  CHECK_EQ("tagged SYN-ACK present", take(&g), 1);
  CHECK_EQ("tagged SYN-ACK tag", g.tagged, 1);
  CHECK_EQ("tagged SYN-ACK TCI", g.tci, p->tci);
  CHECK_EQ("tagged SYN-ACK length", g.length, 62);
  CHECK_EQ("tagged SYN-ACK checksums", g.ip_ok && g.tcp_ok, 1);

  p->tag = 0;
  int length = engine_frame(p, f, SYN, p->iss, 0, NULL, 0, 0);
  CHECK_EQ("untagged SYN on a tagged connection", feed(f, length, 0), 1);
  check_text("untagged SYN on a tagged connection", "802.1Q");
  p->tag = 1;
}

/* ten data segments under a policy; returns a signature of what the venue answered */
static unsigned long long policy_run(int loss, int dup, int reorder, int corrupt, int seed, int *frames,
                                     int *corrupted, int *dropped, int *reordered) {
  got_t g;
  unsigned long long signature = 1469598103934665603ull;
  uint32_t highest = 0;

  venue_reset();
  peer_t *p = peer_setup(6, 0x44440000u, 65535, 0);
  establish(p);
  commit(6, 1000);
  venue_policy(6, 1, 0, loss, dup, reorder, corrupt, seed);
  *frames = 0;
  *corrupted = 0;
  *reordered = 0;
  for (int i = 0; i <= 10; i++) {
    if (i < 10)
      send_data(p, p->iss + 1 + 100 * (uint32_t)i, 100);
    else
      cycle += 2500;
    while (take(&g)) {
      (*frames)++;
      if (g.error_flag || !g.tcp_ok) (*corrupted)++;
      if (*frames > 1 && seq_lt(g.ack, highest)) (*reordered)++;
      if (*frames == 1 || seq_lt(highest, g.ack)) highest = g.ack;
      signature = (signature ^ (g.ack + 7u * (unsigned)g.error_flag + 13u * (unsigned)g.tcp_ok)) * 1099511628211ull;
    }
  }
  *dropped = venue_stat(6, VENUE_STAT_DROPPED_IN);
  return signature;
}

static void test_policy(void) {
  int frames;
  int corrupted;
  int dropped;
  int reordered;

  policy_run(0, 0, 0, 0, 1, &frames, &corrupted, &dropped, &reordered);
  CHECK_EQ("policy off: one ACK per segment", frames, 10);
  CHECK_EQ("policy off: none corrupted", corrupted, 0);
  CHECK_EQ("policy off: in order", reordered, 0);
  CHECK_EQ("policy off: stream", venue_stream_len(6), 1000);

  /* the second copy of each segment is old and answered at once, and each answer goes twice */
  policy_run(0, 1000, 0, 0, 1, &frames, &corrupted, &dropped, &reordered);
  CHECK_EQ("duplication: two of each", frames, 20);
  CHECK_EQ("duplication: stream", venue_stream_len(6), 1000);

  policy_run(0, 0, 0, 1000, 1, &frames, &corrupted, &dropped, &reordered);
  check(frames > 0, "corruption: frames given", frames, 1);
  CHECK_EQ("corruption: every frame", corrupted, frames);

  policy_run(1000, 0, 0, 0, 1, &frames, &corrupted, &dropped, &reordered);
  CHECK_EQ("loss: no frame", frames, 0);
  CHECK_EQ("loss: every segment dropped", dropped, 10);
  CHECK_EQ("loss: nothing reassembled", venue_stream_len(6), 0);

  policy_run(0, 0, 1000, 0, 1, &frames, &corrupted, &dropped, &reordered);
  check(frames > 0, "reordering: frames given", frames, 1);
  check(reordered > 0, "reordering: an older ack after a newer one", reordered, 1);

  unsigned long long first = policy_run(300, 200, 200, 200, 7, &frames, &corrupted, &dropped, &reordered);
  int frames_first = frames;
  unsigned long long second = policy_run(300, 200, 200, 200, 7, &frames, &corrupted, &dropped, &reordered);
  CHECK_EQ("policy deterministic per seed", first == second && frames == frames_first, 1);
  unsigned long long other = policy_run(300, 200, 200, 200, 8, &frames, &corrupted, &dropped, &reordered);
  CHECK_EQ("another seed differs", other != first, 1);
}

int main(void) {
  venue_reset();
  test_handshake();
  test_data();
  test_fast_retransmit();
  test_frame_faults();
  test_content_faults();
  test_venue_data();
  test_window();
  test_close();
  test_refuse();
  test_mute();
  test_tag();
  test_segment_controls();
  CHECK_EQ("frames counted on connection 0", venue_stat(0, VENUE_STAT_FRAMES_IN) > 20, 1);
  CHECK_EQ("frames given counted", venue_stat(-1, VENUE_STAT_FRAMES_OUT) > 20, 1);
  test_policy();

  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}

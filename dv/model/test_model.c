#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "../../sw/btw_regs.h"
#include "btw_model.h"

static int passed;
static int failed;
static long long now;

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

static uint64_t rng_state = 0x2545F4914F6CDD1Dull;

static uint64_t rnd(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static void cmd(int op, const uint32_t *args, int count) {
  for (int i = 0; i < count; i++) btw_model_reg_write((int)BTW_CMD_ARG(i), (int)args[i]);
  btw_model_reg_write(BTW_CMD_OP, op);
}

static int cmd_result(void) {
  int value;
  btw_model_reg_read(BTW_CMD_RESULT, &value);
  return value;
}

static int counter(int index) {
  int value;
  btw_model_reg_read((int)BTW_COUNTER(index), &value);
  return value;
}

static void lot_write(int und, uint32_t lot, uint32_t mode, uint32_t band, uint32_t order_cap, uint32_t pos_cap) {
  uint64_t recip = lot ? (1ull << 32) / lot : 0;
  uint32_t args[8] = {(uint32_t)und,      lot | (mode << 16), (uint32_t)recip, (uint32_t)(recip >> 32),
                      band,               order_cap,          pos_cap,         0x1000u + (uint32_t)und};
  cmd(BTW_OP_LOT_WRITE, args, 8);
}

static void pos_write(int und, int64_t r, int64_t n) {
  uint32_t args[5] = {(uint32_t)und, (uint32_t)r, (uint32_t)((uint64_t)r >> 32), (uint32_t)n,
                      (uint32_t)((uint64_t)n >> 32) & 0xFFFF};
  cmd(BTW_OP_POS_WRITE, args, 5);
}

/* decision by repeated subtraction */
static int reference_decision(int64_t r, int64_t n, uint32_t lot, uint32_t mode, uint32_t band, uint32_t order_cap,
                              uint32_t pos_cap, int *sell, long long *qty) {
  __int128 a = r < 0 ? -(__int128)r : r;
  int is_sell = r > 0;
  long long sigma = is_sell ? 1 : -1;
  *sell = 0;
  *qty = 0;
  if (lot == 0 || a < (__int128)band * 65536) return 0;

  __int128 one_lot = (__int128)lot << 16;
  __int128 ceiling = (__int128)lot * 65536 * 65536;
  if (a >= ceiling) a = ceiling;
  long long q = 0;
  __int128 rest = a;
  while (rest >= one_lot) {
    rest -= one_lot;
    q++;
  }
  if (mode == 1 && 2 * rest >= one_lot) q++;
  if (mode == 2 && rest > 0) q++;

  __int128 headroom = (__int128)pos_cap - sigma * n;
  long long k_cap = 0;
  if (headroom > 0) {
    __int128 h = headroom < (__int128)lot * 65536 ? headroom : (__int128)lot * 65536;
    while (h >= lot) {
      h -= lot;
      k_cap++;
    }
  }
  long long k = q;
  if (order_cap < k) k = order_cap;
  if (k_cap < k) k = k_cap;
  if (k <= 0) return 0;
  *sell = is_sell;
  *qty = k * lot;
  return 1;
}

static void compare_decision(const char *name, int und, int64_t r, int64_t n, uint32_t lot, uint32_t mode,
                             uint32_t band, uint32_t order_cap, uint32_t pos_cap) {
  int sell, lots, ref_sell;
  long long qty, ref_qty;
  lot_write(und, lot, mode, band, order_cap, pos_cap);
  pos_write(und, r, n);
  int order = btw_model_decide_now(und, &sell, &lots, &qty);
  int ref = reference_decision(r, n, lot, mode, band, order_cap, pos_cap, &ref_sell, &ref_qty);
  int ok = order == ref && (!ref || (sell == ref_sell && qty == ref_qty && (long long)lots * lot == qty));
  if (!ok)
    printf("  %s: r=%lld n=%lld lot=%u mode=%u band=%u ocap=%u pcap=%u model %d/%d/%lld reference %d/%d/%lld\n",
           name, (long long)r, (long long)n, lot, mode, band, order_cap, pos_cap, order, sell, qty, ref, ref_sell,
           ref_qty);
  check(ok, name, order, ref);
}

static void test_rounding(void) {
  btw_model_reset(1, 1);

  /* hand-worked cases: lot 100, band 60 */
  int sell, lots;
  long long qty;
  lot_write(1, 100, BTW_ROUND_NEAREST, 60, 1000, 1000000);
  CHECK_EQ("lot write accepted", cmd_result(), 0);
  pos_write(1, 150ll << 16, 0);
  CHECK_EQ("nearest 1.5 lots is an order", btw_model_decide_now(1, &sell, &lots, &qty), 1);
  CHECK_EQ("nearest 1.5 lots rounds to 2", lots, 2);
  CHECK_EQ("long residual sells", sell, 1);
  pos_write(1, (150ll << 16) - 1, 0);
  btw_model_decide_now(1, &sell, &lots, &qty);
  CHECK_EQ("just under 1.5 lots rounds to 1", lots, 1);
  pos_write(1, -(60ll << 16), 0);
  CHECK_EQ("residual at the band is hedged", btw_model_decide_now(1, &sell, &lots, &qty), 1);
  CHECK_EQ("short residual buys", sell, 0);
  CHECK_EQ("short residual buys one lot", qty, 100);
  pos_write(1, -(60ll << 16) + 1, 0);
  CHECK_EQ("residual just under the band is not hedged", btw_model_decide_now(1, &sell, &lots, &qty), 0);

  lot_write(2, 100, BTW_ROUND_ZERO, 0, 3, 1000000);
  pos_write(2, 999ll << 16, 0);
  btw_model_decide_now(2, &sell, &lots, &qty);
  CHECK_EQ("order cap limits lots", lots, 3);
  lot_write(2, 100, BTW_ROUND_ZERO, 0, 50, 250);
  pos_write(2, 999ll << 16, 100);
  btw_model_decide_now(2, &sell, &lots, &qty);
  CHECK_EQ("position cap limits lots", lots, 1);
  pos_write(2, 999ll << 16, 200);
  CHECK_EQ("position cap reached", btw_model_decide_now(2, &sell, &lots, &qty), 0);
  pos_write(2, -(999ll << 16), 200);
  btw_model_decide_now(2, &sell, &lots, &qty);
  CHECK_EQ("buy headroom counts the net hedge", lots, 4);

  /* lot write checks */
  lot_write(3, 0, 0, 0, 1, 1);
  CHECK_EQ("lot zero rejected", cmd_result(), 1);
  CHECK_EQ("lot zero event", btw_model_evt_match((int)((BTW_EVT_LOT_REJECTED << 24) | (1u << 20) | 3u), 0, 0, 0), 1);
  uint32_t bad_recip[8] = {3, 7, 0x24924924u + 1, 0, 10, 1, 1, 0};
  cmd(BTW_OP_LOT_WRITE, bad_recip, 8);
  CHECK_EQ("recip one too high rejected", cmd_result(), 1);
  bad_recip[2] = 0x24924924u - 1;
  cmd(BTW_OP_LOT_WRITE, bad_recip, 8);
  CHECK_EQ("recip one too low rejected", cmd_result(), 1);
  bad_recip[2] = 0x24924924u;
  cmd(BTW_OP_LOT_WRITE, bad_recip, 8);
  CHECK_EQ("exact recip accepted", cmd_result(), 0);
  lot_write(3, 1, 0, 0, 1, 1);
  CHECK_EQ("lot one with recip 2^32 accepted", cmd_result(), 0);
  lot_write(3, 100, BTW_ROUND_NEAREST, 50, 1, 1);
  CHECK_EQ("nearest band at half a lot rejected", cmd_result(), 1);
  lot_write(3, 100, BTW_ROUND_NEAREST, 51, 1, 1);
  CHECK_EQ("nearest band above half a lot accepted", cmd_result(), 0);
  lot_write(3, 100, BTW_ROUND_AWAY, 99, 1, 1);
  CHECK_EQ("away band under a lot rejected", cmd_result(), 1);
  lot_write(3, 100, 3, 500, 1, 1);
  CHECK_EQ("mode 3 rejected", cmd_result(), 1);
  CHECK_EQ("lot rejections raised events", btw_model_evt_pending(), 5);

  /* random cases against repeated subtraction */
  for (int i = 0; i < 3000; i++) {
    uint32_t lot = (uint32_t)(rnd() % 4 == 0 ? 1 + rnd() % 65535 : 1 + rnd() % 200);
    uint32_t mode = (uint32_t)(rnd() % 3);
    uint32_t band = mode == 1 ? lot / 2 + 1 + (uint32_t)(rnd() % (lot + 1)) : (uint32_t)(lot + rnd() % (2 * lot + 1));
    if (mode == 0 && rnd() % 2) band = (uint32_t)(rnd() % (lot + 1));
    uint32_t order_cap = (uint32_t)(rnd() % 8 == 0 ? rnd() % 65536 : rnd() % 40);
    uint32_t pos_cap = (uint32_t)(rnd() % 4 == 0 ? rnd() : rnd() % (50ull * lot + 1));
    int64_t lots_in = (int64_t)(rnd() % 60);
    int64_t r = (int64_t)((lots_in * lot) << 16) + (int64_t)(rnd() % ((uint64_t)lot << 16));
    if (rnd() % 10 == 0) r = (int64_t)(rnd() >> (rnd() % 64));
    if (rnd() % 2) r = -r;
    int64_t n = (int64_t)(rnd() % (20ull * lot + 1)) - (int64_t)(10ll * lot);
    compare_decision("random decision", (int)(rnd() % 1024), r, n, lot, mode, band, order_cap, pos_cap);
  }

  /* exact band and half-lot boundaries in every mode */
  for (uint32_t mode = 0; mode < 3; mode++)
    for (uint32_t lot = 1; lot < 300; lot += 37) {
      uint32_t band = mode == 1 ? lot / 2 + 1 : lot;
      for (int64_t delta = -2; delta <= 2; delta++) {
        compare_decision("band boundary", 5, ((int64_t)band << 16) + delta, 0, lot, mode, band, 100, 1u << 30);
        compare_decision("half lot boundary", 6, ((int64_t)lot << 16) * 3 / 2 + delta, 0, lot, mode, band, 100,
                         1u << 30);
      }
    }
}

/* frames */
static uint32_t sum16(const uint8_t *b, int len, uint32_t sum) {
  for (int i = 0; i + 1 < len; i += 2) sum += (uint32_t)(b[i] << 8 | b[i + 1]);
  if (len & 1) sum += (uint32_t)b[len - 1] << 8;
  while (sum > 0xFFFF) sum = (sum >> 16) + (sum & 0xFFFF);
  return sum;
}

typedef struct {
  uint32_t opt;
  uint32_t side;
  uint32_t qty;
} rec_t;

static int build(uint8_t *f, uint32_t ip, uint32_t port, uint32_t session, uint64_t seq, const rec_t *recs, int count) {
  int udp_len = 24 + 32 * count;
  int len = 14 + 20 + udp_len;
  memset(f, 0, (size_t)len);
  f[12] = 0x08;
  uint8_t *h = f + 14;
  h[0] = 0x45;
  h[2] = (uint8_t)((20 + udp_len) >> 8);
  h[3] = (uint8_t)(20 + udp_len);
  h[8] = 64;
  h[9] = 17;
  h[12] = 10;
  h[15] = 2;
  for (int i = 0; i < 4; i++) h[16 + i] = (uint8_t)(ip >> (24 - 8 * i));
  uint32_t c = ~sum16(h, 20, 0) & 0xFFFF;
  h[10] = (uint8_t)(c >> 8);
  h[11] = (uint8_t)c;
  uint8_t *u = h + 20;
  u[0] = 0x30;
  u[2] = (uint8_t)(port >> 8);
  u[3] = (uint8_t)port;
  u[4] = (uint8_t)(udp_len >> 8);
  u[5] = (uint8_t)udp_len;
  uint8_t *p = u + 8;
  for (int i = 0; i < 4; i++) p[i] = (uint8_t)(session >> (24 - 8 * i));
  for (int i = 0; i < 8; i++) p[4 + i] = (uint8_t)(seq >> (56 - 8 * i));
  p[13] = (uint8_t)count;
  for (int r = 0; r < count; r++) {
    uint8_t *q = p + 16 + 32 * r;
    for (int i = 0; i < 4; i++) q[i] = (uint8_t)(recs[r].opt >> (24 - 8 * i));
    q[4] = (uint8_t)recs[r].side;
    for (int i = 0; i < 4; i++) q[8 + i] = (uint8_t)(recs[r].qty >> (24 - 8 * i));
  }
  uint8_t pseudo[12] = {h[12], h[13], h[14], h[15], h[16], h[17], h[18], h[19], 0, 17, u[4], u[5]};
  uint32_t s = sum16(pseudo, 12, 0);
  s = sum16(u, udp_len, s);
  c = ~s & 0xFFFF;
  if (c == 0) c = 0xFFFF;
  u[6] = (uint8_t)(c >> 8);
  u[7] = (uint8_t)c;
  return len;
}

/* hands a frame to the model and returns its handle; tokens are merged by the caller */
static int load(int line, const uint8_t *f, int len, int mac_error) {
  for (int i = 0; i < len; i++) btw_model_rx_byte(i, f[i]);
  return btw_model_rx_frame(line, len, mac_error, 0);
}

static void merge_all(int handle) {
  int tokens = btw_model_rx_tokens(handle);
  for (int t = 0; t < tokens; t++) btw_model_merge(handle, t, now += 4);
}

static int send(int line, uint64_t seq, const rec_t *recs, int count, int mac_error) {
  uint8_t f[400];
  int len = build(f, line ? 0x0A000102u : 0x0A000101u, 30001, 0x5E550001u, seq, recs, count);
  int handle = load(line, f, len, mac_error);
  merge_all(handle);
  return handle;
}

static int event_of(uint32_t type, uint32_t low, uint64_t number, uint32_t w3) {
  return btw_model_evt_match((int)((type << 24) | low), (int)(uint32_t)number, (int)(uint32_t)(number >> 32),
                             (int)w3);
}

static void setup_feed(void) {
  btw_model_reset(1, 1);
  btw_model_reg_write((int)BTW_LINE_IP(0, 0), 0x0A000101);
  btw_model_reg_write((int)BTW_LINE_PORT(0, 0), 30001);
  btw_model_reg_write((int)BTW_LINE_IP(1, 0), 0x0A000102);
  btw_model_reg_write((int)BTW_LINE_PORT(1, 0), 30001);
  btw_model_reg_write((int)BTW_SESSION_ID(0), 0x5E550001);
  uint32_t opt[3] = {7, BTW_OPT_VALID | 3u, 0x00018000u};
  cmd(BTW_OP_OPT_WRITE, opt, 3);
  uint32_t ses[3] = {0, 100, 0};
  cmd(BTW_OP_SESSION_ENABLE, ses, 3);
}

static void test_parse(void) {
  uint8_t f[400];
  rec_t rec = {7, 0, 10};
  setup_feed();

  int len = build(f, 0x0A000101u, 30001, 0x5E550001u, 100, &rec, 1);
  int h = load(0, f, len, 0);
  CHECK_EQ("good frame", btw_model_rx_outcome(h), BTW_RX_OK);
  CHECK_EQ("good frame tokens", btw_model_rx_tokens(h), 2);
  CHECK_EQ("first record completes at byte 69", btw_model_rx_token_byte(h, 0), 69);
  CHECK_EQ("verdict at the last byte", btw_model_rx_token_byte(h, 1), len - 1);
  h = load(0, f, len, 1);
  CHECK_EQ("mac error", btw_model_rx_outcome(h), BTW_RX_MAC_ERR);
  f[len - 1] ^= 1;
  h = load(0, f, len, 0);
  CHECK_EQ("udp checksum", btw_model_rx_outcome(h), BTW_RX_UDP_CSUM);
  f[40] = f[41] = 0;
  h = load(0, f, len, 0);
  CHECK_EQ("zero udp checksum is not checked", btw_model_rx_outcome(h), BTW_RX_OK);
  h = load(0, f, len + 3, 0);
  CHECK_EQ("long frame", btw_model_rx_outcome(h), BTW_RX_LEN);
  h = load(0, f, 80, 0);
  CHECK_EQ("short frame after the first record", btw_model_rx_outcome(h), BTW_RX_LEN);
  h = load(0, f, 69, 0);
  CHECK_EQ("short frame before the first record", btw_model_rx_outcome(h), BTW_RX_DROP_SHORT);
  CHECK_EQ("short frame has no token", btw_model_rx_tokens(h), 0);
  h = load(0, f, 72, 0);
  CHECK_EQ("first record completes in the last beat", btw_model_rx_outcome(h), BTW_RX_DROP_SHORT);
  CHECK_EQ("record in the last beat has no token", btw_model_rx_tokens(h), 0);
  h = load(0, f, 73, 0);
  CHECK_EQ("record one beat ahead of the last", btw_model_rx_outcome(h), BTW_RX_LEN);
  CHECK_EQ("record one beat ahead of the last is issued", btw_model_rx_tokens(h), 2);

  len = build(f, 0x0A000101u, 30001, 0x5E550001u, 100, &rec, 1);
  f[12] = 0x86;
  h = load(0, f, len, 0);
  CHECK_EQ("ethertype", btw_model_rx_outcome(h), BTW_RX_DROP_ETH);
  len = build(f, 0x0A000101u, 30001, 0x5E550001u, 100, &rec, 1);
  f[20] = 0x20;
  h = load(0, f, len, 1);
  CHECK_EQ("fragment before the mac error", btw_model_rx_outcome(h), BTW_RX_DROP_IP_HDR);
  len = build(f, 0x0A000101u, 30001, 0x5E550001u, 100, &rec, 1);
  f[24] ^= 0x10;
  h = load(0, f, len, 0);
  CHECK_EQ("ip checksum", btw_model_rx_outcome(h), BTW_RX_DROP_IP_CSUM);
  len = build(f, 0x0A000101u, 30002, 0x5E550001u, 100, &rec, 1);
  h = load(0, f, len, 0);
  CHECK_EQ("no slot matches", btw_model_rx_outcome(h), BTW_RX_DROP_NO_MATCH);
  len = build(f, 0x0A000101u, 30001, 0x5E550002u, 100, &rec, 1);
  h = load(0, f, len, 0);
  CHECK_EQ("session id", btw_model_rx_outcome(h), BTW_RX_DROP_FEED_HDR);

  CHECK_EQ("frames counted", counter(BTW_CNT_RX_FRAMES), 7);
  CHECK_EQ("records counted", counter(BTW_CNT_RX_RECORDS), 7);
  CHECK_EQ("short counted", counter(BTW_CNT_RX_DROP_SHORT), 2);
  CHECK_EQ("length counted", counter(BTW_CNT_RX_VRD_LEN), 3);
}

static void test_window(void) {
  rec_t rec = {7, 0, 10};
  rec_t pair[2] = {{7, 0, 10}, {7, 1, 4}};
  int64_t unit = 10ll * 0x18000;
  setup_feed();

  /* single copy, then its duplicate on the other line */
  send(0, 100, &rec, 1, 0);
  CHECK_EQ("commit point advances", btw_model_session_next(0), 101);
  CHECK_EQ("fill applied once", btw_model_pos_field(3, BTW_POS_F_R), unit);
  send(1, 100, &rec, 1, 0);
  CHECK_EQ("late copy is a duplicate", counter(BTW_CNT_WIN_DUPLICATE), 1);
  CHECK_EQ("duplicate applies nothing", btw_model_pos_field(3, BTW_POS_F_R), unit);

  /* copy parked behind line A's open frame, replayed when that frame fails */
  uint8_t fa[400], fb[400];
  int la = build(fa, 0x0A000101u, 30001, 0x5E550001u, 101, &rec, 1);
  int lb = build(fb, 0x0A000102u, 30001, 0x5E550001u, 101, &rec, 1);
  int ha = load(0, fa, la, 1);
  int hb = load(1, fb, lb, 0);
  btw_model_merge(ha, 0, now += 4);
  btw_model_merge(hb, 0, now += 4);
  CHECK_EQ("copy parked", counter(BTW_CNT_WIN_PARKED), 1);
  btw_model_merge(ha, 1, now += 4);
  CHECK_EQ("parked copy replayed", counter(BTW_CNT_WIN_REPLAYED), 1);
  CHECK_EQ("failed fill undone", counter(BTW_CNT_PIPE_UNDONE), 1);
  CHECK_EQ("replay pending on line B", btw_model_session_next(0), 101);
  btw_model_merge(hb, 1, now += 4);
  CHECK_EQ("replay committed", btw_model_session_next(0), 102);
  CHECK_EQ("number applied once", btw_model_pos_field(3, BTW_POS_F_R), 2 * unit);

  /* parked copy whose own frame passed first becomes committed on replay */
  la = build(fa, 0x0A000101u, 30001, 0x5E550001u, 102, &rec, 1);
  lb = build(fb, 0x0A000102u, 30001, 0x5E550001u, 102, &rec, 1);
  ha = load(0, fa, la, 1);
  hb = load(1, fb, lb, 0);
  btw_model_merge(ha, 0, now += 4);
  btw_model_merge(hb, 0, now += 4);
  btw_model_merge(hb, 1, now += 4);
  CHECK_EQ("parked copy waits for line A", btw_model_session_next(0), 102);
  btw_model_merge(ha, 1, now += 4);
  CHECK_EQ("replay committed at once", btw_model_session_next(0), 103);
  CHECK_EQ("replay applied", btw_model_pos_field(3, BTW_POS_F_R), 3 * unit);

  /* hole, gap and its repair by the other line */
  send(0, 104, pair, 2, 0);
  CHECK_EQ("gap state", btw_model_session_state(0), 2);
  CHECK_EQ("gap inhibits", btw_model_gap_inhibit(), 1);
  CHECK_EQ("gap open event", event_of(BTW_EVT_GAP_OPEN, 0, 103, 0), 1);
  send(1, 103, &rec, 1, 0);
  CHECK_EQ("gap closed", btw_model_session_state(0), 1);
  CHECK_EQ("gap closes when the hole is seen", event_of(BTW_EVT_GAP_CLOSE, 0, 103, 0), 1);
  CHECK_EQ("commit point after repair", btw_model_session_next(0), 106);

  /* gap timer declares the hole lost */
  btw_model_reg_write(BTW_GAP_TIMER, 1000);
  send(0, 107, &rec, 1, 0);
  long long opened = now;
  CHECK_EQ("gap open at 106", event_of(BTW_EVT_GAP_OPEN, 0, 106, 0), 1);
  btw_model_tick(opened + 999);
  CHECK_EQ("timer not yet expired", btw_model_session_state(0), 2);
  btw_model_tick(opened + 1000);
  CHECK_EQ("timer expired", btw_model_session_state(0), 1);
  CHECK_EQ("lost event", event_of(BTW_EVT_LOST, 0, 106, 1), 1);
  CHECK_EQ("lost counted", counter(BTW_CNT_WIN_LOST), 1);
  CHECK_EQ("gap close after loss", event_of(BTW_EVT_GAP_CLOSE, 0, 108, 0), 1);
  send(1, 106, &rec, 1, 0);
  CHECK_EQ("late copy of a lost number", counter(BTW_CNT_WIN_DUPLICATE), 2);

  /* a failed frame leaves no gap when nothing above it was committed */
  send(0, 108, &rec, 1, 1);
  CHECK_EQ("failed frame alone leaves the session live", btw_model_session_state(0), 1);
  send(0, 108, &rec, 1, 0);
  CHECK_EQ("retransmission accepted", btw_model_session_next(0), 109);

  /* exactly 512 numbers are covered, the next one is beyond */
  send(0, 109 + 511, &rec, 1, 0);
  CHECK_EQ("last number of the window accepted", counter(BTW_CNT_WIN_ACCEPTED), 10);
  btw_model_reg_write(BTW_GAP_TIMER, 0);
  send(0, 109 + 512, &rec, 1, 1);
  CHECK_EQ("beyond the window in a failed frame is forgotten", btw_model_session_state(0), 2);
  send(0, 109 + 512, &rec, 1, 0);
  CHECK_EQ("beyond the window makes the session stale", btw_model_session_state(0), 3);
  CHECK_EQ("stale event", event_of(BTW_EVT_STALE, 0, 109 + 512, 0), 1);
  CHECK_EQ("stale counted", counter(BTW_CNT_WIN_STALE), 1);
  uint32_t resync[3] = {0, 2000, 0};
  cmd(BTW_OP_SESSION_RESYNC, resync, 3);
  CHECK_EQ("resync makes the session live", btw_model_session_state(0), 1);
  CHECK_EQ("no inhibit after resync", btw_model_gap_inhibit(), 0);

  /* disabled session */
  uint32_t off[1] = {0};
  cmd(BTW_OP_SESSION_DISABLE, off, 1);
  send(0, 2000, &rec, 1, 0);
  CHECK_EQ("disabled session drops records", counter(BTW_CNT_WIN_DISABLED), 1);

  /* record rejections still consume their number */
  cmd(BTW_OP_SESSION_ENABLE, resync, 3);
  rec_t bad[4] = {{16384, 0, 1}, {7, 2, 1}, {7, 0, 0}, {9, 0, 1}};
  send(0, 2000, bad, 4, 0);
  CHECK_EQ("rejected records consume numbers", btw_model_session_next(0), 2004);
  CHECK_EQ("rejections counted", counter(BTW_CNT_PIPE_REJECTED), 4);
  CHECK_EQ("reject option id", event_of(BTW_EVT_RECORD_REJECTED, (1u << 20) | 16384u % 65536u, 2000, 1), 1);
  CHECK_EQ("reject side", event_of(BTW_EVT_RECORD_REJECTED, (2u << 20) | 7u, 2001, (2u << 24) | 1u), 1);
  CHECK_EQ("reject quantity", event_of(BTW_EVT_RECORD_REJECTED, (3u << 20) | 7u, 2002, 0), 1);
  CHECK_EQ("reject invalid option", event_of(BTW_EVT_RECORD_REJECTED, (4u << 20) | 9u, 2003, 1), 1);
}

static void test_positions(void) {
  btw_model_reset(1, 1);
  int sell, lots;
  long long qty;

  lot_write(4, 10, BTW_ROUND_ZERO, 10, 100, 100000);
  pos_write(4, 0x7FFFFFFFFFFF0000ll, 0);
  uint32_t adjust[3] = {4, 0x10000, 0};
  cmd(BTW_OP_ADJUST, adjust, 3);
  CHECK_EQ("residual overflow freezes", btw_model_pos_field(4, BTW_POS_F_FROZEN), 1);
  CHECK_EQ("overflowing op not applied", btw_model_pos_field(4, BTW_POS_F_R), 0x7FFFFFFFFFFF0000ll);
  CHECK_EQ("freeze event", btw_model_evt_match((int)((BTW_EVT_FROZEN << 24) | (3u << 20) | 4u), 0, 0, 0), 1);
  CHECK_EQ("frozen underlying gets no order", btw_model_decide_now(4, &sell, &lots, &qty), 0);
  uint32_t und[1] = {4};
  cmd(BTW_OP_UNFREEZE, und, 1);
  CHECK_EQ("unfrozen underlying orders", btw_model_decide_now(4, &sell, &lots, &qty), 1);

  pos_write(5, 0, (1ll << 47) - 5);
  uint32_t ioc[2] = {5, (uint32_t)-10};
  cmd(BTW_OP_IOC_REMAINDER, ioc, 2);
  CHECK_EQ("net hedge overflow freezes", btw_model_pos_field(5, BTW_POS_F_FROZEN), 1);
  CHECK_EQ("net hedge unchanged", btw_model_pos_field(5, BTW_POS_F_N), (1ll << 47) - 5);

  pos_write(6, 0, 0);
  lot_write(6, 10, BTW_ROUND_ZERO, 10, 100, 100000);
  btw_model_msg_commit(6, -30);
  CHECK_EQ("commit of a buy raises the residual", btw_model_pos_field(6, BTW_POS_F_R), 30ll << 16);
  CHECK_EQ("commit of a buy lowers the net hedge", btw_model_pos_field(6, BTW_POS_F_N), -30);
  CHECK_EQ("commit advances the order id", btw_model_clordid(), 1);
  CHECK_EQ("commit event", btw_model_evt_match((int)((BTW_EVT_MSG_COMMIT << 24) | 6u), 0, -30, 0x1006), 1);
  uint32_t read[1] = {6};
  cmd(BTW_OP_POS_READ, read, 1);
  int value;
  btw_model_reg_read((int)BTW_RESULT(3), &value);
  CHECK_EQ("position read sign extends the net hedge", value, -1);
}

static void test_faults(void) {
  rec_t rec = {7, 0, 10};
  int64_t unit = 10ll * 0x18000;
  setup_feed();
  lot_write(3, 10, BTW_ROUND_ZERO, 10, 100, 100000);

  /* option words: a single flip is corrected once, a double flip rejects */
  btw_model_fault(BTW_MEM_OPT, 7, BTW_OPT_PART_UNITS, 1);
  send(0, 100, &rec, 1, 0);
  CHECK_EQ("corrected option counted", counter(BTW_CNT_ECC_OPT_CORR), 1);
  CHECK_EQ("corrected option applied", btw_model_pos_field(3, BTW_POS_F_R), unit);
  send(0, 101, &rec, 1, 0);
  CHECK_EQ("written back", counter(BTW_CNT_ECC_OPT_CORR), 1);
  btw_model_fault(BTW_MEM_OPT, 7, BTW_OPT_PART_UNITS, 2);
  send(0, 102, &rec, 1, 0);
  CHECK_EQ("units double flip rejects", counter(BTW_CNT_PIPE_REJECTED), 1);
  CHECK_EQ("units double flip counted", counter(BTW_CNT_ECC_OPT_UNCORR), 1);
  CHECK_EQ("units double flip freezes", btw_model_pos_field(3, BTW_POS_F_FROZEN), 1);
  CHECK_EQ("rejected fill not applied", btw_model_pos_field(3, BTW_POS_F_R), 2 * unit);
  CHECK_EQ("reason 5 event", event_of(BTW_EVT_RECORD_REJECTED, (5u << 20) | 7u, 102, 10), 1);
  CHECK_EQ("freeze reason 5", btw_model_evt_match((int)((BTW_EVT_FROZEN << 24) | (5u << 20) | 3u), 0, 0, 0), 1);
  uint32_t opt[3] = {7, BTW_OPT_VALID | 3u, 0x00018000u};
  cmd(BTW_OP_OPT_WRITE, opt, 3);
  btw_model_fault(BTW_MEM_OPT, 7, BTW_OPT_PART_INDEX, 2);
  send(0, 103, &rec, 1, 0);
  CHECK_EQ("index loss sets the status bit", btw_model_inhibit(), 1);
  CHECK_EQ("index loss event", btw_model_evt_match((int)((BTW_EVT_OPT_INDEX_LOST << 24) | 7u), 0, 0, 0), 1);
  CHECK_EQ("reason 6 event", event_of(BTW_EVT_RECORD_REJECTED, (6u << 20) | 7u, 103, 10), 1);

  /* position and lot words are met by the next op */
  btw_model_fault(BTW_MEM_POS, 3, 0, 2);
  uint32_t und[1] = {3};
  cmd(BTW_OP_EVALUATE, und, 1);
  CHECK_EQ("position double flip counted", counter(BTW_CNT_ECC_POS_UNCORR), 1);
  CHECK_EQ("position cleared", btw_model_pos_field(3, BTW_POS_F_R), 0);
  btw_model_fault(BTW_MEM_LOT, 3, 0, 1);
  cmd(BTW_OP_EVALUATE, und, 1);
  cmd(BTW_OP_EVALUATE, und, 1);
  CHECK_EQ("lot single flip counted once", counter(BTW_CNT_ECC_LOT_CORR), 1);
  btw_model_fault(BTW_MEM_LOT, 3, 0, 2);
  cmd(BTW_OP_EVALUATE, und, 1);
  CHECK_EQ("lot double flip clears the entry", btw_model_lot_field(3, BTW_LOT_F_LOT), 0);
  CHECK_EQ("lot freeze", btw_model_evt_match((int)((BTW_EVT_FROZEN << 24) | (2u << 20) | 3u), 0, 0, 0), 1);
}

static void test_dependencies(void) {
  rec_t rec = {7, 0, 10};
  uint8_t f[400];
  setup_feed();
  now = 1000;
  int len = build(f, 0x0A000101u, 30001, 0x5E550001u, 100, &rec, 1);
  int handle = load(0, f, len, 1);
  btw_model_merge(handle, 0, 1000);
  CHECK_EQ("commit ahead of a failing verdict", btw_model_msg_bad_commit(3, 1010), 1);
  btw_model_merge(handle, 1, 1030);
  CHECK_EQ("commit on a failed dependency", btw_model_msg_bad_commit(3, 1010), 1);
  CHECK_EQ("commit started before the fill", btw_model_msg_bad_commit(3, 1003), 0);
  CHECK_EQ("commit started after the verdict", btw_model_msg_bad_commit(3, 1040), 0);
  CHECK_EQ("abort explained", btw_model_msg_abort_cause(3, 1010), 1);
  CHECK_EQ("abort on another underlying", btw_model_msg_abort_cause(4, 1010), 0);
  CHECK_EQ("abort long after the failure", btw_model_msg_abort_cause(3, 5000), 0);

  /* a committed order must be a decision on a position held since the previous message */
  setup_feed();
  lot_write(3, 10, BTW_ROUND_ZERO, 10, 100, 100000);
  now = 10000;
  send(0, 100, &rec, 1, 0);
  CHECK_EQ("order on the fill", btw_model_msg_recent(3, now + 20, 1, 10), 1);
  CHECK_EQ("wrong quantity", btw_model_msg_recent(3, now + 20, 1, 20), 0);
  CHECK_EQ("wrong side", btw_model_msg_recent(3, now + 20, 0, 10), 0);
  CHECK_EQ("order ahead of its fill", btw_model_msg_recent(3, now + 2, 1, 10), 0);
  btw_model_tick(now += 100);
  btw_model_msg_commit(3, 10);
  CHECK_EQ("second hedge of the same fill", btw_model_msg_recent(3, now + 20, 1, 10), 0);
}

/* outcomes where two requests meet */
static void test_meets(void) {
  rec_t rec = {7, 0, 10};
  uint32_t kill[1] = {0};
  uint32_t abort_low = (uint32_t)BTW_EVT_MSG_ABORT << 24 | 3u;

  /* an invalid entry with an uncorrectable units word rejects with reason 4 and freezes nothing */
  setup_feed();
  lot_write(3, 10, BTW_ROUND_ZERO, 10, 100, 100000);
  uint32_t invalid[3] = {7, 3u, 0x00018000u};
  cmd(BTW_OP_OPT_WRITE, invalid, 3);
  btw_model_fault(BTW_MEM_OPT, 7, BTW_OPT_PART_UNITS, 2);
  send(0, 100, &rec, 1, 0);
  CHECK_EQ("invalid entry counts its units error", counter(BTW_CNT_ECC_OPT_UNCORR), 1);
  CHECK_EQ("invalid entry with a units error gives reason 4", event_of(BTW_EVT_RECORD_REJECTED, 4u << 20 | 7u, 100, 10),
           1);
  CHECK_EQ("invalid entry freezes nothing", btw_model_pos_field(3, BTW_POS_F_FROZEN), 0);
  CHECK_EQ("no other event", btw_model_evt_pending(), 0);
  btw_model_fault(BTW_MEM_OPT, 7, BTW_OPT_PART_INDEX, 2);
  send(0, 101, &rec, 1, 0);
  CHECK_EQ("index error gives reason 6 on an invalid entry", event_of(BTW_EVT_RECORD_REJECTED, 6u << 20 | 7u, 101, 10),
           1);
  btw_model_evt_clear();

  /* a timer started while the period is zero waits for a non-zero write */
  setup_feed();
  now = 1000;
  send(0, 101, &rec, 1, 0);
  CHECK_EQ("hole below the mark", btw_model_session_state(0), 2);
  btw_model_tick(now += 5000);
  CHECK_EQ("period zero never expires", btw_model_session_state(0), 2);
  btw_model_reg_write(BTW_GAP_TIMER, 300);
  long long written = now;
  btw_model_tick(written + 299);
  CHECK_EQ("timer started by the write", btw_model_session_state(0), 2);
  btw_model_tick(written + 300);
  CHECK_EQ("timer expires one period after the write", counter(BTW_CNT_WIN_LOST), 1);
  CHECK_EQ("hole declared lost", event_of(BTW_EVT_LOST, 0, 100, 1), 1);

  /* a running timer keeps its count, and zero stops it without a declaration */
  now += 400;
  send(0, 103, &rec, 1, 0);
  long long opened = now;
  btw_model_reg_write(BTW_GAP_TIMER, 5000);
  btw_model_tick(opened + 299);
  CHECK_EQ("running timer not yet expired", counter(BTW_CNT_WIN_LOST), 1);
  btw_model_tick(opened + 300);
  CHECK_EQ("running timer keeps its period", counter(BTW_CNT_WIN_LOST), 2);
  now = opened + 400;
  send(0, 105, &rec, 1, 0);
  btw_model_tick(now += 100);
  btw_model_reg_write(BTW_GAP_TIMER, 0);
  btw_model_tick(now += 20000);
  CHECK_EQ("zero stops the timer", counter(BTW_CNT_WIN_LOST), 2);
  CHECK_EQ("hole stays open", btw_model_session_state(0), 2);
  btw_model_reg_write(BTW_GAP_TIMER, 50);
  written = now;
  btw_model_tick(written + 50);
  CHECK_EQ("restarted timer declares", counter(BTW_CNT_WIN_LOST), 3);
  btw_model_evt_clear();

  /* a kill alone gives reason 2 */
  setup_feed();
  lot_write(3, 10, BTW_ROUND_ZERO, 10, 100, 100000);
  now = 1000;
  send(0, 100, &rec, 1, 0);
  btw_model_tick(now += 20);
  btw_model_msg_start();
  btw_model_tick(now += 20);
  cmd(BTW_OP_KILL, kill, 0);
  btw_model_tick(now += 5);
  btw_model_msg_abort(3, 10, 1);
  CHECK_EQ("kill alone gives reason 2", btw_model_evt_match((int)(abort_low | 2u << 20), 0, 10, 0x1003), 1);

  /* a failed dependency met before the kill keeps reason 1 */
  setup_feed();
  lot_write(3, 10, BTW_ROUND_ZERO, 10, 100, 100000);
  now = 1000;
  uint8_t f[400];
  int len = build(f, 0x0A000101u, 30001, 0x5E550001u, 100, &rec, 1);
  int handle = load(0, f, len, 1);
  btw_model_merge(handle, 0, now);
  btw_model_tick(now += 20);
  btw_model_msg_start();
  btw_model_merge(handle, 1, now += 10);
  btw_model_tick(now += 30);
  cmd(BTW_OP_KILL, kill, 0);
  btw_model_msg_abort(3, 10, 1);
  CHECK_EQ("failure ahead of the kill gives reason 1", btw_model_evt_match((int)(abort_low | 1u << 20), 0, 10, 0x1003),
           1);

  /* a failed verdict next to the kill leaves the reason open */
  setup_feed();
  lot_write(3, 10, BTW_ROUND_ZERO, 10, 100, 100000);
  now = 1000;
  handle = load(0, f, len, 1);
  btw_model_merge(handle, 0, now);
  btw_model_tick(now += 20);
  btw_model_msg_start();
  btw_model_merge(handle, 1, now += 10);
  cmd(BTW_OP_KILL, kill, 0);
  btw_model_msg_abort(3, 10, 1);
  CHECK_EQ("same-cycle meeting accepts reason 1", btw_model_evt_match((int)(abort_low | 1u << 20), 0, 10, 0x1003), 1);
  btw_model_evt_clear();
}

/* option ECC counters count reads, whatever becomes of the record */
static void test_option_reads(void) {
  rec_t rec = {7, 0, 10};
  uint8_t fa[400], fb[400];
  uint32_t read[1] = {7};

  /* parked copy and its replay, all three reads meeting a units double flip */
  setup_feed();
  lot_write(3, 10, BTW_ROUND_ZERO, 10, 100, 100000);
  btw_model_fault(BTW_MEM_OPT, 7, BTW_OPT_PART_UNITS, 2);
  int la = build(fa, 0x0A000101u, 30001, 0x5E550001u, 100, &rec, 1);
  int lb = build(fb, 0x0A000102u, 30001, 0x5E550001u, 100, &rec, 1);
  int ha = load(0, fa, la, 1);
  int hb = load(1, fb, lb, 0);
  btw_model_merge(ha, 0, now += 4);
  CHECK_EQ("accepted record read", counter(BTW_CNT_ECC_OPT_UNCORR), 1);
  btw_model_merge(hb, 0, now += 4);
  CHECK_EQ("copy parked", counter(BTW_CNT_WIN_PARKED), 1);
  CHECK_EQ("parked copy read", counter(BTW_CNT_ECC_OPT_UNCORR), 2);
  CHECK_EQ("parked copy rejects nothing", counter(BTW_CNT_PIPE_REJECTED), 1);
  btw_model_merge(ha, 1, now += 4);
  CHECK_EQ("copy replayed", counter(BTW_CNT_WIN_REPLAYED), 1);
  CHECK_EQ("replay read", counter(BTW_CNT_ECC_OPT_UNCORR), 3);
  CHECK_EQ("replay rejected", counter(BTW_CNT_PIPE_REJECTED), 2);
  btw_model_merge(hb, 1, now += 4);
  CHECK_EQ("no single flip met", counter(BTW_CNT_ECC_OPT_CORR), 0);

  /* a parked copy's read corrects a single flip, so its replay meets none */
  setup_feed();
  ha = load(0, fa, la, 1);
  hb = load(1, fb, lb, 0);
  btw_model_merge(ha, 0, now += 4);
  btw_model_fault(BTW_MEM_OPT, 7, BTW_OPT_PART_INDEX, 1);
  btw_model_merge(hb, 0, now += 4);
  CHECK_EQ("parked copy corrects", counter(BTW_CNT_ECC_OPT_CORR), 1);
  btw_model_merge(ha, 1, now += 4);
  btw_model_merge(hb, 1, now += 4);
  CHECK_EQ("replay of a corrected entry", counter(BTW_CNT_ECC_OPT_CORR), 1);
  CHECK_EQ("replay committed", btw_model_session_next(0), 101);

  /* duplicate on the other line */
  setup_feed();
  lot_write(3, 10, BTW_ROUND_ZERO, 10, 100, 100000);
  send(0, 100, &rec, 1, 0);
  btw_model_fault(BTW_MEM_OPT, 7, BTW_OPT_PART_UNITS, 2);
  send(1, 100, &rec, 1, 0);
  CHECK_EQ("duplicate", counter(BTW_CNT_WIN_DUPLICATE), 1);
  CHECK_EQ("duplicate read", counter(BTW_CNT_ECC_OPT_UNCORR), 1);
  CHECK_EQ("duplicate rejects nothing", counter(BTW_CNT_PIPE_REJECTED), 0);
  CHECK_EQ("duplicate freezes nothing", btw_model_pos_field(3, BTW_POS_F_FROZEN), 0);
  send(1, 100, &rec, 1, 0);
  CHECK_EQ("double flip stays for the next read", counter(BTW_CNT_ECC_OPT_UNCORR), 2);

  /* mixed words add one to each counter, on every read */
  setup_feed();
  lot_write(3, 10, BTW_ROUND_ZERO, 10, 100, 100000);
  btw_model_fault(BTW_MEM_OPT, 7, BTW_OPT_PART_INDEX, 1);
  btw_model_fault(BTW_MEM_OPT, 7, BTW_OPT_PART_UNITS, 2);
  send(0, 100, &rec, 1, 0);
  CHECK_EQ("index single, units double: corrected", counter(BTW_CNT_ECC_OPT_CORR), 1);
  CHECK_EQ("index single, units double: uncorrectable", counter(BTW_CNT_ECC_OPT_UNCORR), 1);
  CHECK_EQ("units double rejects with reason 5", event_of(BTW_EVT_RECORD_REJECTED, 5u << 20 | 7u, 100, 10), 1);
  cmd(BTW_OP_OPT_READ, read, 1);
  CHECK_EQ("host read of a mixed word: corrected", counter(BTW_CNT_ECC_OPT_CORR), 2);
  CHECK_EQ("host read of a mixed word: uncorrectable", counter(BTW_CNT_ECC_OPT_UNCORR), 2);
  btw_model_scrub_pass();
  CHECK_EQ("scrub read of a mixed word: corrected", counter(BTW_CNT_ECC_OPT_CORR), 3);
  CHECK_EQ("scrub read of a mixed word: uncorrectable", counter(BTW_CNT_ECC_OPT_UNCORR), 3);
  btw_model_evt_clear();

  setup_feed();
  btw_model_fault(BTW_MEM_OPT, 7, BTW_OPT_PART_INDEX, 2);
  btw_model_fault(BTW_MEM_OPT, 7, BTW_OPT_PART_UNITS, 1);
  send(0, 100, &rec, 1, 0);
  CHECK_EQ("index double, units single: corrected", counter(BTW_CNT_ECC_OPT_CORR), 1);
  CHECK_EQ("index double, units single: uncorrectable", counter(BTW_CNT_ECC_OPT_UNCORR), 1);
  CHECK_EQ("index double rejects with reason 6", event_of(BTW_EVT_RECORD_REJECTED, 6u << 20 | 7u, 100, 10), 1);
  btw_model_evt_clear();

  /* single flips in both code words count once, and the host read writes them back */
  setup_feed();
  btw_model_fault(BTW_MEM_OPT, 7, BTW_OPT_PART_INDEX, 1);
  btw_model_fault(BTW_MEM_OPT, 7, BTW_OPT_PART_UNITS, 1);
  cmd(BTW_OP_OPT_READ, read, 1);
  CHECK_EQ("two single flips count once", counter(BTW_CNT_ECC_OPT_CORR), 1);
  CHECK_EQ("two single flips are correctable", counter(BTW_CNT_ECC_OPT_UNCORR), 0);
  send(0, 100, &rec, 1, 0);
  CHECK_EQ("host read wrote the word back", counter(BTW_CNT_ECC_OPT_CORR), 1);
}

int main(void) {
  test_rounding();
  test_parse();
  test_window();
  test_positions();
  test_faults();
  test_dependencies();
  test_meets();
  test_option_reads();
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}

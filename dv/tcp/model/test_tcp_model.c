#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "btw_tcp_model.h"

static int passed;
static int failed;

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

/* s_msg drivers */
enum { END_COMMIT = 0, END_HOLD = 2, END_ABORT = 1 };

static void idle(void) { tcpm_msg_cycle(0, 0, 0, 0, 0, 0, 0); }

static void beat(unsigned long long data, int keep, int last, int user, int dest) {
  tcpm_msg_cycle(1, 1, data, keep, last, user, dest);
}

static void stalled(unsigned long long data, int keep, int last, int user, int dest) {
  tcpm_msg_cycle(1, 0, data, keep, last, user, dest);
}

static unsigned long long pack(const uint8_t *bytes, int count) {
  unsigned long long data = 0;
  for (int i = 0; i < count; i++) data |= (unsigned long long)bytes[i] << (8 * i);
  return data;
}

static void fill(uint8_t *bytes, int length, int seed) {
  for (int i = 0; i < length; i++) bytes[i] = (uint8_t)(seed * 37 + i * 11 + (i >> 8));
}

/* full beats, then a last beat with the rest; an abort ending puts an abort beat after the bytes */
static void message(int conn, const uint8_t *bytes, int length, int ending) {
  int offset = 0;
  if (ending == END_ABORT) {
    for (; offset < length; offset += 8) beat(pack(bytes + offset, 8), 0xFF, 0, 0, conn);
    beat(0xDEADBEEFull, 0x00, 1, 1, conn);
    return;
  }
  for (; length - offset > 8; offset += 8) beat(pack(bytes + offset, 8), 0xFF, 0, 0, conn);
  int rest = length - offset;
  beat(pack(bytes + offset, rest), (1 << rest) - 1, 1, ending, conn);
}

static void decide(int commit) { beat(0x0123456789ABCDEFull, 0x00, 1, commit ? 2 : 1, 7); }

/* status checks */
static void expect_status(const char *what, int conn, int outcome, unsigned seq, int length) {
  if (tcpm_sts_check(conn, outcome, seq, length) == 0) {
    passed++;
    return;
  }
  failed++;
  printf("FAIL %s: %s\n", what, tcpm_error_text());
}

static void expect_refused(const char *what, int conn, int outcome, unsigned seq, int length) {
  if (tcpm_sts_check(conn, outcome, seq, length) != 0 && tcpm_error_text()[0]) {
    passed++;
    return;
  }
  failed++;
  printf("FAIL %s: status accepted\n", what);
}

static void expect_stream(const char *what, int conn, unsigned seq, const uint8_t *bytes, int length) {
  int bad = 0;
  for (int i = 0; i < length && !bad; i++)
    if (tcpm_committed(conn, seq + (unsigned)i) != bytes[i]) bad = i + 1;
  if (bad)
    check(0, what, tcpm_committed(conn, seq + (unsigned)bad - 1), bytes[bad - 1]);
  else
    passed++;
}

static void start(void) {
  tcpm_reset();
  idle();
}

static void establish(int conn, unsigned iss, int mss) {
  tcpm_open(conn, iss);
  tcpm_takes(conn, TCPM_TAKES_YES, mss);
}

static void test_commit(void) {
  uint8_t bytes[64];
  start();
  establish(0, 1000, 1460);
  CHECK_EQ("nxt after open", tcpm_nxt(0), 1001);

  fill(bytes, 1, 1);
  message(0, bytes, 1, END_COMMIT);
  CHECK_EQ("one status", tcpm_sts_pending(), 1);
  CHECK_EQ("nxt at the commit", tcpm_nxt(0), 1002);
  expect_status("one-byte commit", 0, TCPM_COMMIT, 1001, 1);
  CHECK_EQ("one-byte commit byte", tcpm_committed(0, 1001), bytes[0]);
  CHECK_EQ("below the stream", tcpm_committed(0, 1000), -1);
  CHECK_EQ("above the stream", tcpm_committed(0, 1002), -1);

  fill(bytes, 64, 2);
  message(0, bytes, 64, END_COMMIT);
  expect_status("64-byte commit", 0, TCPM_COMMIT, 1002, 64);
  expect_stream("64-byte commit bytes", 0, 1002, bytes, 64);

  fill(bytes, 13, 3);
  message(0, bytes, 13, END_COMMIT);
  expect_status("13-byte commit", 0, TCPM_COMMIT, 1066, 13);
  expect_stream("13-byte commit bytes", 0, 1066, bytes, 13);
  CHECK_EQ("nxt after three commits", tcpm_nxt(0), 1079);

  /* tdest after the first beat and tuser before the last are ignored */
  fill(bytes, 24, 4);
  beat(pack(bytes, 8), 0xFF, 0, 3, 0);
  beat(pack(bytes + 8, 8), 0xFF, 0, 1, 5);
  beat(pack(bytes + 16, 8), 0xFF, 1, 0, 6);
  expect_status("tdest of later beats ignored", 0, TCPM_COMMIT, 1079, 24);
  expect_stream("tdest of later beats ignored, bytes", 0, 1079, bytes, 24);

  /* stalled cycles and idle cycles inside a message */
  fill(bytes, 16, 5);
  beat(pack(bytes, 8), 0xFF, 0, 0, 0);
  idle();
  stalled(pack(bytes + 8, 8), 0xFF, 1, 0, 0);
  CHECK_EQ("no status before the last beat moves", tcpm_sts_pending(), 0);
  beat(pack(bytes + 8, 8), 0xFF, 1, 0, 0);
  expect_status("message with gaps", 0, TCPM_COMMIT, 1103, 16);
  CHECK_EQ("commit counter", tcpm_count(TCPM_CNT_MSG_COMMIT), 5);
  CHECK_EQ("nothing pending", tcpm_sts_pending(), 0);
}

static void test_lengths(void) {
  uint8_t bytes[3000];
  start();
  establish(1, 0x20000, 1460);

  fill(bytes, 512, 6);
  message(1, bytes, 512, END_COMMIT);
  expect_status("512 bytes commit", 1, TCPM_COMMIT, 0x20001, 512);
  expect_stream("512 bytes in the stream", 1, 0x20001, bytes, 512);

  message(1, bytes, 513, END_COMMIT);
  CHECK_EQ("513 bytes leave nxt", tcpm_nxt(1), 0x20201);
  expect_status("513 bytes rejected", 1, TCPM_REJ_LENGTH, 0x20201, 513);
  CHECK_EQ("513 bytes not in the stream", tcpm_committed(1, 0x20201), -1);

  fill(bytes, 3000, 7);
  message(1, bytes, 3000, END_COMMIT);
  expect_status("length saturates", 1, TCPM_REJ_LENGTH, 0x20201, 2047);
  message(1, bytes, 2047, END_COMMIT);
  expect_status("2047 bytes", 1, TCPM_REJ_LENGTH, 0x20201, 2047);

  /* the venue's MSS below 512 */
  establish(2, 500, 300);
  message(2, bytes, 300, END_COMMIT);
  expect_status("MSS 300, 300 bytes", 2, TCPM_COMMIT, 501, 300);
  message(2, bytes, 301, END_COMMIT);
  expect_status("MSS 300, 301 bytes", 2, TCPM_REJ_LENGTH, 801, 301);
  message(2, bytes, 304, END_HOLD);
  decide(1);
  expect_status("MSS 300, held 304 bytes", 2, TCPM_REJ_LENGTH, 801, 304);

  /* 536 when the takes call gives none */
  establish(3, 0, 0);
  message(3, bytes, 512, END_COMMIT);
  expect_status("default MSS", 3, TCPM_COMMIT, 1, 512);

  CHECK_EQ("length counter", tcpm_count(TCPM_CNT_MSG_REJ_LENGTH), 5);
  CHECK_EQ("commit counter", tcpm_count(TCPM_CNT_MSG_COMMIT), 3);
}

static void test_endings(void) {
  uint8_t bytes[64];
  start();
  establish(0, 0x7000, 1460);

  /* lone abort beats */
  beat(0, 0x00, 1, 1, 3);
  beat(0x55, 0xFF, 1, 3, 0);
  CHECK_EQ("lone aborts have no status", tcpm_sts_pending(), 0);
  CHECK_EQ("lone abort counter", tcpm_count(TCPM_CNT_MSG_LONE_ABORT), 2);

  fill(bytes, 16, 8);
  message(0, bytes, 16, END_ABORT);
  CHECK_EQ("abort leaves nxt", tcpm_nxt(0), 0x7001);
  expect_status("abort ending", 0, TCPM_ABORT, 0x7001, 16);
  CHECK_EQ("aborted bytes not in the stream", tcpm_committed(0, 0x7001), -1);

  /* hold, then commit */
  fill(bytes, 20, 9);
  message(0, bytes, 20, END_HOLD);
  idle();
  idle();
  stalled(0, 0, 1, 0, 0);
  CHECK_EQ("held message has no status", tcpm_sts_pending(), 0);
  decide(1);
  expect_status("hold then commit", 0, TCPM_COMMIT, 0x7001, 20);
  expect_stream("hold then commit bytes", 0, 0x7001, bytes, 20);

  /* hold, then abort */
  fill(bytes, 33, 10);
  message(0, bytes, 33, END_HOLD);
  decide(0);
  expect_status("hold then abort", 0, TCPM_ABORT, 0x7015, 33);
  CHECK_EQ("hold then abort leaves nxt", tcpm_nxt(0), 0x7015);

  /* an abort beat right after a decision opens no message */
  message(0, bytes, 8, END_HOLD);
  decide(1);
  beat(0, 0, 1, 1, 0);
  CHECK_EQ("abort after a decision is lone", tcpm_count(TCPM_CNT_MSG_LONE_ABORT), 3);
  expect_status("commit before the lone abort", 0, TCPM_COMMIT, 0x7015, 8);

  /* a one-byte held message with a decision in the next cycle */
  message(0, bytes, 1, END_HOLD);
  decide(1);
  expect_status("one-byte hold", 0, TCPM_COMMIT, 0x701D, 1);

  CHECK_EQ("abort counter", tcpm_count(TCPM_CNT_MSG_ABORT), 2);
  CHECK_EQ("commit counter", tcpm_count(TCPM_CNT_MSG_COMMIT), 3);
  CHECK_EQ("no grammar errors", tcpm_count(TCPM_CNT_MSG_GRAMMAR), 0);
}

static void test_grammar(void) {
  uint8_t bytes[640];
  start();
  establish(5, 0x100, 1460);
  fill(bytes, 640, 11);

  /* short beat before the last */
  beat(pack(bytes, 8), 0xFF, 0, 0, 5);
  beat(pack(bytes + 8, 7), 0x7F, 0, 0, 5);
  CHECK_EQ("short beat counted at once", tcpm_count(TCPM_CNT_MSG_GRAMMAR), 1);
  beat(pack(bytes + 16, 8), 0xFF, 0, 0, 5);
  CHECK_EQ("message goes on to its end", tcpm_sts_pending(), 0);
  beat(pack(bytes + 24, 4), 0x0F, 1, 0, 5);
  expect_status("short beat", 5, TCPM_REJ_GRAMMAR, 0x101, 0);
  CHECK_EQ("short beat leaves nxt", tcpm_nxt(5), 0x101);

  /* two short beats are two errors */
  beat(pack(bytes, 8), 0x0F, 0, 0, 5);
  beat(pack(bytes, 8), 0x00, 0, 0, 5);
  beat(pack(bytes, 8), 0xFF, 1, 0, 5);
  expect_status("two short beats", 5, TCPM_REJ_GRAMMAR, 0x101, 0);
  CHECK_EQ("two short beats count twice", tcpm_count(TCPM_CNT_MSG_GRAMMAR), 3);

  /* last beat tkeep */
  beat(pack(bytes, 8), 0x00, 1, 0, 5);
  expect_status("zero tkeep on a committing beat", 5, TCPM_REJ_GRAMMAR, 0x101, 0);
  beat(pack(bytes, 8), 0xFF, 0, 0, 5);
  beat(pack(bytes, 8), 0x05, 1, 0, 5);
  expect_status("gap in tkeep", 5, TCPM_REJ_GRAMMAR, 0x101, 0);
  beat(pack(bytes, 8), 0xFE, 1, 0, 5);
  expect_status("tkeep not from lane 0", 5, TCPM_REJ_GRAMMAR, 0x101, 0);
  beat(pack(bytes, 8), 0x0A, 1, 2, 5);
  CHECK_EQ("bad holding beat waits for its decision", tcpm_sts_pending(), 0);
  decide(1);
  expect_status("bad holding beat, commit", 5, TCPM_REJ_GRAMMAR, 0x101, 0);
  beat(pack(bytes, 8), 0x00, 1, 2, 5);
  decide(0);
  expect_status("bad holding beat, abort", 5, TCPM_REJ_GRAMMAR, 0x101, 0);
  CHECK_EQ("grammar counter", tcpm_count(TCPM_CNT_MSG_GRAMMAR), 8);

  /* a beat without tlast after a holding beat, then discard up to the next tlast */
  message(5, bytes, 12, END_HOLD);
  beat(0x1111, 0xFF, 0, 0, 5);
  CHECK_EQ("held message ends at the error", tcpm_sts_pending(), 1);
  expect_status("beat after a hold", 5, TCPM_REJ_GRAMMAR, 0x101, 12);
  CHECK_EQ("beat after a hold counted", tcpm_count(TCPM_CNT_MSG_GRAMMAR), 9);
  beat(0x2222, 0x01, 0, 0, 2);
  beat(0x3333, 0x00, 1, 1, 2);
  CHECK_EQ("discarded abort beat is not lone", tcpm_count(TCPM_CNT_MSG_LONE_ABORT), 0);
  CHECK_EQ("discarded beats have no status", tcpm_sts_pending(), 0);
  CHECK_EQ("discarded beats are no errors", tcpm_count(TCPM_CNT_MSG_GRAMMAR), 9);
  message(5, bytes, 10, END_COMMIT);
  expect_status("message after the discard", 5, TCPM_COMMIT, 0x101, 10);
  expect_stream("message after the discard, bytes", 5, 0x101, bytes, 10);

  /* the discard also takes a lone tlast beat */
  message(5, bytes, 8, END_HOLD);
  beat(0x1111, 0xFF, 0, 2, 5);
  beat(0x4444, 0x0F, 1, 0, 5);
  expect_status("hold error", 5, TCPM_REJ_GRAMMAR, 0x10B, 8);
  CHECK_EQ("committing beat discarded", tcpm_sts_pending(), 0);
  beat(0, 0, 1, 1, 0);
  CHECK_EQ("lone abort after the discard", tcpm_count(TCPM_CNT_MSG_LONE_ABORT), 1);

  /* outcome priority */
  beat(pack(bytes, 8), 0x3F, 0, 0, 5);
  for (int i = 0; i < 80; i++) beat(pack(bytes, 8), 0xFF, 0, 0, 5);
  beat(pack(bytes, 8), 0xFF, 1, 0, 5);
  expect_status("grammar before length", 5, TCPM_REJ_GRAMMAR, 0x10B, 0);
  message(5, bytes, 520, END_ABORT);
  expect_status("length before abort", 5, TCPM_REJ_LENGTH, 0x10B, 520);
  message(5, bytes, 600, END_HOLD);
  decide(0);
  expect_status("held length before abort", 5, TCPM_REJ_LENGTH, 0x10B, 600);
  tcpm_open(6, 0x900);
  beat(pack(bytes, 8), 0x03, 0, 0, 6);
  beat(pack(bytes, 8), 0x01, 1, 0, 6);
  expect_status("connection before grammar", 6, TCPM_REJ_CONN, 0x901, 0);
  message(6, bytes, 600, END_ABORT);
  expect_status("connection before length", 6, TCPM_REJ_CONN, 0x901, 600);
  message(6, bytes, 8, END_HOLD);
  beat(0, 0xFF, 0, 0, 6);
  beat(0, 0xFF, 1, 0, 6);
  expect_status("connection before the hold error", 6, TCPM_REJ_CONN, 0x901, 8);
  CHECK_EQ("grammar counter after the priorities", tcpm_count(TCPM_CNT_MSG_GRAMMAR), 13);
}

static void test_acceptance(void) {
  uint8_t bytes[64];
  start();
  fill(bytes, 64, 12);

  /* connection never opened since reset */
  message(4, bytes, 8, END_COMMIT);
  CHECK_EQ("closed connection status", tcpm_sts_pending(), 1);
  expect_refused("closed connection cannot commit", 4, TCPM_COMMIT, 0, 8);

  /* opened, not established: rejected at the first beat */
  tcpm_open(2, 0xABCD0000);
  message(2, bytes, 40, END_COMMIT);
  expect_status("not taking at the first beat", 2, TCPM_REJ_CONN, 0xABCD0001, 40);
  CHECK_EQ("rejected message leaves nxt", tcpm_nxt(2), 0xABCD0001);

  beat(pack(bytes, 8), 0xFF, 0, 0, 2);
  tcpm_takes(2, TCPM_TAKES_YES, 1460);
  beat(pack(bytes + 8, 8), 0xFF, 1, 0, 2);
  expect_status("established during the message", 2, TCPM_REJ_CONN, 0xABCD0001, 16);

  message(2, bytes, 16, END_COMMIT);
  expect_status("established", 2, TCPM_COMMIT, 0xABCD0001, 16);

  /* rejected at its end */
  beat(pack(bytes, 8), 0xFF, 0, 0, 2);
  tcpm_takes(2, TCPM_TAKES_NO, 0);
  beat(pack(bytes + 8, 8), 0xFF, 1, 0, 2);
  expect_status("closed during the message", 2, TCPM_REJ_CONN, 0xABCD0011, 16);

  /* held, and the connection stops before the decision */
  establish(3, 77, 1460);
  message(3, bytes, 24, END_HOLD);
  tcpm_takes(3, TCPM_TAKES_NO, 0);
  decide(1);
  expect_status("closed before the decision", 3, TCPM_REJ_CONN, 78, 24);
  CHECK_EQ("closed before the decision leaves nxt", tcpm_nxt(3), 78);

  /* another connection's close does not touch a message */
  establish(3, 77, 1460);
  message(3, bytes, 4, END_HOLD);
  tcpm_takes(2, TCPM_TAKES_NO, 0);
  decide(1);
  expect_status("other connection closed", 3, TCPM_COMMIT, 78, 4);

  /* a reopen in mid-message moves nxt and rejects it */
  beat(pack(bytes, 8), 0xFF, 0, 0, 3);
  tcpm_open(3, 5000);
  beat(pack(bytes, 8), 0xFF, 1, 0, 3);
  expect_status("reopened in mid-message", 3, TCPM_REJ_CONN, 5001, 16);
  CHECK_EQ("committed stream gone after reopen", tcpm_committed(3, 78), -1);

  CHECK_EQ("connection counter", tcpm_count(TCPM_CNT_MSG_REJ_CONN), 6);
}

static void test_race(void) {
  uint8_t first[16];
  uint8_t second[16];
  start();
  establish(3, 0x5000, 1460);
  fill(first, 16, 13);
  fill(second, 16, 14);

  /* resolved as rejected */
  tcpm_takes(3, TCPM_TAKES_RACE, 0);
  message(3, first, 10, END_COMMIT);
  CHECK_EQ("race commit placed ahead", tcpm_nxt(3), 0x500B);
  CHECK_EQ("race commit byte visible", tcpm_committed(3, 0x5001), first[0]);
  expect_status("race rejected", 3, TCPM_REJ_CONN, 0x5001, 10);
  CHECK_EQ("rejected race taken back", tcpm_nxt(3), 0x5001);
  CHECK_EQ("rejected race bytes gone", tcpm_committed(3, 0x5001), -1);

  /* resolved as committed */
  message(3, first, 10, END_COMMIT);
  expect_status("race committed", 3, TCPM_COMMIT, 0x5001, 10);
  CHECK_EQ("committed race kept", tcpm_nxt(3), 0x500B);
  expect_stream("committed race bytes", 3, 0x5001, first, 10);

  /* the first of two is rejected, so the second moves down to its place */
  message(3, first, 6, END_COMMIT);
  message(3, second, 9, END_HOLD);
  decide(1);
  CHECK_EQ("two races placed", tcpm_nxt(3), 0x500B + 15);
  expect_status("first race rejected", 3, TCPM_REJ_CONN, 0x500B, 6);
  expect_status("second race moved down", 3, TCPM_COMMIT, 0x500B, 9);
  CHECK_EQ("second race end", tcpm_nxt(3), 0x5014);
  expect_stream("second race bytes", 3, 0x500B, second, 9);

  /* an abort in a race keeps nxt either way */
  message(3, first, 8, END_ABORT);
  expect_status("race abort as abort", 3, TCPM_ABORT, 0x5014, 8);
  message(3, first, 8, END_ABORT);
  expect_status("race abort as rejected", 3, TCPM_REJ_CONN, 0x5014, 8);
  message(3, first, 8, END_ABORT);
  expect_refused("race abort is no commit", 3, TCPM_COMMIT, 0x5014, 8);

  /* open during the period, ended after it */
  beat(pack(first, 8), 0xFF, 0, 0, 3);
  tcpm_takes(3, TCPM_TAKES_YES, 1460);
  beat(pack(first + 8, 8), 0xFF, 1, 0, 3);
  expect_status("race period passed mid-message", 3, TCPM_REJ_CONN, 0x5014, 16);

  /* started after the period */
  message(3, first, 5, END_COMMIT);
  expect_refused("no race after the period", 3, TCPM_REJ_CONN, 0x5014, 5);
  CHECK_EQ("refused status keeps the commit", tcpm_nxt(3), 0x5019);

  /* a period that opens and closes inside a message */
  beat(pack(first, 8), 0xFF, 0, 0, 3);
  tcpm_takes(3, TCPM_TAKES_RACE, 0);
  beat(pack(first, 8), 0xFF, 0, 0, 3);
  tcpm_takes(3, TCPM_TAKES_YES, 1460);
  beat(pack(first, 8), 0xFF, 1, 0, 3);
  expect_status("race period inside the message", 3, TCPM_REJ_CONN, 0x5019, 24);

  /* a race that ends in a close is a sure rejection */
  beat(pack(first, 8), 0xFF, 0, 0, 3);
  tcpm_takes(3, TCPM_TAKES_RACE, 0);
  beat(pack(first, 8), 0xFF, 0, 0, 3);
  tcpm_takes(3, TCPM_TAKES_NO, 0);
  beat(pack(first, 8), 0xFF, 1, 0, 3);
  expect_refused("race then close cannot commit", 3, TCPM_COMMIT, 0x5019, 24);
  message(3, first, 5, END_COMMIT);
  expect_status("closed after the race", 3, TCPM_REJ_CONN, 0x5019, 5);

  /* resolved after the connection was opened again */
  establish(6, 0x800, 1460);
  tcpm_takes(6, TCPM_TAKES_RACE, 0);
  message(6, first, 12, END_COMMIT);
  tcpm_open(6, 0x9000);
  expect_status("race resolved after reopen", 6, TCPM_REJ_CONN, 0x801, 12);
  CHECK_EQ("reopened nxt stays", tcpm_nxt(6), 0x9001);

  /* a held message in a race period around an abort */
  establish(4, 0x10, 1460);
  message(4, second, 12, END_HOLD);
  tcpm_takes(4, TCPM_TAKES_RACE, 0);
  decide(1);
  expect_status("held race committed", 4, TCPM_COMMIT, 0x11, 12);
  expect_stream("held race bytes", 4, 0x11, second, 12);

  CHECK_EQ("race counters, commit", tcpm_count(TCPM_CNT_MSG_COMMIT), 4);
  CHECK_EQ("race counters, rejected", tcpm_count(TCPM_CNT_MSG_REJ_CONN), 8);
  CHECK_EQ("race counters, abort", tcpm_count(TCPM_CNT_MSG_ABORT), 2);
}

static void test_reset_skip(void) {
  uint8_t bytes[16];
  fill(bytes, 16, 15);

  /* beats up to a tlast beat are ignored */
  tcpm_reset();
  establish(0, 0, 1460);
  stalled(0, 0xFF, 0, 0, 0);
  beat(0, 0xFF, 0, 0, 0);
  beat(0, 0x0F, 0, 0, 0);
  beat(0, 0x00, 1, 1, 0);
  CHECK_EQ("skipped abort beat", tcpm_count(TCPM_CNT_MSG_LONE_ABORT), 0);
  CHECK_EQ("skipped short beat", tcpm_count(TCPM_CNT_MSG_GRAMMAR), 0);
  message(0, bytes, 8, END_COMMIT);
  expect_status("first message after the skip", 0, TCPM_COMMIT, 1, 8);

  /* an idle cycle ends the skip */
  tcpm_reset();
  stalled(0, 0xFF, 0, 0, 0);
  idle();
  beat(0, 0, 1, 1, 0);
  CHECK_EQ("abort beat after the idle cycle", tcpm_count(TCPM_CNT_MSG_LONE_ABORT), 1);

  /* a tlast beat that does not move ends it too, and then starts a message */
  tcpm_reset();
  establish(1, 40, 1460);
  stalled(pack(bytes, 3), 0x07, 1, 0, 1);
  CHECK_EQ("nothing queued before the held beat moves", tcpm_sts_queued(), 0);
  beat(pack(bytes, 3), 0x07, 1, 0, 1);
  CHECK_EQ("held beat queued as a message", tcpm_sts_queued(), 1);
  expect_status("beat held over the skip", 1, TCPM_COMMIT, 41, 3);
  CHECK_EQ("queued count kept after the check", tcpm_sts_queued(), 1);

  /* a message cut by reset leaves nothing behind */
  establish(2, 90, 1460);
  beat(pack(bytes, 8), 0xFF, 0, 0, 2);
  message(2, bytes, 8, END_HOLD);
  tcpm_reset();
  CHECK_EQ("reset empties the statuses", tcpm_sts_pending(), 0);
  CHECK_EQ("reset clears the queued count", tcpm_sts_queued(), 0);
  CHECK_EQ("reset clears counters", tcpm_count(TCPM_CNT_MSG_GRAMMAR), 0);
  CHECK_EQ("reset closes connections", tcpm_committed(1, 41), -1);
  establish(2, 90, 1460);
  decide(1);
  CHECK_EQ("decision skipped after reset", tcpm_sts_pending(), 0);
  message(2, bytes, 8, END_COMMIT);
  expect_status("after a cut message", 2, TCPM_COMMIT, 91, 8);
}

static void test_status_checks(void) {
  uint8_t bytes[8];
  start();
  establish(7, 0x300, 1460);
  fill(bytes, 8, 16);

  expect_refused("status with none pending", 7, TCPM_COMMIT, 0x301, 8);
  for (int i = 0; i < 5; i++) message(7, bytes, 8, END_COMMIT);
  expect_refused("wrong connection", 6, TCPM_COMMIT, 0x301, 8);
  expect_refused("wrong outcome", 7, TCPM_ABORT, 0x309, 8);
  expect_refused("wrong seq", 7, TCPM_COMMIT, 0x312, 8);
  expect_refused("wrong length", 7, TCPM_COMMIT, 0x319, 7);
  CHECK_EQ("error text names both", strstr(tcpm_error_text(), "expected") && strstr(tcpm_error_text(), "observed"),
           1);
  expect_status("right status after errors", 7, TCPM_COMMIT, 0x321, 8);
  CHECK_EQ("queue empty", tcpm_sts_pending(), 0);
}

static void test_stream(void) {
  uint8_t bytes[512];
  start();

  /* across the wrap */
  establish(4, 0xFFFFFFF8u, 1460);
  fill(bytes, 20, 17);
  message(4, bytes, 20, END_COMMIT);
  expect_status("commit across the wrap", 4, TCPM_COMMIT, 0xFFFFFFF9u, 20);
  CHECK_EQ("nxt wraps", tcpm_nxt(4), 0xD);
  expect_stream("bytes across the wrap", 4, 0xFFFFFFF9u, bytes, 20);
  CHECK_EQ("iss is no data byte", tcpm_committed(4, 0xFFFFFFF8u), -1);
  CHECK_EQ("nxt is outside", tcpm_committed(4, 0xD), -1);

  /* the last 64 KiB stay */
  establish(5, 0, 1460);
  unsigned seq = 1;
  for (int i = 0; i < 140; i++) {
    fill(bytes, 512, 100 + i);
    message(5, bytes, 512, END_COMMIT);
    expect_status("long stream", 5, TCPM_COMMIT, seq, 512);
    seq += 512;
  }
  CHECK_EQ("oldest byte forgotten", tcpm_committed(5, 1), -2);
  CHECK_EQ("past 64 KiB forgotten", tcpm_committed(5, seq - 65537), -2);
  fill(bytes, 512, 100 + 12);
  CHECK_EQ("64 KiB back kept", tcpm_committed(5, seq - 65536), bytes[(seq - 65536 - 1) % 512]);
  fill(bytes, 512, 100 + 139);
  expect_stream("newest message kept", 5, seq - 512, bytes, 512);

  /* reopen restarts the stream */
  tcpm_open(5, 1000);
  CHECK_EQ("reopen nxt", tcpm_nxt(5), 1001);
  CHECK_EQ("reopen empties the stream", tcpm_committed(5, seq - 1), -1);
}

/* m_rx drivers */
static int packet(int conn, const uint8_t *bytes, int length, int discard) {
  int result = 0;
  for (int offset = 0; offset < length; offset += 8) {
    int rest = length - offset < 8 ? length - offset : 8;
    int last = offset + 8 >= length;
    int status = tcpm_rx_beat(pack(bytes + offset, rest), (1 << rest) - 1, last, last && discard, conn);
    if (status && !result) result = status;
  }
  return result;
}

static void expect_rx(const char *what, int result, int ok) {
  if ((result == 0) == ok) {
    passed++;
    return;
  }
  failed++;
  printf("FAIL %s: %s\n", what, ok ? tcpm_error_text() : "beat accepted");
}

static void test_rx(void) {
  uint8_t stream[256];
  uint8_t other[64];
  uint8_t bad[32];
  tcpm_reset();
  fill(stream, 256, 18);
  fill(other, 64, 19);
  for (int i = 0; i < 100; i++) tcpm_rx_expect(1, stream[i]);
  for (int i = 0; i < 64; i++) tcpm_rx_expect(5, other[i]);

  expect_rx("lone discard beat", tcpm_rx_beat(0, 0x01, 1, 1, 0), 1);
  expect_rx("good packet", packet(1, stream, 20, 0), 1);
  CHECK_EQ("delivered", tcpm_rx_delivered(1), 20);
  expect_rx("discarded packet", packet(1, stream + 20, 20, 1), 1);
  CHECK_EQ("discarded packet not delivered", tcpm_rx_delivered(1), 20);
  memcpy(bad, stream + 20, 20);
  bad[3] ^= 0x40;
  expect_rx("discarded packet is not compared", packet(1, bad, 20, 1), 1);
  expect_rx("mismatching packet", packet(1, bad, 20, 0), 0);
  CHECK_EQ("mismatch not delivered", tcpm_rx_delivered(1), 20);
  expect_rx("resent packet", packet(1, stream + 20, 20, 0), 1);
  expect_rx("other connection", packet(5, other, 64, 0), 1);
  expect_rx("one byte", packet(1, stream + 40, 1, 0), 1);
  CHECK_EQ("delivered on 1", tcpm_rx_delivered(1), 41);
  CHECK_EQ("delivered on 5", tcpm_rx_delivered(5), 64);
  expect_rx("packet past the venue's bytes", packet(5, other, 8, 0), 0);
  expect_rx("packet past the end", packet(1, stream + 41, 60, 0), 0);
  expect_rx("last bytes", packet(1, stream + 41, 59, 0), 1);
  memset(bad, 0, sizeof bad);
  for (int i = 0; i < 8; i++) tcpm_rx_expect(4, 0);
  expect_rx("zero bytes past the end", packet(4, bad, 16, 0), 0);
  CHECK_EQ("every byte delivered", tcpm_rx_delivered(1), 100);

  /* beat rules */
  for (int i = 100; i < 256; i++) tcpm_rx_expect(1, stream[i]);
  expect_rx("short beat before the last", tcpm_rx_beat(pack(stream + 100, 8), 0x7F, 0, 0, 1), 0);
  expect_rx("end of the broken packet", tcpm_rx_beat(pack(stream + 108, 8), 0xFF, 1, 0, 1), 1);
  CHECK_EQ("broken packet not delivered", tcpm_rx_delivered(1), 100);
  expect_rx("gap in last tkeep", tcpm_rx_beat(pack(stream + 100, 8), 0x0B, 1, 0, 1), 0);
  expect_rx("empty last beat", tcpm_rx_beat(0, 0x00, 1, 0, 1), 0);
  tcpm_rx_beat(pack(stream + 100, 8), 0xFF, 0, 0, 1);
  expect_rx("tdest change", tcpm_rx_beat(pack(stream + 108, 8), 0xFF, 1, 0, 2), 0);
  CHECK_EQ("nothing delivered by the bad beats", tcpm_rx_delivered(1) + tcpm_rx_delivered(2), 100);
  expect_rx("good after the bad beats", packet(1, stream + 100, 16, 0), 1);

  /* reset in mid-packet */
  tcpm_rx_beat(pack(stream + 116, 8), 0xFF, 0, 0, 1);
  tcpm_reset();
  for (int i = 0; i < 32; i++) tcpm_rx_expect(3, other[i]);
  CHECK_EQ("reset empties delivery", tcpm_rx_delivered(1), 0);
  expect_rx("discard beat after a cut packet", tcpm_rx_beat(0, 0x01, 1, 1, 0), 1);
  expect_rx("whole packet after reset", packet(3, other, 32, 0), 1);

  /* the first beat after reset must be exactly the discard beat */
  tcpm_reset();
  expect_rx("first beat not discarded", tcpm_rx_beat(0, 0x01, 1, 0, 0), 0);
  tcpm_reset();
  expect_rx("first beat two bytes", tcpm_rx_beat(0, 0x03, 1, 1, 0), 0);
  tcpm_reset();
  expect_rx("first beat on conn 1", tcpm_rx_beat(0, 0x01, 1, 1, 1), 0);
  tcpm_reset();
  expect_rx("first beat with data", tcpm_rx_beat(0xAA, 0x01, 1, 1, 0), 0);
  tcpm_reset();
  tcpm_rx_expect(0, 0x5A);
  expect_rx("first beat a packet", tcpm_rx_beat(0x5A, 0x01, 1, 0, 0), 0);
  CHECK_EQ("a packet in its place is not delivered", tcpm_rx_delivered(0), 0);

  /* reopen restarts the received stream */
  tcpm_reset();
  tcpm_rx_beat(0, 0x01, 1, 1, 0);
  for (int i = 0; i < 8; i++) tcpm_rx_expect(6, other[i]);
  tcpm_open(6, 0);
  for (int i = 0; i < 8; i++) tcpm_rx_expect(6, stream[i]);
  expect_rx("reopened stream", packet(6, stream, 8, 0), 1);
  CHECK_EQ("reopened delivery", tcpm_rx_delivered(6), 8);
}

static void test_rx_long(void) {
  uint8_t chunk[1024];
  tcpm_reset();
  tcpm_rx_beat(0, 0x01, 1, 1, 0);
  int bad = 0;
  for (int round = 0; round < 3000; round++) {
    fill(chunk, 1024, round);
    for (int i = 0; i < 1024; i++) tcpm_rx_expect(2, chunk[i]);
    if (packet(2, chunk, 1024, 0)) bad++;
  }
  CHECK_EQ("three megabytes in order", bad, 0);
  CHECK_EQ("three megabytes delivered", tcpm_rx_delivered(2), 3000 * 1024);
}

int main(void) {
  test_commit();
  test_lengths();
  test_endings();
  test_grammar();
  test_acceptance();
  test_race();
  test_reset_skip();
  test_status_checks();
  test_stream();
  test_rx();
  test_rx_long();
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}

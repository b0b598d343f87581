#ifndef BTW_TCP_MODEL_H
#define BTW_TCP_MODEL_H

/* Transaction-level reference model of the order-entry TCP engine. Every
 * function takes scalars so that it can be imported over DPI-C as it is. */

#ifdef __cplusplus
extern "C" {
#endif

/* status outcomes, as on msg_sts_outcome */
enum { TCPM_COMMIT = 0, TCPM_ABORT = 1, TCPM_REJ_CONN = 2, TCPM_REJ_LENGTH = 3, TCPM_REJ_GRAMMAR = 4 };

/* what the testbench knows of a connection's acceptance of messages */
enum { TCPM_TAKES_NO = 0, TCPM_TAKES_YES = 1, TCPM_TAKES_RACE = 2 };

/* model counters, indexed as the engine's counter registers 0 to 5 */
enum {
  TCPM_CNT_MSG_COMMIT = 0,
  TCPM_CNT_MSG_ABORT = 1,
  TCPM_CNT_MSG_REJ_CONN = 2,
  TCPM_CNT_MSG_REJ_LENGTH = 3,
  TCPM_CNT_MSG_GRAMMAR = 4,
  TCPM_CNT_MSG_LONE_ABORT = 5
};

/* engine reset: every connection CLOSED, streams emptied, grammar idle, the
 * beats after reset ignored up to a cycle without tvalid or a tlast beat, and
 * a lone discard beat expected first on m_rx */
void tcpm_reset(void);

/* an s_msg cycle after reset: call once per clock with tvalid, and for a beat
 * that moved also the beat (tready high); idle cycles end the post-reset skip */
void tcpm_msg_cycle(int valid, int moved, unsigned long long data, int keep, int last, int user,
                    int dest);

/* OPEN accepted for conn: NXT = iss + 1, not taking messages */
void tcpm_open(int conn, unsigned iss);

/* the connection takes messages (TCPM_TAKES_YES, with the venue's MSS), does
 * not (TCPM_TAKES_NO), or is in a window where either may hold
 * (TCPM_TAKES_RACE: a message ending then may get REJ_CONN or its normal
 * outcome, and the model follows the observed one) */
void tcpm_takes(int conn, int takes, int mss);

/* the next observed status; returns 0 when it is the expected one (or an
 * allowed alternative), otherwise a non-zero code with tcpm_error_text() set */
int tcpm_sts_check(int conn, int outcome, unsigned seq, int length);

/* expected statuses not yet observed */
int tcpm_sts_pending(void);

/* expected statuses queued since the last reset, one for each message ended so far */
int tcpm_sts_queued(void);

/* committed stream of conn: NXT, and the byte at seq (-1 outside
 * [ISS + 1, NXT)) */
unsigned tcpm_nxt(int conn);
int tcpm_committed(int conn, unsigned seq);

/* received side: the venue's application bytes for conn, in stream order */
void tcpm_rx_expect(int conn, int byte);

/* every m_rx beat that moved; returns 0, or non-zero with tcpm_error_text()
 * when a packet that is not discarded differs from the expected stream, or the
 * first beat after reset is not the lone discard beat */
int tcpm_rx_beat(unsigned long long data, int keep, int last, int user, int dest);

/* bytes of conn delivered in packets that were not discarded */
int tcpm_rx_delivered(int conn);

/* counters of the model (TCPM_CNT_*) */
unsigned tcpm_count(int which);

const char *tcpm_error_text(void);

#ifdef __cplusplus
}
#endif

#endif

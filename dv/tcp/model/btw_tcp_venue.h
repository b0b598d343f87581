#ifndef BTW_TCP_VENUE_H
#define BTW_TCP_VENUE_H

/* TCP peer model of the venue, the far end of each of the engine's
 * connections. It takes the frames that the engine sends, checks them on its
 * own (checksums, sequence space, bytes against the reference model's
 * committed stream), reassembles the byte stream, and produces the frames
 * that the engine receives under a configurable policy. Scalar arguments
 * only, for DPI-C. Cycles are the testbench's clock count. */

#ifdef __cplusplus
extern "C" {
#endif

/* venue connection states */
enum {
  VENUE_CLOSED = 0,
  VENUE_LISTEN = 1,
  VENUE_SYN_RCVD = 2,
  VENUE_ESTABLISHED = 3,
  VENUE_CLOSE_WAIT = 4,
  VENUE_LAST_ACK = 5,
  VENUE_FIN_WAIT_1 = 6,
  VENUE_FIN_WAIT_2 = 7,
  VENUE_TIME_WAIT = 8
};

/* statistics, venue_stat(conn, which) */
enum {
  VENUE_STAT_FRAMES_IN = 0,        /* frames from the engine, good or not */
  VENUE_STAT_ERROR_FRAMES = 1,     /* frames from the engine with the error flag */
  VENUE_STAT_DATA_FRAMES = 2,      /* good frames with payload */
  VENUE_STAT_RETRANS_FRAMES = 3,   /* good frames whose payload starts below the highest byte seen */
  VENUE_STAT_DUPACKS_SENT = 4,
  VENUE_STAT_FRAMES_OUT = 5,       /* frames given to the engine */
  VENUE_STAT_FASTRX_MAX = 6,       /* largest cycles from the third duplicate ACK's tlast to the first beat of the resend, -1 if none */
  VENUE_STAT_FASTRX_COUNT = 7,
  VENUE_STAT_DROPPED_IN = 8,       /* engine frames the policy dropped */
  VENUE_STAT_IDLE_BEATS_MAX = 9    /* unused by the venue; reserved */
};

/* forget every connection and queued frame */
void venue_reset(void);

/* connection conn of the engine, as the venue sees it (LISTEN after this) */
void venue_conn(int conn, unsigned long long venue_mac, unsigned long long engine_mac, int tag_enable,
                int tci, unsigned venue_ip, unsigned engine_ip, int venue_port, int engine_port,
                unsigned venue_iss, int venue_mss, int window);

/* policy: ACK every n-th data segment (1 = each), ACK delay in cycles, and per
 * mille rates of loss, duplication and reordering of frames in both
 * directions and of corruption (bad TCP checksum or MAC error flag) of frames
 * to the engine; seed for the policy's generator */
void venue_policy(int conn, int ack_every, int ack_delay, int loss_pm, int dup_pm, int reorder_pm,
                  int corrupt_pm, int seed);

/* a frame from the engine: its bytes in order, then its end with the error
 * flag and the cycle of its first beat; returns the number of check failures
 * it caused (0 when it is fine) */
void venue_tx_byte(int byte);
int venue_tx_end(int error_flag, long long first_beat_cycle);

/* frames to the engine: venue_poll returns the length of the frame that is
 * due at this cycle (0 when none); then venue_rx_byte gives its bytes,
 * venue_rx_error whether its last beat carries the MAC error flag, and
 * venue_rx_done, called with the cycle of its tlast beat, retires it */
int venue_poll(long long cycle);
int venue_rx_byte(int index);
int venue_rx_error(void);
void venue_rx_done(long long tlast_cycle);

/* the venue application: bytes to send to the engine, the receive window it
 * advertises (0 closes it), and closing */
void venue_app_send(int conn, int byte);
void venue_set_window(int conn, int window);
void venue_fin(int conn);
void venue_rst(int conn);
/* a connection the venue will answer with RST (refused) or with a SYN-ACK
 * acknowledging a wrong number (bad_ack) */
void venue_refuse(int conn, int refuse, int bad_ack);
/* stop or resume acknowledging conn altogether (the retry limit test) */
void venue_mute(int conn, int mute);

/* the venue's own data segments of conn: at most max_payload bytes each (0 for the engine's
 * MSS), sent back to back as the window allows */
void venue_segment(int conn, int max_payload);
/* each of the next count data segments of conn is preceded by its first half on its own, so
 * the whole segment overlaps bytes that the engine has already taken */
void venue_overlap(int conn, int count);
/* the next good data segment from the engine on conn that starts at seq is lost on its way to
 * the venue, after its checks (counted in VENUE_STAT_DROPPED_IN) */
void venue_lose(int conn, unsigned seq);
/* the cycle of the third duplicate ACK's tlast beat for the largest fast retransmit latency of
 * conn (any connection when conn is outside 0 to 7), -1 if none */
long long venue_fastrx_worst_cycle(int conn);
/* fast retransmit index of conn (0 to VENUE_STAT_FASTRX_COUNT - 1, in the order measured): the
 * cycle of the third duplicate ACK's tlast beat (which 0) or of the resend's first beat (which 1),
 * -1 if there is no such event */
long long venue_fastrx_event(int conn, int index, int which);

int venue_state(int conn);
/* the reassembled byte stream from the engine: its length and byte i, the
 * byte at sequence number ISS + 1 + i of the engine's connection */
int venue_stream_len(int conn);
int venue_stream_byte(int conn, int index);
/* whether a FIN has arrived in order, and its sequence number */
int venue_fin_seen(int conn);
unsigned venue_fin_seq(int conn);

int venue_stat(int conn, int which);
int venue_errors(void);
const char *venue_error_text(void);

#ifdef __cplusplus
}
#endif

#endif

#ifndef BTW_MODEL_H
#define BTW_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* frame outcomes, as the manifests of the directed frame sets name them */
enum btw_model_outcome {
  BTW_RX_OK = 0,
  BTW_RX_MAC_ERR = 1,
  BTW_RX_UDP_CSUM = 2,
  BTW_RX_LEN = 3,
  BTW_RX_DROP_ETH = 4,
  BTW_RX_DROP_IP_HDR = 5,
  BTW_RX_DROP_IP_CSUM = 6,
  BTW_RX_DROP_NO_MATCH = 7,
  BTW_RX_DROP_FEED_HDR = 8,
  BTW_RX_DROP_SHORT = 9,
  BTW_RX_DROP_INIT = 10
};

/* fields of a lot entry for btw_model_lot_field */
enum btw_model_lot_field {
  BTW_LOT_F_LOT = 0,
  BTW_LOT_F_RECIP = 1,
  BTW_LOT_F_MODE = 2,
  BTW_LOT_F_BAND = 3,
  BTW_LOT_F_ORDER_CAP = 4,
  BTW_LOT_F_POS_CAP = 5,
  BTW_LOT_F_INSTRUMENT = 6
};

/* fields of a position for btw_model_pos_field */
enum btw_model_pos_field {
  BTW_POS_F_R = 0,
  BTW_POS_F_N = 1,
  BTW_POS_F_FROZEN = 2
};

/* memories the testbench can corrupt, and the parts of an option word */
enum btw_model_mem { BTW_MEM_OPT = 0, BTW_MEM_POS = 1, BTW_MEM_LOT = 2 };
enum btw_model_opt_part { BTW_OPT_PART_UNITS = 0, BTW_OPT_PART_INDEX = 1 };

/* state and host port */
void btw_model_reset(int line_b_enable, int coalesce);
int btw_model_reg_write(int addr, int data);
int btw_model_reg_read(int addr, int *data);
int btw_model_reg_known(int addr);

/* receive path */
void btw_model_rx_byte(int index, int value);
int btw_model_rx_frame(int line, int length, int mac_error, int init_busy);
int btw_model_rx_outcome(int handle);
int btw_model_rx_tokens(int handle);
int btw_model_rx_token_byte(int handle, int token);
int btw_model_merge(int handle, int token, long long cycle);
void btw_model_tick(long long cycle);

/* egress */
void btw_model_msg_start(void);
int btw_model_msg_decide(int und, int *sell, int *lots, long long *qty);
int btw_model_decide_now(int und, int *sell, int *lots, long long *qty);
void btw_model_msg_commit(int und, long long units);
void btw_model_msg_abort(int und, long long units, int units_known);
int btw_model_und_of_instrument(int instrument);
int btw_model_clordid(void);
int btw_model_msg_bad_commit(int und, long long first);
int btw_model_msg_abort_cause(int und, long long first);
int btw_model_msg_recent(int und, long long first, int sell, long long qty);

/* memory faults */
void btw_model_fault(int array, int index, int part, int flips);
void btw_model_scrub_pass(void);
void btw_model_ecc_expect(int counter, int count);
void btw_model_queue_lost(void);

/* state queries */
long long btw_model_lot_field(int und, int field);
long long btw_model_pos_field(int und, int field);
int btw_model_armed(void);
int btw_model_inhibit(void);
int btw_model_gap_inhibit(void);
int btw_model_session_state(int slot);
long long btw_model_session_next(int slot);

/* events */
int btw_model_evt_match(int w0, int w1, int w2, int w3);
int btw_model_evt_pending(void);
int btw_model_evt_word(int index, int word);
void btw_model_evt_clear(void);

#ifdef __cplusplus
}
#endif

#endif

package btw_tb_pkg;

  typedef int unsigned btw_tb_uint_t;
  typedef longint unsigned btw_tb_ulong_t;

  // reference model
  import "DPI-C" function void btw_model_reset(
    input int line_b_enable,
    input int coalesce
  );
  import "DPI-C" function int btw_model_reg_write(
    input int addr,
    input int data
  );
  import "DPI-C" function int btw_model_reg_read(
    input  int addr,
    output int data
  );
  import "DPI-C" function int btw_model_reg_known(input int addr);
  import "DPI-C" function void btw_model_rx_byte(
    input int index,
    input int value
  );
  import "DPI-C" function int btw_model_rx_frame(
    input int line,
    input int length,
    input int mac_error,
    input int init_busy
  );
  import "DPI-C" function int btw_model_rx_outcome(input int handle);
  import "DPI-C" function int btw_model_rx_tokens(input int handle);
  import "DPI-C" function int btw_model_rx_token_byte(
    input int handle,
    input int token
  );
  import "DPI-C" function int btw_model_merge(
    input int handle,
    input int token,
    input longint cycle
  );
  import "DPI-C" function void btw_model_tick(input longint cycle);
  import "DPI-C" function void btw_model_msg_start();
  import "DPI-C" function int btw_model_msg_decide(
    input int und,
    output int sell,
    output int lots,
    output longint qty
  );
  import "DPI-C" function int btw_model_decide_now(
    input int und,
    output int sell,
    output int lots,
    output longint qty
  );
  import "DPI-C" function void btw_model_msg_commit(
    input int und,
    input longint hedge_units
  );
  import "DPI-C" function void btw_model_msg_abort(
    input int und,
    input longint hedge_units,
    input int units_known
  );
  import "DPI-C" function int btw_model_msg_bad_commit(
    input int und,
    input longint first
  );
  import "DPI-C" function int btw_model_msg_abort_cause(
    input int und,
    input longint first
  );
  import "DPI-C" function int btw_model_msg_recent(
    input int und,
    input longint first,
    input int sell,
    input longint qty
  );
  import "DPI-C" function void btw_model_fault(
    input int array,
    input int index,
    input int part,
    input int flips
  );
  import "DPI-C" function void btw_model_scrub_pass();
  import "DPI-C" function void btw_model_ecc_expect(
    input int counter,
    input int count
  );
  import "DPI-C" function void btw_model_queue_lost();
  import "DPI-C" function int btw_model_und_of_instrument(input int instrument);
  import "DPI-C" function int btw_model_clordid();
  import "DPI-C" function longint btw_model_lot_field(
    input int und,
    input int field
  );
  import "DPI-C" function longint btw_model_pos_field(
    input int und,
    input int field
  );
  import "DPI-C" function int btw_model_armed();
  import "DPI-C" function int btw_model_inhibit();
  import "DPI-C" function int btw_model_gap_inhibit();
  import "DPI-C" function int btw_model_session_state(input int slot);
  import "DPI-C" function longint btw_model_session_next(input int slot);
  import "DPI-C" function int btw_model_evt_match(
    input int w0,
    input int w1,
    input int w2,
    input int w3
  );
  import "DPI-C" function int btw_model_evt_pending();
  import "DPI-C" function int btw_model_evt_word(
    input int index,
    input int word
  );
  import "DPI-C" function void btw_model_evt_clear();

  // register map
  localparam int unsigned BTW_ID = 32'h000;
  localparam int unsigned BTW_BUILD = 32'h004;
  localparam int unsigned BTW_STATUS = 32'h008;
  localparam int unsigned BTW_STATUS_CLEAR = 32'h00C;
  localparam int unsigned BTW_GAP_TIMER = 32'h010;
  localparam int unsigned BTW_SCRUB_INTERVAL = 32'h014;
  localparam int unsigned BTW_CLORDID = 32'h018;
  localparam int unsigned BTW_SIDE_CODES = 32'h01C;
  localparam int unsigned BTW_TPL_LENGTH = 32'h020;
  localparam int unsigned BTW_FIELD_SIDE = 32'h024;
  localparam int unsigned BTW_FIELD_QTY = 32'h028;
  localparam int unsigned BTW_FIELD_CLORDID = 32'h02C;
  localparam int unsigned BTW_FIELD_INSTRUMENT = 32'h030;
  localparam int unsigned BTW_SESSION_STATE = 32'h034;
  localparam int unsigned BTW_CMD_ARG0 = 32'h040;
  localparam int unsigned BTW_CMD_OP = 32'h060;
  localparam int unsigned BTW_CMD_PENDING = 32'h064;
  localparam int unsigned BTW_CMD_DONE = 32'h068;
  localparam int unsigned BTW_CMD_RESULT = 32'h06C;
  localparam int unsigned BTW_RESULT0 = 32'h070;
  localparam int unsigned BTW_EVQ_COUNT = 32'h090;
  localparam int unsigned BTW_EVQ_W0 = 32'h094;
  localparam int unsigned BTW_EVQ_POP = 32'h0A4;
  localparam int unsigned BTW_LINE_IP0 = 32'h100;
  localparam int unsigned BTW_LINE_PORT0 = 32'h104;
  localparam int unsigned BTW_SESSION_ID0 = 32'h180;
  localparam int unsigned BTW_COUNTER0 = 32'h200;
  localparam int unsigned BTW_TEMPLATE0 = 32'h400;

  localparam int BTW_CNT_WIN_ACCEPTED = 32;
  localparam int BTW_CNT_WIN_DUPLICATE = 33;
  localparam int BTW_CNT_WIN_PARKED = 34;
  localparam int BTW_CNT_WIN_REPLAYED = 35;
  localparam int BTW_CNT_ECC_OPT_CORR = 48;
  localparam int BTW_CNT_ECC_POS_CORR = 50;
  localparam int BTW_CNT_ECC_LOT_UNCORR = 53;
  localparam int BTW_CNT_ECC_ORD_CORR = 54;
  localparam int BTW_CNT_ECC_ORD_UNCORR = 55;
  localparam int BTW_CNT_ECC_EVQ_CORR = 56;
  localparam int BTW_CNT_ECC_EVQ_UNCORR = 57;
  localparam int BTW_CNT_PIPE_UNDONE = 65;

  localparam int unsigned BTW_ID_VALUE = 32'h4254_5701;
  localparam int unsigned BTW_FIELD_OFFSET_MASK = 32'h7F;
  localparam int unsigned BTW_FIELD_LITTLE = 32'h100;

  localparam int BTW_OP_OPT_WRITE = 8'h01;
  localparam int BTW_OP_OPT_READ = 8'h02;
  localparam int BTW_OP_LOT_WRITE = 8'h03;
  localparam int BTW_OP_LOT_READ = 8'h04;
  localparam int BTW_OP_ADJUST = 8'h05;
  localparam int BTW_OP_IOC_REMAINDER = 8'h06;
  localparam int BTW_OP_POS_WRITE = 8'h07;
  localparam int BTW_OP_POS_READ = 8'h08;
  localparam int BTW_OP_UNFREEZE = 8'h09;
  localparam int BTW_OP_EVALUATE = 8'h0A;
  localparam int BTW_OP_SESSION_ENABLE = 8'h0B;
  localparam int BTW_OP_SESSION_DISABLE = 8'h0C;
  localparam int BTW_OP_SESSION_RESYNC = 8'h0D;
  localparam int BTW_OP_ARM = 8'h0E;
  localparam int BTW_OP_KILL = 8'h0F;

  localparam int BTW_ROUND_ZERO = 0;
  localparam int BTW_ROUND_NEAREST = 1;
  localparam int BTW_ROUND_AWAY = 2;

  // model enumerations
  localparam int BTW_RX_OK = 0;
  localparam int BTW_RX_MAC_ERR = 1;
  localparam int BTW_RX_UDP_CSUM = 2;
  localparam int BTW_RX_LEN = 3;
  localparam int BTW_RX_DROP_ETH = 4;
  localparam int BTW_RX_DROP_IP_HDR = 5;
  localparam int BTW_RX_DROP_IP_CSUM = 6;
  localparam int BTW_RX_DROP_NO_MATCH = 7;
  localparam int BTW_RX_DROP_FEED_HDR = 8;
  localparam int BTW_RX_DROP_SHORT = 9;
  localparam int BTW_LOT_F_LOT = 0;
  localparam int BTW_LOT_F_ORDER_CAP = 4;
  localparam int BTW_LOT_F_POS_CAP = 5;
  localparam int BTW_LOT_F_INSTRUMENT = 6;
  localparam int BTW_POS_F_R = 0;
  localparam int BTW_POS_F_N = 1;
  localparam int BTW_POS_F_FROZEN = 2;
  localparam int BTW_MEM_OPT = 0;
  localparam int BTW_MEM_POS = 1;
  localparam int BTW_MEM_LOT = 2;
  localparam int BTW_OPT_PART_UNITS = 0;
  localparam int BTW_OPT_PART_INDEX = 1;

  // host accesses in the first cycle after a reset
  localparam int BTW_TB_ACCESS_NONE = 0;
  localparam int BTW_TB_ACCESS_BOTH = 1;
  localparam int BTW_TB_ACCESS_READ = 2;
  localparam int BTW_TB_ACCESS_WRITE = 3;

  // addresses of the directed frame sets
  localparam int unsigned BTW_TB_IP_A = 32'h0A01_0001;
  localparam int unsigned BTW_TB_IP_B = 32'h0A02_0001;
  localparam int unsigned BTW_TB_PORT = 30001;
  localparam int unsigned BTW_TB_SESSION = 32'h5E55_0001;

  `include "btw_tb_stim.svh"
  `include "btw_tb_bfm.svh"
  `include "btw_tb_env.svh"
  `include "btw_tb_tests.svh"
  `include "btw_tb_feed_tests.svh"
  `include "btw_tb_rule_tests.svh"
  `include "btw_tb_window_tests.svh"
  `include "btw_tb_load_tests.svh"
  `include "btw_tb_mem_tests.svh"
  `include "btw_tb_cover_tests.svh"
  `include "btw_tb_meet_tests.svh"

endpackage

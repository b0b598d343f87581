package btw_tcp_tb_pkg;
  import btw_tcp_pkg::*;

  typedef int unsigned btw_tcp_tb_uint_t;
  typedef longint unsigned btw_tcp_tb_ulong_t;

  // reference model
  import "DPI-C" function void tcpm_reset();
  import "DPI-C" function void tcpm_msg_cycle(
    input int valid,
    input int moved,
    input longint unsigned data,
    input int keep,
    input int last,
    input int user,
    input int dest
  );
  import "DPI-C" function void tcpm_open(
    input int conn,
    input int unsigned iss
  );
  import "DPI-C" function void tcpm_takes(
    input int conn,
    input int takes,
    input int mss
  );
  import "DPI-C" function int tcpm_sts_check(
    input int conn,
    input int outcome,
    input int unsigned seq,
    input int length
  );
  import "DPI-C" function int tcpm_sts_pending();
  import "DPI-C" function int tcpm_sts_queued();
  import "DPI-C" function int unsigned tcpm_nxt(input int conn);
  import "DPI-C" function int tcpm_committed(
    input int conn,
    input int unsigned seq
  );
  import "DPI-C" function void tcpm_rx_expect(
    input int conn,
    input int value
  );
  import "DPI-C" function int tcpm_rx_beat(
    input longint unsigned data,
    input int keep,
    input int last,
    input int user,
    input int dest
  );
  import "DPI-C" function int tcpm_rx_delivered(input int conn);
  import "DPI-C" function int unsigned tcpm_count(input int which);
  import "DPI-C" function string tcpm_error_text();

  // venue peer
  import "DPI-C" function void venue_reset();
  import "DPI-C" function void venue_conn(
    input int conn,
    input longint unsigned venue_mac,
    input longint unsigned engine_mac,
    input int tag_enable,
    input int tci,
    input int unsigned venue_ip,
    input int unsigned engine_ip,
    input int venue_port,
    input int engine_port,
    input int unsigned venue_iss,
    input int venue_mss,
    input int window
  );
  import "DPI-C" function void venue_policy(
    input int conn,
    input int ack_every,
    input int ack_delay,
    input int loss_pm,
    input int dup_pm,
    input int reorder_pm,
    input int corrupt_pm,
    input int seed
  );
  import "DPI-C" function void venue_tx_byte(input int value);
  import "DPI-C" function int venue_tx_end(
    input int error_flag,
    input longint first_beat_cycle
  );
  import "DPI-C" function int venue_poll(input longint cycle);
  import "DPI-C" function int venue_rx_byte(input int index);
  import "DPI-C" function int venue_rx_error();
  import "DPI-C" function void venue_rx_done(input longint tlast_cycle);
  import "DPI-C" function void venue_app_send(
    input int conn,
    input int value
  );
  import "DPI-C" function void venue_set_window(
    input int conn,
    input int window
  );
  import "DPI-C" function void venue_fin(input int conn);
  import "DPI-C" function void venue_rst(input int conn);
  import "DPI-C" function void venue_refuse(
    input int conn,
    input int refuse,
    input int bad_ack
  );
  import "DPI-C" function void venue_mute(
    input int conn,
    input int mute
  );
  import "DPI-C" function void venue_segment(
    input int conn,
    input int max_payload
  );
  import "DPI-C" function void venue_overlap(
    input int conn,
    input int count
  );
  import "DPI-C" function void venue_lose(
    input int conn,
    input int unsigned seq
  );
  import "DPI-C" function longint venue_fastrx_worst_cycle(input int conn);
  import "DPI-C" function longint venue_fastrx_event(
    input int conn,
    input int index,
    input int which
  );
  import "DPI-C" function int venue_state(input int conn);
  import "DPI-C" function int venue_stream_len(input int conn);
  import "DPI-C" function int venue_stream_byte(
    input int conn,
    input int index
  );
  import "DPI-C" function int venue_fin_seen(input int conn);
  import "DPI-C" function int unsigned venue_fin_seq(input int conn);
  import "DPI-C" function int venue_stat(
    input int conn,
    input int which
  );
  import "DPI-C" function int venue_errors();
  import "DPI-C" function string venue_error_text();

  // model and venue enumerations
  localparam int TcpmTakesNo = 0;
  localparam int TcpmTakesYes = 1;
  localparam int TcpmTakesRace = 2;

  localparam int VenueClosed = 0;
  localparam int VenueListen = 1;
  localparam int VenueEstablished = 3;
  localparam int VenueCloseWait = 4;

  localparam int VenueStatFramesIn = 0;
  localparam int VenueStatErrorFrames = 1;
  localparam int VenueStatDataFrames = 2;
  localparam int VenueStatRetransFrames = 3;
  localparam int VenueStatDupacksSent = 4;
  localparam int VenueStatFramesOut = 5;
  localparam int VenueStatFastrxMax = 6;
  localparam int VenueStatFastrxCount = 7;
  localparam int VenueStatDroppedIn = 8;

  // counter indices
  localparam int CntMsgCommit = 0;
  localparam int CntMsgAbort = 1;
  localparam int CntMsgRejConn = 2;
  localparam int CntMsgRejLength = 3;
  localparam int CntMsgGrammar = 4;
  localparam int CntMsgLoneAbort = 5;
  localparam int CntTxFrames = 6;
  localparam int CntTxErrorFrames = 7;
  localparam int CntTxRetrans = 8;
  localparam int CntTxCtlFrames = 9;
  localparam int CntRxFrames = 10;
  localparam int CntRxDropMac = 11;
  localparam int CntRxDropIp = 12;
  localparam int CntRxDropTcp = 13;
  localparam int CntRxDropMatch = 14;
  localparam int CntRxDropFifo = 15;
  localparam int CntRxDropSeq = 16;
  localparam int CntBufCorr = 17;
  localparam int CntBufUncorr = 18;

  localparam int StateTakes = 8;

  // message endings and injected grammar errors
  localparam int EndCommit = 0;
  localparam int EndHold = 1;
  localparam int EndAbort = 2;

  localparam int GrammarNone = 0;
  localparam int GrammarShortBeat = 1;
  localparam int GrammarLastKeep = 2;
  localparam int GrammarAfterHold = 3;

  // where a received frame should end, by the testbench's own parse
  localparam int VerdictGood = 0;
  localparam int VerdictMac = 1;
  localparam int VerdictIp = 2;
  localparam int VerdictTcp = 3;

  localparam int unsigned EngineIp = 32'h0A00_0001;
  localparam int unsigned VenueIpBase = 32'h0A00_0100;
  localparam int EnginePortBase = 40000;
  localparam int VenuePortBase = 9000;

  `include "btw_tcp_tb_stim.svh"
  `include "btw_tcp_tb_bfm.svh"
  `include "btw_tcp_tb_env.svh"
  `include "btw_tcp_tb_tests.svh"
  `include "btw_tcp_tb_corner_tests.svh"

endpackage

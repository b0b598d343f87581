package btw_tcp_pkg;

  // connections
  localparam int NumConns = 8;
  localparam int ConnWidth = 3;

  // streams
  localparam int DataWidth = 64;
  localparam int KeepWidth = 8;
  localparam int SeqWidth = 32;
  localparam int WindowWidth = 16;
  localparam int MssWidth = 16;
  localparam int PortWidth = 16;
  localparam int MacAddrWidth = 48;
  localparam int IpAddrWidth = 32;
  localparam int TagWidth = 16;
  localparam int SumWidth = 16;

  // messages
  localparam int MaxMsgBytes = 512;
  localparam int MsgLenWidth = 10;
  localparam int DefaultMss = 536;

  // send buffer: 8 KiB a connection, 16-byte words
  localparam int BufConnBytes = 8192;
  localparam int BufWordBytes = 16;
  localparam int BufConnWords = BufConnBytes / BufWordBytes;
  localparam int BufWords = NumConns * BufConnWords;
  localparam int BufAddrWidth = $clog2(BufWords);
  localparam int BufConnAddrWidth = $clog2(BufConnWords);
  localparam int BufOffsetWidth = $clog2(BufConnBytes);
  localparam int BufDataBits = 8 * BufWordBytes;
  // a first beat waits for a whole message and the gap word
  localparam int BufSpaceNeeded = MaxMsgBytes + BufWordBytes;

  // payload slots in the transmit unit
  localparam int NumSlots = 2;
  localparam int SlotIdWidth = 1;
  localparam int SlotBeats = MaxMsgBytes / 8;
  localparam int SlotIndexWidth = $clog2(SlotBeats);

  // receive delivery FIFO: 2 KiB in 8-byte entries
  localparam int RxFifoEntries = 256;
  localparam int RxFifoCountWidth = $clog2(RxFifoEntries + 1);

  // frame geometry
  localparam int EthHeaderBytes = 14;
  localparam int TagBytes = 4;
  localparam int IpHeaderBytes = 20;
  localparam int TcpHeaderBytes = 20;
  localparam int MssOptionBytes = 4;
  localparam int MinFrameBytes = 60;
  localparam int FrameLenWidth = 14;
  localparam logic [15:0] EtherTypeIpv4 = 16'h0800;
  localparam logic [15:0] EtherTypeTag = 16'h8100;
  localparam logic [7:0] IpProtoTcp = 8'd6;
  localparam logic [7:0] IpTtl = 8'd64;

  // timers
  localparam int TickWidth = 16;
  localparam int RtoWidth = 16;
  localparam int RetryWidth = 8;
  localparam int DupAckThreshold = 3;

  // host port
  localparam int HostAddrWidth = 12;
  localparam int HostDataWidth = 32;
  localparam int EvqDepth = 16;

  // TCP header flag bits
  localparam int FlagFin = 0;
  localparam int FlagSyn = 1;
  localparam int FlagRst = 2;
  localparam int FlagPsh = 3;
  localparam int FlagAck = 4;

  typedef enum logic [3:0] {
    StClosed      = 4'd0,
    StSynSent     = 4'd1,
    StEstablished = 4'd2,
    StFinWait1    = 4'd3,
    StFinWait2    = 4'd4,
    StClosing     = 4'd5,
    StTimeWait    = 4'd6,
    StCloseWait   = 4'd7,
    StLastAck     = 4'd8
  } btw_tcp_state_e;

  // message outcome on msg_sts
  typedef enum logic [2:0] {
    MsgCommit     = 3'd0,
    MsgAbort      = 3'd1,
    MsgRejConn    = 3'd2,
    MsgRejLength  = 3'd3,
    MsgRejGrammar = 3'd4
  } btw_tcp_outcome_e;

  // host commands
  typedef enum logic [1:0] {
    CmdNone  = 2'd0,
    CmdOpen  = 2'd1,
    CmdClose = 2'd2,
    CmdAbort = 2'd3
  } btw_tcp_cmd_e;

  // events
  typedef enum logic [3:0] {
    EvtEstablished = 4'd1,
    EvtClosed      = 4'd2,
    EvtPeerFin     = 4'd3,
    EvtSynRefused  = 4'd4
  } btw_tcp_evt_code_e;

  typedef enum logic [3:0] {
    CloseNormal     = 4'd0,
    CloseRstIn      = 4'd1,
    CloseRetryLimit = 4'd2,
    CloseBufError   = 4'd3,
    CloseHostAbort  = 4'd4
  } btw_tcp_close_reason_e;

  typedef struct packed {
    btw_tcp_evt_code_e code;
    logic [ConnWidth-1:0] conn;
    logic [3:0] reason;
    logic [SeqWidth-1:0] value;
  } btw_tcp_event_t;

  // requests from the connection unit to the message unit, which owns NXT
  typedef enum logic [1:0] {
    StopClose  = 2'd0,
    StopAbort  = 2'd1,
    StopClosed = 2'd2
  } btw_tcp_stop_e;

  // resend request kinds
  typedef enum logic [1:0] {
    ResendNew     = 2'd0,
    ResendRetrans = 2'd1,
    ResendProbe   = 2'd2
  } btw_tcp_resend_e;

  // control frames
  typedef enum logic [2:0] {
    CtlSyn    = 3'd0,
    CtlFin    = 3'd1,
    CtlRst    = 3'd2,
    CtlRstAck = 3'd3,
    CtlAck    = 3'd4
  } btw_tcp_ctl_e;

  // what a payload slot carries
  typedef enum logic [1:0] {
    SlotMessage = 2'd0,
    SlotNew     = 2'd1,
    SlotRetrans = 2'd2,
    SlotProbe   = 2'd3
  } btw_tcp_slot_kind_e;

  // classified segment from the receive unit
  typedef enum logic [2:0] {
    SegSynAck     = 3'd0,
    SegAck        = 3'd1,
    SegInOrder    = 3'd2,
    SegOutOfOrder = 3'd3,
    SegRst        = 3'd4,
    SegBadAck     = 3'd5,
    SegOther      = 3'd6
  } btw_tcp_seg_kind_e;

  typedef struct packed {
    btw_tcp_seg_kind_e kind;
    logic [ConnWidth-1:0] conn;
    logic [5:0] flags;
    logic [SeqWidth-1:0] seq;
    logic [SeqWidth-1:0] ack;
    logic [WindowWidth-1:0] window;
    logic [MsgLenWidth+1:0] length;
    logic fin_accepted;
    logic mss_present;
    logic [MssWidth-1:0] mss;
  } btw_tcp_seg_t;

  // per-connection configuration, written by the host while CLOSED
  typedef struct packed {
    logic [MacAddrWidth-1:0] local_mac;
    logic [MacAddrWidth-1:0] remote_mac;
    logic tag_enable;
    logic [TagWidth-1:0] tag_tci;
    logic [IpAddrWidth-1:0] local_ip;
    logic [IpAddrWidth-1:0] remote_ip;
    logic [PortWidth-1:0] local_port;
    logic [PortWidth-1:0] remote_port;
    logic [SeqWidth-1:0] iss;
    logic [WindowWidth-1:0] rcv_window;
    logic [MssWidth-1:0] local_mss;
    logic [RtoWidth-1:0] rto_init;
    logic [RtoWidth-1:0] rto_max;
    logic [RetryWidth-1:0] retry_limit;
    logic [RtoWidth-1:0] time_wait;
  } btw_tcp_conn_cfg_t;

  // counter increments, one pulse each
  typedef struct packed {
    logic msg_commit;
    logic msg_abort;
    logic msg_rej_conn;
    logic msg_rej_length;
    logic msg_grammar;
    logic msg_lone_abort;
    logic tx_frames;
    logic tx_error_frames;
    logic tx_retrans;
    logic tx_ctl_frames;
    logic rx_frames;
    logic rx_drop_mac;
    logic rx_drop_ip;
    logic rx_drop_tcp;
    logic rx_drop_match;
    logic rx_drop_fifo;
    logic rx_drop_seq;
    logic buf_corr;
    logic buf_uncorr;
  } btw_tcp_count_t;

  localparam int NumCounters = $bits(btw_tcp_count_t);

  // register map, byte addresses
  localparam logic [HostAddrWidth-1:0] RegId = 12'h000;
  localparam logic [HostAddrWidth-1:0] RegStatus = 12'h004;
  localparam logic [HostAddrWidth-1:0] RegTick = 12'h008;
  localparam logic [HostAddrWidth-1:0] RegMaxFrame = 12'h00C;
  localparam logic [HostAddrWidth-1:0] RegIrqEnable = 12'h010;
  localparam logic [HostAddrWidth-1:0] RegCommand = 12'h014;
  localparam logic [HostAddrWidth-1:0] RegEvtHead = 12'h018;
  localparam logic [HostAddrWidth-1:0] RegEvtValue = 12'h01C;
  localparam logic [HostAddrWidth-1:0] RegEvtPop = 12'h020;
  localparam logic [HostAddrWidth-1:0] RegCounterBase = 12'h100;
  localparam logic [HostAddrWidth-1:0] RegConnBase = 12'h400;
  localparam int ConnStride = 'h80;

  // per-connection offsets
  localparam logic [6:0] ConnLocalMacHi = 7'h00;
  localparam logic [6:0] ConnLocalMacLo = 7'h04;
  localparam logic [6:0] ConnRemoteMacHi = 7'h08;
  localparam logic [6:0] ConnRemoteMacLo = 7'h0C;
  localparam logic [6:0] ConnTag = 7'h10;
  localparam logic [6:0] ConnLocalIp = 7'h14;
  localparam logic [6:0] ConnRemoteIp = 7'h18;
  localparam logic [6:0] ConnPorts = 7'h1C;
  localparam logic [6:0] ConnIss = 7'h20;
  localparam logic [6:0] ConnWindow = 7'h24;
  localparam logic [6:0] ConnRto = 7'h28;
  localparam logic [6:0] ConnRetry = 7'h2C;
  localparam logic [6:0] ConnState = 7'h40;
  localparam logic [6:0] ConnSndUna = 7'h44;
  localparam logic [6:0] ConnSndMax = 7'h48;
  localparam logic [6:0] ConnSndSch = 7'h4C;
  localparam logic [6:0] ConnSndNxt = 7'h50;
  localparam logic [6:0] ConnSndSpec = 7'h54;
  localparam logic [6:0] ConnSndWnd = 7'h58;
  localparam logic [6:0] ConnRcvNxt = 7'h5C;
  localparam logic [6:0] ConnRetries = 7'h60;

  localparam logic [31:0] IdValue = 32'h4254_5443;

  // sequence comparisons modulo 2^32
  function automatic logic seq_lt(input logic [SeqWidth-1:0] a, input logic [SeqWidth-1:0] b);
    logic [SeqWidth-1:0] diff;
    diff = a - b;
    return diff[SeqWidth-1];
  endfunction

  function automatic logic seq_le(input logic [SeqWidth-1:0] a, input logic [SeqWidth-1:0] b);
    return !seq_lt(b, a);
  endfunction

endpackage

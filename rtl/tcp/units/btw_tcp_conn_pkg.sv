package btw_tcp_conn_pkg;
  import btw_tcp_pkg::*;

  localparam int DupCountWidth = 2;
  localparam int OwedWidth = 4;
  localparam int EvtQueueDepth = 4;

  // segment summary with its comparisons, one cycle after seg_if
  typedef struct packed {
    logic valid;
    logic [ConnWidth-1:0] conn;
    btw_tcp_seg_kind_e kind;
    logic syn;
    logic ack_flag;
    logic fin_accepted;
    logic [SeqWidth-1:0] seq;
    logic [SeqWidth-1:0] ack;
    logic [WindowWidth-1:0] window;
    logic [MssWidth-1:0] mss;
    logic [SeqWidth-1:0] max;
    logic ack_above_una;
    logic ack_at_una;
    logic ack_beyond_sent;
    logic ack_of_fin;
    logic window_newer;
    logic window_same;
    logic data_unacked;
    logic recovery_reached;
  } btw_tcp_seg_eval_t;

  // what an applied segment does to its connection
  typedef struct packed {
    logic valid;
    logic [ConnWidth-1:0] conn;
    logic state_write;
    btw_tcp_state_e state;
    logic una_write;
    logic window_write;
    logic mss_write;
    logic dup_write;
    logic [DupCountWidth-1:0] dup_count;
    logic recovery_write;
    logic in_recovery;
    logic retrans;
    logic timer_restart;
    logic time_wait_start;
    logic ctl_ack;
    logic rst_refused;
    logic close;
    btw_tcp_close_reason_e reason;
    logic estab;
    logic evt_valid;
    btw_tcp_event_t evt;
    logic [SeqWidth-1:0] seq;
    logic [SeqWidth-1:0] ack;
    logic [WindowWidth-1:0] window;
    logic [MssWidth-1:0] mss;
    logic [SeqWidth-1:0] max;
  } btw_tcp_seg_act_t;

  // outcome of one connection's timer visit
  typedef struct packed {
    logic valid;
    logic [ConnWidth-1:0] conn;
    logic [OwedWidth-1:0] ticks_used;
    logic timer_run;
    logic [RtoWidth-1:0] timer_count;
    logic [RtoWidth-1:0] rto;
    logic [RetryWidth-1:0] retries;
    logic retrans;
    logic probe;
    logic ctl_syn;
    logic ctl_fin;
    logic fin_asked;
    logic close;
    btw_tcp_close_reason_e reason;
    logic rst;
    btw_tcp_ctl_e rst_kind;
    logic [SeqWidth-1:0] rst_seq;
  } btw_tcp_sweep_act_t;

  // states that have acknowledged the venue's SYN
  function automatic logic synchronized(input btw_tcp_state_e state);
    return state != StClosed && state != StSynSent;
  endfunction

  // states in which the FIN is requested and not yet acknowledged
  function automatic logic fin_state(input btw_tcp_state_e state);
    return state == StFinWait1 || state == StClosing || state == StLastAck;
  endfunction

endpackage

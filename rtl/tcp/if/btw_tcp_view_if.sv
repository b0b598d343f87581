// Per-connection state, each field driven by the unit that owns it and read
// by the others. A request between units is a counter that the requester
// owns, compared with one that the server owns.
interface btw_tcp_view_if;
  import btw_tcp_pkg::*;

  // message unit
  logic [NumConns-1:0][SeqWidth-1:0] nxt;
  logic [NumConns-1:0][SeqWidth-1:0] spec;
  logic [NumConns-1:0] takes;

  // transmit unit
  logic [NumConns-1:0][SeqWidth-1:0] sch;
  logic [NumConns-1:0][SeqWidth-1:0] max;
  logic [NumConns-1:0] msg_pending;
  logic [NumConns-1:0][3:0] ack_sent;

  // connection unit
  logic [NumConns-1:0][SeqWidth-1:0] una;
  logic [NumConns-1:0][WindowWidth-1:0] snd_wnd;
  logic [NumConns-1:0][MssWidth-1:0] mss;
  btw_tcp_state_e [NumConns-1:0] state;
  logic [NumConns-1:0][RetryWidth-1:0] retries;
  logic open_valid;
  logic [ConnWidth-1:0] open_conn;
  logic estab_valid;
  logic [ConnWidth-1:0] estab_conn;

  // receive unit
  logic [NumConns-1:0][SeqWidth-1:0] rcv_nxt;
  logic [NumConns-1:0][3:0] ack_req;

  // control unit
  btw_tcp_conn_cfg_t [NumConns-1:0] cfg;
  logic tick;
  logic [FrameLenWidth-1:0] max_frame;

  modport msg_in(
      output nxt,
      output spec,
      output takes,
      input una,
      input mss,
      input open_valid,
      input open_conn,
      input estab_valid,
      input estab_conn,
      input cfg
  );

  modport tx(
      output sch,
      output max,
      output msg_pending,
      output ack_sent,
      input takes,
      input una,
      input snd_wnd,
      input state,
      input open_valid,
      input open_conn,
      input rcv_nxt,
      input ack_req,
      input cfg,
      input max_frame
  );

  modport conn(
      output una,
      output snd_wnd,
      output mss,
      output state,
      output retries,
      output open_valid,
      output open_conn,
      output estab_valid,
      output estab_conn,
      input nxt,
      input sch,
      input max,
      input msg_pending,
      input rcv_nxt,
      input cfg,
      input tick
  );

  modport rx(
      output rcv_nxt,
      output ack_req,
      input state,
      input open_valid,
      input open_conn,
      input cfg
  );

  modport ctrl(
      output cfg,
      output tick,
      output max_frame,
      input nxt,
      input spec,
      input takes,
      input sch,
      input max,
      input una,
      input snd_wnd,
      input mss,
      input state,
      input retries,
      input rcv_nxt
  );

  // bound checkers see every field
  modport chk(
      input nxt,
      input spec,
      input takes,
      input sch,
      input max,
      input msg_pending,
      input ack_sent,
      input una,
      input snd_wnd,
      input mss,
      input state,
      input retries,
      input open_valid,
      input open_conn,
      input estab_valid,
      input estab_conn,
      input rcv_nxt,
      input ack_req,
      input cfg,
      input tick,
      input max_frame
  );
endinterface

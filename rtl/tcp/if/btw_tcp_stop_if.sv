// Close, abort and every move to CLOSED go through the message unit, which
// owns NXT. It stops taking messages for the connection in the cycle it takes
// the request and answers with the final NXT.
interface btw_tcp_stop_if;
  import btw_tcp_pkg::*;

  logic valid;
  logic ready;
  btw_tcp_stop_e kind;
  logic [ConnWidth-1:0] conn_id;

  logic done;
  logic [ConnWidth-1:0] done_conn;
  logic [SeqWidth-1:0] done_nxt;

  modport conn(
      output valid,
      output kind,
      output conn_id,
      input ready,
      input done,
      input done_conn,
      input done_nxt
  );
  modport msg_in(
      input valid,
      input kind,
      input conn_id,
      output ready,
      output done,
      output done_conn,
      output done_nxt
  );
endinterface

// Control frame requests from the connection unit to the transmit unit. The
// request is taken when the frame is queued, and sent reports its last beat.
interface btw_tcp_ctl_if;
  import btw_tcp_pkg::*;

  logic valid;
  logic ready;
  btw_tcp_ctl_e kind;
  logic [ConnWidth-1:0] conn_id;
  logic [SeqWidth-1:0] seq;

  logic sent;
  logic [ConnWidth-1:0] sent_conn;

  modport conn(
      output valid,
      output kind,
      output conn_id,
      output seq,
      input ready,
      input sent,
      input sent_conn
  );
  modport tx(
      input valid,
      input kind,
      input conn_id,
      input seq,
      output ready,
      output sent,
      output sent_conn
  );
endinterface

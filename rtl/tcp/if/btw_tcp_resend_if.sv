// Resend requests from the connection unit to the send buffer, which reads
// the bytes into a payload slot, and the buffer's report of an uncorrectable
// word.
interface btw_tcp_resend_if;
  import btw_tcp_pkg::*;

  logic valid;
  logic ready;
  btw_tcp_resend_e kind;
  logic [ConnWidth-1:0] conn_id;
  logic [SeqWidth-1:0] seq;
  logic [MsgLenWidth-1:0] length;

  logic error;
  logic [ConnWidth-1:0] error_conn;

  modport conn(
      output valid,
      output kind,
      output conn_id,
      output seq,
      output length,
      input ready,
      input error,
      input error_conn
  );

  modport sndbuf(
      input valid,
      input kind,
      input conn_id,
      input seq,
      input length,
      output ready,
      output error,
      output error_conn
  );
endinterface

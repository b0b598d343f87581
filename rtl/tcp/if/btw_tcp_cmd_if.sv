// Host commands, one cycle each. accept answers in the same cycle and sets
// the write response.
interface btw_tcp_cmd_if;
  import btw_tcp_pkg::*;

  logic valid;
  btw_tcp_cmd_e cmd;
  logic [ConnWidth-1:0] conn_id;
  logic accept;

  modport ctrl(output valid, output cmd, output conn_id, input accept);
  modport conn(input valid, input cmd, input conn_id, output accept);
endinterface

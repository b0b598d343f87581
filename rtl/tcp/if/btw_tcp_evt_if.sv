interface btw_tcp_evt_if;
  import btw_tcp_pkg::*;

  logic valid;
  btw_tcp_event_t event_data;

  modport src(output valid, output event_data);
  modport ctrl(input valid, input event_data);
endinterface

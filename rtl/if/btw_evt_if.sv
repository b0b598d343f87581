interface btw_evt_if;
  import btw_pkg::*;

  logic       valid;
  btw_event_t event_data;

  modport src(output valid, output event_data);
  modport ctrl(input valid, input event_data);
endinterface

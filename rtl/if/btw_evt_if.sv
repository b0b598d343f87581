interface btw_evt_if;
  import btw_pkg::*;

  logic       valid;
  btw_event_t event_data;
  // driven only by a source that buffers its events
  // verilator lint_off UNUSEDSIGNAL
  logic       overflow;
  // verilator lint_on UNUSEDSIGNAL

  modport src(output valid, output event_data);
  modport ctrl(input valid, input event_data);

  // a source that buffers its events reports the one it could not keep
  modport buffered_src(output valid, output event_data, output overflow);
  modport buffered_ctrl(input valid, input event_data, input overflow);
endinterface

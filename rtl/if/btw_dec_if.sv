interface btw_dec_if;
  import btw_pkg::*;

  logic          valid;
  btw_decision_t decision;
  logic          inflight_busy;
  logic          inflight_set;
  btw_inflight_t inflight;

  modport lot(
      output valid,
      output decision,
      output inflight_busy,
      input inflight_set,
      input inflight
  );
  modport queue(
      input valid,
      input decision,
      input inflight_busy,
      output inflight_set,
      output inflight
  );
endinterface

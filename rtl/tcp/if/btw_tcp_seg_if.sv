// One classified summary per received segment with a good verdict.
interface btw_tcp_seg_if;
  import btw_tcp_pkg::*;

  logic valid;
  btw_tcp_seg_t seg;

  modport rx(output valid, output seg);
  modport conn(input valid, input seg);
endinterface

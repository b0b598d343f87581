module btw_tcp_conn
  import btw_tcp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    btw_tcp_view_if.conn   view,
    btw_tcp_seg_if.conn    seg,
    btw_tcp_resend_if.conn resend,
    btw_tcp_ctl_if.conn    ctl,
    btw_tcp_stop_if.conn   stop,
    btw_tcp_cmd_if.conn    cmd,
    btw_tcp_evt_if.src     evt
);
endmodule

module btw_tcp_sndbuf
  import btw_tcp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    btw_tcp_bufwr_if.sink    bufwr,
    btw_tcp_resend_if.sndbuf resend,
    btw_tcp_slot_if.writer   slot,
    output btw_tcp_count_t   count
);
endmodule

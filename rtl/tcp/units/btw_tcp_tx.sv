module btw_tcp_tx
  import btw_tcp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic [DataWidth-1:0] mac_tx_tdata,
    output logic [KeepWidth-1:0] mac_tx_tkeep,
    output logic                 mac_tx_tvalid,
    input  logic                 mac_tx_tready,
    output logic                 mac_tx_tlast,
    output logic                 mac_tx_tuser,

    btw_tcp_view_if.tx     view,
    btw_tcp_slot_if.tx     slot_msg,
    btw_tcp_slot_if.tx     slot_resend,
    btw_tcp_ctl_if.tx      ctl,
    output btw_tcp_count_t count
);
endmodule

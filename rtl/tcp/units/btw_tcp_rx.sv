module btw_tcp_rx
  import btw_tcp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [DataWidth-1:0] mac_rx_tdata,
    input  logic [KeepWidth-1:0] mac_rx_tkeep,
    input  logic                 mac_rx_tvalid,
    output logic                 mac_rx_tready,
    input  logic                 mac_rx_tlast,
    input  logic                 mac_rx_tuser,

    output logic [DataWidth-1:0] m_rx_tdata,
    output logic [KeepWidth-1:0] m_rx_tkeep,
    output logic                 m_rx_tvalid,
    input  logic                 m_rx_tready,
    output logic                 m_rx_tlast,
    output logic                 m_rx_tuser,
    output logic [ConnWidth-1:0] m_rx_tdest,

    btw_tcp_view_if.rx     view,
    btw_tcp_seg_if.rx      seg,
    output btw_tcp_count_t count
);
endmodule

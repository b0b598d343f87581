module btw_tcp_top
  import btw_tcp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [DataWidth-1:0] s_msg_tdata,
    input  logic [KeepWidth-1:0] s_msg_tkeep,
    input  logic                 s_msg_tvalid,
    output logic                 s_msg_tready,
    input  logic                 s_msg_tlast,
    input  logic [          1:0] s_msg_tuser,
    input  logic [ConnWidth-1:0] s_msg_tdest,

    output logic                             msg_sts_valid,
    output logic             [ConnWidth-1:0] msg_sts_conn,
    output btw_tcp_outcome_e                 msg_sts_outcome,
    output logic             [ SeqWidth-1:0] msg_sts_seq,
    output logic             [MsgLenWidth:0] msg_sts_length,

    output logic [NumConns-1:0] conn_ready,

    output logic [DataWidth-1:0] mac_tx_tdata,
    output logic [KeepWidth-1:0] mac_tx_tkeep,
    output logic                 mac_tx_tvalid,
    input  logic                 mac_tx_tready,
    output logic                 mac_tx_tlast,
    output logic                 mac_tx_tuser,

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

    input  logic [  HostAddrWidth-1:0] s_axil_awaddr,
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [  HostDataWidth-1:0] s_axil_wdata,
    input  logic [HostDataWidth/8-1:0] s_axil_wstrb,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    output logic [                1:0] s_axil_bresp,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    input  logic [  HostAddrWidth-1:0] s_axil_araddr,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    output logic [  HostDataWidth-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,

    output logic irq
);

  // unit connections
  btw_tcp_view_if view ();
  btw_tcp_slot_if slot_msg ();
  btw_tcp_slot_if slot_resend ();
  btw_tcp_bufwr_if bufwr ();
  btw_tcp_resend_if resend ();
  btw_tcp_ctl_if ctl ();
  btw_tcp_seg_if seg_link ();
  btw_tcp_stop_if stop ();
  btw_tcp_cmd_if cmd_link ();
  btw_tcp_evt_if evt ();

  btw_tcp_count_t count_msg_in;
  btw_tcp_count_t count_sndbuf;
  btw_tcp_count_t count_tx;
  btw_tcp_count_t count_rx;
  btw_tcp_count_t count_all;

  assign count_all = count_msg_in | count_sndbuf | count_tx | count_rx;

  // units
  btw_tcp_msg_in u_msg_in (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_msg_tdata    (s_msg_tdata),
      .s_msg_tkeep    (s_msg_tkeep),
      .s_msg_tvalid   (s_msg_tvalid),
      .s_msg_tready   (s_msg_tready),
      .s_msg_tlast    (s_msg_tlast),
      .s_msg_tuser    (s_msg_tuser),
      .s_msg_tdest    (s_msg_tdest),
      .msg_sts_valid  (msg_sts_valid),
      .msg_sts_conn   (msg_sts_conn),
      .msg_sts_outcome(msg_sts_outcome),
      .msg_sts_seq    (msg_sts_seq),
      .msg_sts_length (msg_sts_length),
      .conn_ready     (conn_ready),
      .view           (view.msg_in),
      .slot           (slot_msg.writer),
      .bufwr          (bufwr.src),
      .stop           (stop.msg_in),
      .count          (count_msg_in)
  );

  btw_tcp_sndbuf u_sndbuf (
      .clk   (clk),
      .rst_n (rst_n),
      .bufwr (bufwr.sink),
      .resend(resend.sndbuf),
      .slot  (slot_resend.writer),
      .count (count_sndbuf)
  );

  btw_tcp_tx u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .mac_tx_tdata (mac_tx_tdata),
      .mac_tx_tkeep (mac_tx_tkeep),
      .mac_tx_tvalid(mac_tx_tvalid),
      .mac_tx_tready(mac_tx_tready),
      .mac_tx_tlast (mac_tx_tlast),
      .mac_tx_tuser (mac_tx_tuser),
      .view         (view.tx),
      .slot_msg     (slot_msg.tx),
      .slot_resend  (slot_resend.tx),
      .ctl          (ctl.tx),
      .count        (count_tx)
  );

  btw_tcp_rx u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .mac_rx_tdata (mac_rx_tdata),
      .mac_rx_tkeep (mac_rx_tkeep),
      .mac_rx_tvalid(mac_rx_tvalid),
      .mac_rx_tready(mac_rx_tready),
      .mac_rx_tlast (mac_rx_tlast),
      .mac_rx_tuser (mac_rx_tuser),
      .m_rx_tdata   (m_rx_tdata),
      .m_rx_tkeep   (m_rx_tkeep),
      .m_rx_tvalid  (m_rx_tvalid),
      .m_rx_tready  (m_rx_tready),
      .m_rx_tlast   (m_rx_tlast),
      .m_rx_tuser   (m_rx_tuser),
      .m_rx_tdest   (m_rx_tdest),
      .view         (view.rx),
      .seg          (seg_link.rx),
      .count        (count_rx)
  );

  btw_tcp_conn u_conn (
      .clk   (clk),
      .rst_n (rst_n),
      .view  (view.conn),
      .seg   (seg_link.conn),
      .resend(resend.conn),
      .ctl   (ctl.conn),
      .stop  (stop.conn),
      .cmd   (cmd_link.conn),
      .evt   (evt.src)
  );

  btw_tcp_ctrl u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq),
      .view          (view.ctrl),
      .cmd           (cmd_link.ctrl),
      .evt           (evt.ctrl),
      .count         (count_all)
  );

endmodule

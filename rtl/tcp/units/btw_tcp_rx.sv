module btw_tcp_rx
  import btw_tcp_pkg::*;
  import btw_tcp_rx_pkg::*;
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

  btw_tcp_rx_beat_t            beat;
  btw_tcp_rx_head_t            head;
  btw_tcp_rx_mark_t            mark;
  logic                        mss_found;
  logic [        MssWidth-1:0] mss;
  logic [RxFifoCountWidth-1:0] fifo_free;
  btw_tcp_rx_plan_t            plan;
  logic                        verdict_good;
  logic                        push;
  btw_tcp_rx_entry_t           push_entry;

  btw_tcp_rx_parse u_parse (
      .clk          (clk),
      .rst_n        (rst_n),
      .mac_rx_tdata (mac_rx_tdata),
      .mac_rx_tkeep (mac_rx_tkeep),
      .mac_rx_tvalid(mac_rx_tvalid),
      .mac_rx_tready(mac_rx_tready),
      .mac_rx_tlast (mac_rx_tlast),
      .mac_rx_tuser (mac_rx_tuser),
      .cfg          (view.cfg),
      .state        (view.state),
      .rcv_nxt      (view.rcv_nxt),
      .fifo_free    (fifo_free),
      .beat         (beat),
      .head         (head),
      .mark         (mark),
      .mss_found    (mss_found),
      .mss          (mss)
  );

  btw_tcp_rx_seq u_seq (
      .clk         (clk),
      .rst_n       (rst_n),
      .head        (head),
      .mark        (mark),
      .mss_found   (mss_found),
      .mss         (mss),
      .cfg         (view.cfg),
      .open_valid  (view.open_valid),
      .open_conn   (view.open_conn),
      .rcv_nxt     (view.rcv_nxt),
      .ack_req     (view.ack_req),
      .seg_valid   (seg.valid),
      .seg         (seg.seg),
      .plan        (plan),
      .verdict_good(verdict_good),
      .count       (count)
  );

  btw_tcp_rx_deliver u_deliver (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat        (beat),
      .plan        (plan),
      .verdict_good(verdict_good),
      .push        (push),
      .push_entry  (push_entry)
  );

  btw_tcp_rx_fifo u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push),
      .push_entry (push_entry),
      .free       (fifo_free),
      .m_rx_tdata (m_rx_tdata),
      .m_rx_tkeep (m_rx_tkeep),
      .m_rx_tvalid(m_rx_tvalid),
      .m_rx_tready(m_rx_tready),
      .m_rx_tlast (m_rx_tlast),
      .m_rx_tuser (m_rx_tuser),
      .m_rx_tdest (m_rx_tdest)
  );

endmodule

bind btw_tcp_rx_fifo btw_tcp_rx_fifo_chk u_rx_fifo_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .push       (push),
    .push_entry (push_entry),
    .free       (free),
    .m_rx_tdata (m_rx_tdata),
    .m_rx_tkeep (m_rx_tkeep),
    .m_rx_tvalid(m_rx_tvalid),
    .m_rx_tready(m_rx_tready),
    .m_rx_tlast (m_rx_tlast),
    .m_rx_tuser (m_rx_tuser),
    .m_rx_tdest (m_rx_tdest),
    .wr_ptr     (wr_ptr),
    .rd_ptr     (rd_ptr)
);

bind btw_tcp_top btw_tcp_top_chk u_top_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .una          (view.una),
    .max          (view.max),
    .sch          (view.sch),
    .nxt          (view.nxt),
    .spec         (view.spec),
    .state        (view.state),
    .open_valid   (view.open_valid),
    .open_conn    (view.open_conn),
    .resend_valid (resend.valid),
    .resend_ready (resend.ready),
    .resend_kind  (resend.kind),
    .resend_conn  (resend.conn_id),
    .mac_tx_tvalid(mac_tx_tvalid),
    .mac_tx_tready(mac_tx_tready),
    .mac_tx_tlast (mac_tx_tlast)
);

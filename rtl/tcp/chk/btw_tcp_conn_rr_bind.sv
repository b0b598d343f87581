bind btw_tcp_conn_rr btw_tcp_conn_rr_chk #(
    .Width(Width)
) u_conn_rr_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .advance(advance),
    .found  (found),
    .grant  (grant)
);

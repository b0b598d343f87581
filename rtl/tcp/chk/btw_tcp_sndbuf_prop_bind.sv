bind btw_tcp_sndbuf btw_tcp_sndbuf_prop_chk u_sndbuf_prop_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .bufwr_valid(bufwr.valid),
    .bufwr_ready(bufwr.ready),
    .bufwr_addr (bufwr.addr),
    .bufwr_data (bufwr.data),
    .ram_en     (ram_en),
    .ram_write  (write_phase),
    .ram_addr   (ram_addr),
    .ram_wdata  (write_code)
);

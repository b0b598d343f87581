rtl/common/btw_fifo_bind.sv
rtl/common/btw_fifo_chk.sv
rtl/tcp/chk/btw_tcp_top_bind.sv
rtl/tcp/chk/btw_tcp_top_chk.sv
rtl/tcp/chk/btw_tcp_conn_chk.sv
rtl/tcp/chk/btw_tcp_conn_bind.sv
rtl/tcp/chk/btw_tcp_rx_chk.sv
rtl/tcp/chk/btw_tcp_rx_bind.sv
rtl/tcp/chk/btw_tcp_sndbuf_chk.sv
rtl/tcp/chk/btw_tcp_sndbuf_bind.sv
rtl/tcp/chk/btw_tcp_ctrl_chk.sv
rtl/tcp/chk/btw_tcp_ctrl_bind.sv
rtl/tcp/chk/btw_tcp_tx_chk.sv
rtl/tcp/chk/btw_tcp_tx_bind.sv
rtl/tcp/chk/btw_tcp_msg_in_chk.sv
rtl/tcp/chk/btw_tcp_msg_in_bind.sv
rtl/tcp/chk/btw_tcp_rx_fifo_chk.sv
rtl/tcp/chk/btw_tcp_rx_fifo_bind.sv
rtl/tcp/chk/btw_tcp_conn_rr_chk.sv
rtl/tcp/chk/btw_tcp_conn_rr_bind.sv
rtl/tcp/chk/btw_tcp_sndbuf_prop_chk.sv
rtl/tcp/chk/btw_tcp_sndbuf_prop_bind.sv
rtl/tcp/chk/btw_tcp_tx_slots_chk.sv
rtl/tcp/chk/btw_tcp_tx_slots_bind.sv

rtl/tcp/btw_tcp_pkg.sv
rtl/tcp/if/btw_tcp_view_if.sv
rtl/tcp/if/btw_tcp_slot_if.sv
rtl/tcp/if/btw_tcp_bufwr_if.sv
rtl/tcp/if/btw_tcp_resend_if.sv
rtl/tcp/if/btw_tcp_ctl_if.sv
rtl/tcp/if/btw_tcp_seg_if.sv
rtl/tcp/if/btw_tcp_stop_if.sv
rtl/tcp/if/btw_tcp_cmd_if.sv
rtl/tcp/if/btw_tcp_evt_if.sv
rtl/common/btw_fifo.sv
rtl/common/btw_ram_1r1w.sv
rtl/common/btw_ram_sp.sv
rtl/common/btw_secded_dec.sv
rtl/common/btw_secded_enc.sv
rtl/tcp/units/btw_tcp_msg_wr.sv
rtl/tcp/units/btw_tcp_msg_in.sv
rtl/tcp/units/btw_tcp_sndbuf.sv
rtl/tcp/units/btw_tcp_tx_csum.sv
rtl/tcp/units/btw_tcp_tx_slots.sv
rtl/tcp/units/btw_tcp_tx_sched.sv
rtl/tcp/units/btw_tcp_tx_frame.sv
rtl/tcp/units/btw_tcp_tx.sv
rtl/tcp/units/btw_tcp_rx_pkg.sv
rtl/tcp/units/btw_tcp_rx_opt.sv
rtl/tcp/units/btw_tcp_rx_parse.sv
rtl/tcp/units/btw_tcp_rx_seq.sv
rtl/tcp/units/btw_tcp_rx_deliver.sv
rtl/tcp/units/btw_tcp_rx_fifo.sv
rtl/tcp/units/btw_tcp_rx.sv
rtl/tcp/units/btw_tcp_conn_pkg.sv
rtl/tcp/units/btw_tcp_conn_rr.sv
rtl/tcp/units/btw_tcp_conn_seg.sv
rtl/tcp/units/btw_tcp_conn_sweep.sv
rtl/tcp/units/btw_tcp_conn_resend.sv
rtl/tcp/units/btw_tcp_conn_out.sv
rtl/tcp/units/btw_tcp_conn.sv
rtl/tcp/units/btw_tcp_ctrl_regs.sv
rtl/tcp/units/btw_tcp_ctrl.sv
rtl/tcp/btw_tcp_top.sv

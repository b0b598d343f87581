--timescale 1ns/1ps
rtl/tcp/btw_tcp_pkg.sv
rtl/tcp/if/btw_tcp_view_if.sv
rtl/tcp/if/btw_tcp_resend_if.sv
rtl/tcp/if/btw_tcp_ctl_if.sv
rtl/tcp/if/btw_tcp_seg_if.sv
rtl/tcp/if/btw_tcp_stop_if.sv
rtl/tcp/if/btw_tcp_cmd_if.sv
rtl/tcp/if/btw_tcp_evt_if.sv
rtl/common/btw_fifo.sv
rtl/tcp/units/btw_tcp_conn_pkg.sv
rtl/tcp/units/btw_tcp_conn_rr.sv
rtl/tcp/units/btw_tcp_conn_seg.sv
rtl/tcp/units/btw_tcp_conn_sweep.sv
rtl/tcp/units/btw_tcp_conn_resend.sv
rtl/tcp/units/btw_tcp_conn_out.sv
rtl/tcp/units/btw_tcp_conn.sv
rtl/common/btw_fifo_chk.sv
rtl/common/btw_fifo_bind.sv
rtl/tcp/chk/btw_tcp_conn_chk.sv
rtl/tcp/chk/btw_tcp_conn_bind.sv
dv/tcp/unit/conn/btw_tcp_conn_tb.sv

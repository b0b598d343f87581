--timescale 1ns/1ps
rtl/tcp/btw_tcp_pkg.sv
rtl/tcp/if/btw_tcp_view_if.sv
rtl/tcp/if/btw_tcp_slot_if.sv
rtl/tcp/if/btw_tcp_bufwr_if.sv
rtl/tcp/if/btw_tcp_stop_if.sv
rtl/tcp/units/btw_tcp_msg_wr.sv
rtl/tcp/units/btw_tcp_msg_in.sv
rtl/tcp/chk/btw_tcp_msg_in_chk.sv
rtl/tcp/chk/btw_tcp_msg_in_bind.sv
dv/tcp/unit/msg_in/btw_tcp_msg_in_tb.sv

--timescale 1ns/1ps
rtl/tcp/btw_tcp_pkg.sv
rtl/tcp/if/btw_tcp_view_if.sv
rtl/tcp/if/btw_tcp_cmd_if.sv
rtl/tcp/if/btw_tcp_evt_if.sv
rtl/common/btw_fifo.sv
rtl/tcp/units/btw_tcp_ctrl_regs.sv
rtl/tcp/units/btw_tcp_ctrl.sv
rtl/common/btw_fifo_chk.sv
rtl/common/btw_fifo_bind.sv
rtl/tcp/chk/btw_tcp_ctrl_chk.sv
rtl/tcp/chk/btw_tcp_ctrl_bind.sv
dv/tcp/unit/ctrl/btw_tcp_ctrl_tb.sv

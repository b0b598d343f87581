--timescale 1ns/1ps
rtl/tcp/btw_tcp_pkg.sv
rtl/tcp/if/btw_tcp_bufwr_if.sv
rtl/tcp/if/btw_tcp_resend_if.sv
rtl/tcp/if/btw_tcp_slot_if.sv
rtl/common/btw_secded_enc.sv
rtl/common/btw_secded_dec.sv
rtl/common/btw_ram_sp.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_128x64.sv
rtl/tcp/units/btw_tcp_sndbuf.sv
rtl/tcp/chk/btw_tcp_sndbuf_chk.sv
rtl/tcp/chk/btw_tcp_sndbuf_bind.sv
dv/tcp/unit/sndbuf/btw_tcp_sndbuf_tb.sv

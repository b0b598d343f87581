-f rtl/macros/btw_macros.f
rtl/tcp/btw_tcp_pkg.sv
rtl/tcp/if/btw_tcp_view_if.sv
rtl/tcp/if/btw_tcp_seg_if.sv
rtl/common/btw_fifo.sv
rtl/common/btw_ram_1r1w.sv
rtl/tcp/units/btw_tcp_rx_pkg.sv
rtl/tcp/units/btw_tcp_rx_opt.sv
rtl/tcp/units/btw_tcp_rx_parse.sv
rtl/tcp/units/btw_tcp_rx_seq.sv
rtl/tcp/units/btw_tcp_rx_deliver.sv
rtl/tcp/units/btw_tcp_rx_fifo.sv
rtl/tcp/units/btw_tcp_rx.sv
rtl/common/btw_fifo_chk.sv
rtl/common/btw_fifo_bind.sv
dv/tcp/unit/rx/btw_tcp_rx_tb.sv
rtl/tcp/chk/btw_tcp_rx_chk.sv
rtl/tcp/chk/btw_tcp_rx_bind.sv

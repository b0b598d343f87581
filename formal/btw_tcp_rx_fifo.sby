[tasks]
prove
reach

[options]
# k-induction keeps the 256-entry RAM as an array, which pdr would map to flops
timeout 900
prove: mode prove
prove: depth 6
reach: mode cover
reach: depth 12

[engines]
smtbmc yices

[script]
read_slang btw_tcp_pkg.sv btw_tcp_rx_pkg.sv btw_fifo.sv btw_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv btw_tcp_rx_fifo.sv btw_tcp_rx_fifo_fv.sv --top btw_tcp_rx_fifo_fv
prep -top btw_tcp_rx_fifo_fv

[files]
rtl/tcp/btw_tcp_pkg.sv
rtl/tcp/units/btw_tcp_rx_pkg.sv
rtl/common/btw_fifo.sv
rtl/common/btw_ram_1r1w.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/tcp/units/btw_tcp_rx_fifo.sv
formal/btw_tcp_rx_fifo_fv.sv

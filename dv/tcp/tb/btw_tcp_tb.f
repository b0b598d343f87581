+incdir+dv/tcp/tb
dv/tcp/tb/btw_tcp_tb_if.sv
dv/tcp/tb/btw_tcp_tb_buf_if.sv
dv/tcp/tb/btw_tcp_tb_pkg.sv
dv/tcp/tb/btw_tcp_tb_cover.sv
dv/tcp/tb/btw_tcp_tb.sv

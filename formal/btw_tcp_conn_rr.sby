[tasks]
width8
width5
width2
reach width8

[options]
timeout 900
~reach: mode prove
reach: mode cover
reach: depth 12

[engines]
~reach: abc pdr
reach: smtbmc yices

[script]
width8: read_slang btw_tcp_conn_rr.sv btw_tcp_conn_rr_fv.sv --top btw_tcp_conn_rr_fv -G Width=8
width5: read_slang btw_tcp_conn_rr.sv btw_tcp_conn_rr_fv.sv --top btw_tcp_conn_rr_fv -G Width=5
width2: read_slang btw_tcp_conn_rr.sv btw_tcp_conn_rr_fv.sv --top btw_tcp_conn_rr_fv -G Width=2
prep -top btw_tcp_conn_rr_fv

[files]
rtl/tcp/units/btw_tcp_conn_rr.sv
formal/btw_tcp_conn_rr_fv.sv

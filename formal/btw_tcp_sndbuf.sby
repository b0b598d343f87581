[tasks]
prove
reach

[options]
timeout 900
prove: mode prove
reach: mode cover
reach: depth 20

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang btw_tcp_pkg.sv btw_tcp_bufwr_if.sv btw_tcp_resend_if.sv btw_tcp_slot_if.sv btw_secded_enc.sv btw_secded_dec.sv btw_ram_sp.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_128x64.sv btw_tcp_sndbuf.sv btw_tcp_sndbuf_fv.sv --top btw_tcp_sndbuf_fv --blackboxed-module fakeram7_2048x39
# the RAM's contents play no part here, so its macros become free outputs
cutpoint -blackbox
prep -top btw_tcp_sndbuf_fv

[files]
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
formal/btw_tcp_sndbuf_fv.sv

[tasks]
coalesce prove
slim prove
reach

[options]
timeout 900
prove: mode prove
prove: depth 10
reach: mode cover
reach: depth 12

[engines]
smtbmc yices

[script]
~slim: read_slang btw_pkg.sv btw_dec_if.sv btw_ord_if.sv btw_hop_if.sv btw_evt_if.sv btw_secded_enc.sv btw_secded_dec.sv btw_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv btw_hedge_q.sv btw_hedge_q_fv.sv --top btw_hedge_q_fv
slim: read_slang btw_pkg.sv btw_dec_if.sv btw_ord_if.sv btw_hop_if.sv btw_evt_if.sv btw_secded_enc.sv btw_secded_dec.sv btw_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv btw_hedge_q.sv btw_hedge_q_fv.sv --top btw_hedge_q_fv -G Coalesce=0
prep -top btw_hedge_q_fv

[files]
rtl/btw_pkg.sv
rtl/if/btw_dec_if.sv
rtl/if/btw_ord_if.sv
rtl/if/btw_hop_if.sv
rtl/if/btw_evt_if.sv
rtl/common/btw_secded_enc.sv
rtl/common/btw_secded_dec.sv
rtl/common/btw_ram_1r1w.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/units/btw_hedge_q.sv
formal/btw_hedge_q_fv.sv

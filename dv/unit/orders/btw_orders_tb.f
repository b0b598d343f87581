--timescale 1ns/1ps
rtl/btw_pkg.sv
rtl/if/btw_dec_if.sv
rtl/if/btw_ord_if.sv
rtl/if/btw_hop_if.sv
rtl/if/btw_dep_if.sv
rtl/if/btw_evt_if.sv
rtl/common/btw_secded_enc.sv
rtl/common/btw_secded_dec.sv
rtl/common/btw_ram_1r1w.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/units/btw_tx_layout.sv
rtl/units/btw_tx_build.sv
rtl/units/btw_hedge_q.sv
rtl/chk/btw_hedge_q_chk.sv
rtl/chk/btw_tx_build_chk.sv
dv/unit/orders/btw_orders_tb.sv

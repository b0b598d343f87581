--timescale 1ns/1ps
-f rtl/macros/btw_macros.f
rtl/btw_pkg.sv
rtl/if/btw_op_if.sv
rtl/if/btw_dec_if.sv
rtl/if/btw_host_if.sv
rtl/if/btw_evt_if.sv
rtl/common/btw_secded_enc.sv
rtl/common/btw_secded_dec.sv
rtl/common/btw_ram_sp.sv
rtl/units/btw_lot_divide.sv
rtl/units/btw_lot_decide.sv
rtl/units/btw_lot_table.sv
rtl/units/btw_lot_events.sv
rtl/units/btw_lot_round.sv
rtl/chk/btw_lot_round_chk.sv
dv/unit/lot_round/lot_round_tb.sv

--timescale 1ns/1ps
-f rtl/macros/btw_macros.f
rtl/common/btw_ram_1r1w.sv
dv/unit/common/btw_ram_1r1w_shape_tb.sv
dv/unit/common/btw_ram_1r1w_tb.sv

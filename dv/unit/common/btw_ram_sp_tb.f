--timescale 1ns/1ps
-f rtl/macros/btw_macros.f
rtl/common/btw_ram_sp.sv
dv/unit/common/btw_ram_sp_shape_tb.sv
dv/unit/common/btw_ram_sp_tb.sv

--timescale 1ns/1ps
rtl/btw_pkg.sv
rtl/common/btw_secded_enc.sv
rtl/common/btw_secded_dec.sv
dv/unit/common/btw_secded_width_tb.sv
dv/unit/common/btw_secded_tb.sv

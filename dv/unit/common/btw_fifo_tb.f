--timescale 1ns/1ps
rtl/common/btw_fifo.sv
rtl/common/btw_fifo_chk.sv
dv/unit/common/btw_fifo_depth_tb.sv
dv/unit/common/btw_fifo_tb.sv

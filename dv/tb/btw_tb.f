+incdir+dv/tb
dv/tb/btw_tb_if.sv
dv/tb/btw_tb_mem_if.sv
dv/tb/btw_tb_pkg.sv
dv/tb/btw_tb_cover.sv
dv/tb/tb.sv

+incdir+dv/tb
dv/gate/btw_gate_top.sv
dv/tb/btw_tb_if.sv
dv/gate/btw_gate_mem_if.sv
dv/gate/btw_gate_cover.sv
dv/tb/btw_tb_pkg.sv
dv/tb/tb.sv

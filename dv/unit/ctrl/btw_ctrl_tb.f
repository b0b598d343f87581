--timescale 1ns/1ps
rtl/btw_pkg.sv
rtl/if/btw_ses_if.sv
rtl/if/btw_opt_host_if.sv
rtl/if/btw_host_if.sv
rtl/if/btw_evt_if.sv
rtl/common/btw_secded_enc.sv
rtl/common/btw_secded_dec.sv
rtl/common/btw_fifo.sv
rtl/common/btw_ram_1r1w.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/units/btw_ctrl_axil.sv
rtl/units/btw_ctrl_regs.sv
rtl/units/btw_ctrl_counters.sv
rtl/units/btw_ctrl_cmdq.sv
rtl/units/btw_ctrl_exec.sv
rtl/units/btw_ctrl_evq.sv
rtl/units/btw_ctrl.sv
rtl/chk/btw_ctrl_chk.sv
rtl/chk/btw_ctrl_bind.sv
dv/unit/ctrl/btw_ctrl_tb_pkg.sv
dv/unit/ctrl/btw_ctrl_host_bfm.sv
dv/unit/ctrl/btw_ctrl_unit_stub.sv
dv/unit/ctrl/btw_ctrl_tb.sv

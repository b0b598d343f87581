rtl/btw_pkg.sv
rtl/if/btw_win_if.sv
rtl/if/btw_lkp_if.sv
rtl/if/btw_host_if.sv
rtl/if/btw_hop_if.sv
rtl/if/btw_op_if.sv
rtl/if/btw_dep_if.sv
rtl/if/btw_evt_if.sv
rtl/if/btw_opt_host_if.sv
-f rtl/macros/btw_macros.f
rtl/common/btw_secded_enc.sv
rtl/common/btw_secded_dec.sv
rtl/common/btw_fifo.sv
rtl/common/btw_ram_1r1w.sv
rtl/common/btw_ram_sp.sv
rtl/units/btw_opt_tbl.sv
rtl/units/btw_pos_events.sv
rtl/units/btw_pos_undo.sv
rtl/units/btw_pos_pipe.sv
rtl/units/btw_pos_mac.sv
rtl/chk/btw_opt_tbl_chk.sv
rtl/chk/btw_pos_mac_chk.sv
dv/unit/pos_mac/btw_pos_mac_tb_pkg.sv
dv/unit/pos_mac/btw_pos_mac_tb.sv

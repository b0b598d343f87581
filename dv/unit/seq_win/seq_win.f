-f rtl/macros/btw_macros.f
rtl/btw_pkg.sv
rtl/if/btw_rec_if.sv
rtl/if/btw_ses_if.sv
rtl/if/btw_lkp_if.sv
rtl/if/btw_win_if.sv
rtl/if/btw_evt_if.sv
rtl/common/btw_fifo.sv
rtl/common/btw_ram_1r1w.sv
rtl/units/btw_win_pkg.sv
rtl/units/btw_win_ffs.sv
rtl/units/btw_win_range.sv
rtl/units/btw_win_line_queue.sv
rtl/units/btw_win_merge.sv
rtl/units/btw_win_head_check.sv
rtl/units/btw_win_op.sv
rtl/units/btw_win_gap_timer.sv
rtl/units/btw_win_core.sv
rtl/units/btw_win_early.sv
rtl/units/btw_win_out.sv
rtl/units/btw_win_evq.sv
rtl/units/btw_seq_win.sv
rtl/chk/btw_seq_win_chk.sv
rtl/chk/btw_win_early_chk.sv
rtl/chk/btw_seq_win_prop_chk.sv
+incdir+dv/unit/seq_win
dv/unit/seq_win/seq_win_tb_pkg.sv
dv/unit/seq_win/tb.sv

rtl/btw_pkg.sv
rtl/units/btw_win_pkg.sv
rtl/if/btw_dec_if.sv
rtl/if/btw_dep_if.sv
rtl/if/btw_evt_if.sv
rtl/if/btw_hop_if.sv
rtl/if/btw_host_if.sv
rtl/if/btw_lkp_if.sv
rtl/if/btw_op_if.sv
rtl/if/btw_opt_host_if.sv
rtl/if/btw_ord_if.sv
rtl/if/btw_rec_if.sv
rtl/if/btw_ses_if.sv
rtl/if/btw_win_if.sv
rtl/common/btw_fifo.sv
rtl/common/btw_ram_1r1w.sv
rtl/common/btw_ram_sp.sv
rtl/common/btw_secded_dec.sv
rtl/common/btw_secded_enc.sv
rtl/units/btw_ctrl.sv
rtl/units/btw_ctrl_axil.sv
rtl/units/btw_ctrl_cmdq.sv
rtl/units/btw_ctrl_counters.sv
rtl/units/btw_ctrl_evq.sv
rtl/units/btw_ctrl_exec.sv
rtl/units/btw_ctrl_regs.sv
rtl/units/btw_hedge_q.sv
rtl/units/btw_lot_decide.sv
rtl/units/btw_lot_divide.sv
rtl/units/btw_lot_events.sv
rtl/units/btw_lot_round.sv
rtl/units/btw_lot_table.sv
rtl/units/btw_opt_tbl.sv
rtl/units/btw_pos_events.sv
rtl/units/btw_pos_mac.sv
rtl/units/btw_pos_pipe.sv
rtl/units/btw_pos_undo.sv
rtl/units/btw_rx_parse.sv
rtl/units/btw_seq_win.sv
rtl/units/btw_tx_build.sv
rtl/units/btw_tx_layout.sv
rtl/units/btw_win_core.sv
rtl/units/btw_win_early.sv
rtl/units/btw_win_evq.sv
rtl/units/btw_win_ffs.sv
rtl/units/btw_win_gap_timer.sv
rtl/units/btw_win_head_check.sv
rtl/units/btw_win_line_queue.sv
rtl/units/btw_win_merge.sv
rtl/units/btw_win_op.sv
rtl/units/btw_win_out.sv
rtl/units/btw_win_range.sv
rtl/btw_top.sv

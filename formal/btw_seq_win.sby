[tasks]
apply
order
inhibit
queue
reach

[options]
# Every group is bounded (mode bmc) and holds for the stated number of
# cycles from reset, because no unbounded proof completed at the reduced size.
# The queue bound was proved for every depth before the line queues grew to 8
# entries for the verdict-order hold, and with them it did not finish in 900 s.
# The depths leave room for the proofs to finish beside the mutants in CI.
timeout 1800
apply: mode bmc
apply: depth 12
order: mode bmc
order: depth 16
inhibit: mode bmc
inhibit: depth 10
queue: mode bmc
queue: depth 20
reach: mode cover
reach: depth 10

[engines]
apply: abc bmc3
order: abc bmc3
inhibit: abc bmc3
queue: abc bmc3
reach: smtbmc yices

[script]
apply: read_slang -D BTW_SMALL_WINDOW btw_pkg.sv btw_rec_if.sv btw_ses_if.sv btw_lkp_if.sv btw_win_if.sv btw_evt_if.sv btw_fifo.sv btw_ram_1r1w.sv btw_win_pkg.sv btw_win_ffs.sv btw_win_range.sv btw_win_line_queue.sv btw_win_merge.sv btw_win_head_check.sv btw_win_op.sv btw_win_gap_timer.sv btw_win_core.sv btw_win_early.sv btw_win_out.sv btw_win_evq.sv btw_seq_win.sv btw_seq_win_fv.sv --top btw_seq_win_fv -G Group=1
order: read_slang -D BTW_SMALL_WINDOW btw_pkg.sv btw_rec_if.sv btw_ses_if.sv btw_lkp_if.sv btw_win_if.sv btw_evt_if.sv btw_fifo.sv btw_ram_1r1w.sv btw_win_pkg.sv btw_win_ffs.sv btw_win_range.sv btw_win_line_queue.sv btw_win_merge.sv btw_win_head_check.sv btw_win_op.sv btw_win_gap_timer.sv btw_win_core.sv btw_win_early.sv btw_win_out.sv btw_win_evq.sv btw_seq_win.sv btw_seq_win_fv.sv --top btw_seq_win_fv -G Group=2
inhibit: read_slang -D BTW_SMALL_WINDOW btw_pkg.sv btw_rec_if.sv btw_ses_if.sv btw_lkp_if.sv btw_win_if.sv btw_evt_if.sv btw_fifo.sv btw_ram_1r1w.sv btw_win_pkg.sv btw_win_ffs.sv btw_win_range.sv btw_win_line_queue.sv btw_win_merge.sv btw_win_head_check.sv btw_win_op.sv btw_win_gap_timer.sv btw_win_core.sv btw_win_early.sv btw_win_out.sv btw_win_evq.sv btw_seq_win.sv btw_seq_win_fv.sv --top btw_seq_win_fv -G Group=3
queue: read_slang -D BTW_SMALL_WINDOW btw_pkg.sv btw_rec_if.sv btw_ses_if.sv btw_lkp_if.sv btw_win_if.sv btw_evt_if.sv btw_fifo.sv btw_ram_1r1w.sv btw_win_pkg.sv btw_win_ffs.sv btw_win_range.sv btw_win_line_queue.sv btw_win_merge.sv btw_win_head_check.sv btw_win_op.sv btw_win_gap_timer.sv btw_win_core.sv btw_win_early.sv btw_win_out.sv btw_win_evq.sv btw_seq_win.sv btw_seq_win_fv.sv --top btw_seq_win_fv -G Group=4
reach: read_slang -D BTW_SMALL_WINDOW btw_pkg.sv btw_rec_if.sv btw_ses_if.sv btw_lkp_if.sv btw_win_if.sv btw_evt_if.sv btw_fifo.sv btw_ram_1r1w.sv btw_win_pkg.sv btw_win_ffs.sv btw_win_range.sv btw_win_line_queue.sv btw_win_merge.sv btw_win_head_check.sv btw_win_op.sv btw_win_gap_timer.sv btw_win_core.sv btw_win_early.sv btw_win_out.sv btw_win_evq.sv btw_seq_win.sv btw_seq_win_fv.sv --top btw_seq_win_fv -G Group=0
prep -top btw_seq_win_fv

[files]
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
formal/btw_seq_win_fv.sv

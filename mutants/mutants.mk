mutants_root := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BUILD ?= build
MUTANT_JOBS ?= $(shell nproc)
PYTHON ?= python3
SBY ?= sby

mutants_build = $(abspath $(BUILD))/mutants

# the unit test that must catch a fault in each group of files
mutants_tests := \
	rtl/common/btw_fifo=unit-common-btw_fifo_tb \
	rtl/common/btw_ram_1r1w=unit-common-btw_ram_1r1w_tb \
	rtl/common/btw_ram_sp=unit-common-btw_ram_sp_tb \
	rtl/common/btw_secded_=unit-common-btw_secded_tb \
	rtl/units/btw_opt_tbl=unit-pos_mac \
	rtl/units/btw_pos_=unit-pos_mac \
	rtl/units/btw_lot_=unit-lot_round \
	rtl/units/btw_hedge_q=unit-orders \
	rtl/units/btw_tx_=unit-orders \
	rtl/units/btw_rx_parse=unit-rx_parse \
	rtl/units/btw_ctrl=unit-ctrl \
	rtl/units/btw_seq_win=unit-seq_win \
	rtl/units/btw_win_=unit-seq_win \
	rtl/tcp/units/btw_tcp_msg_=unit-tcp-msg_in \
	rtl/tcp/units/btw_tcp_sndbuf=unit-tcp-sndbuf \
	rtl/tcp/units/btw_tcp_tx=unit-tcp-tx \
	rtl/tcp/units/btw_tcp_rx=unit-tcp-rx \
	rtl/tcp/units/btw_tcp_conn=unit-tcp-conn \
	rtl/tcp/units/btw_tcp_ctrl=unit-tcp-ctrl

# Each draw keeps its own files and row count, so a later draw adds rows and
# never moves one. The first draw put 30 rows on 1,027 candidate lines (lines
# that some operator changes), and later draws give a unit the same 30 rows
# per 1,027 of its candidate lines, rounded to the nearest row.
mutants_draws := first ctrl seq_win tcp

mutants_draw_first_count := 30
mutants_draw_first_files := \
	rtl/common/btw_fifo.sv \
	rtl/common/btw_ram_1r1w.sv \
	rtl/common/btw_ram_sp.sv \
	rtl/common/btw_secded_dec.sv \
	rtl/common/btw_secded_enc.sv \
	rtl/units/btw_hedge_q.sv \
	rtl/units/btw_lot_decide.sv \
	rtl/units/btw_lot_divide.sv \
	rtl/units/btw_lot_events.sv \
	rtl/units/btw_lot_round.sv \
	rtl/units/btw_lot_table.sv \
	rtl/units/btw_opt_tbl.sv \
	rtl/units/btw_pos_events.sv \
	rtl/units/btw_pos_mac.sv \
	rtl/units/btw_pos_pipe.sv \
	rtl/units/btw_pos_undo.sv \
	rtl/units/btw_rx_parse.sv \
	rtl/units/btw_tx_build.sv \
	rtl/units/btw_tx_layout.sv

# 443 candidate lines
mutants_draw_ctrl_count := 13
mutants_draw_ctrl_files := \
	rtl/units/btw_ctrl.sv \
	rtl/units/btw_ctrl_axil.sv \
	rtl/units/btw_ctrl_cmdq.sv \
	rtl/units/btw_ctrl_counters.sv \
	rtl/units/btw_ctrl_evq.sv \
	rtl/units/btw_ctrl_exec.sv \
	rtl/units/btw_ctrl_regs.sv

# 643 candidate lines
mutants_draw_seq_win_count := 19
mutants_draw_seq_win_files := \
	rtl/units/btw_seq_win.sv \
	rtl/units/btw_win_core.sv \
	rtl/units/btw_win_early.sv \
	rtl/units/btw_win_evq.sv \
	rtl/units/btw_win_ffs.sv \
	rtl/units/btw_win_gap_timer.sv \
	rtl/units/btw_win_head_check.sv \
	rtl/units/btw_win_line_queue.sv \
	rtl/units/btw_win_merge.sv \
	rtl/units/btw_win_op.sv \
	rtl/units/btw_win_out.sv \
	rtl/units/btw_win_pkg.sv \
	rtl/units/btw_win_range.sv

# the order-entry TCP engine's own 30 rows, across its units
mutants_draw_tcp_count := 30
mutants_draw_tcp_files := \
	rtl/tcp/units/btw_tcp_conn.sv \
	rtl/tcp/units/btw_tcp_conn_out.sv \
	rtl/tcp/units/btw_tcp_conn_resend.sv \
	rtl/tcp/units/btw_tcp_conn_rr.sv \
	rtl/tcp/units/btw_tcp_conn_seg.sv \
	rtl/tcp/units/btw_tcp_conn_sweep.sv \
	rtl/tcp/units/btw_tcp_ctrl.sv \
	rtl/tcp/units/btw_tcp_ctrl_regs.sv \
	rtl/tcp/units/btw_tcp_msg_in.sv \
	rtl/tcp/units/btw_tcp_msg_wr.sv \
	rtl/tcp/units/btw_tcp_rx.sv \
	rtl/tcp/units/btw_tcp_rx_deliver.sv \
	rtl/tcp/units/btw_tcp_rx_fifo.sv \
	rtl/tcp/units/btw_tcp_rx_opt.sv \
	rtl/tcp/units/btw_tcp_rx_parse.sv \
	rtl/tcp/units/btw_tcp_rx_seq.sv \
	rtl/tcp/units/btw_tcp_sndbuf.sv \
	rtl/tcp/units/btw_tcp_tx.sv \
	rtl/tcp/units/btw_tcp_tx_csum.sv \
	rtl/tcp/units/btw_tcp_tx_frame.sv \
	rtl/tcp/units/btw_tcp_tx_sched.sv \
	rtl/tcp/units/btw_tcp_tx_slots.sv

.PHONY: mutants mutants-draw mutant-equiv

# every row must be killed by its test, apart from at most two waived rows;
# MUTANT_IDS runs only the rows named
mutants:
	cd $(mutants_root) && $(PYTHON) mutants/run.py --table mutants/table.csv \
		--build $(mutants_build) --jobs $(MUTANT_JOBS) $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))

# sequential equivalence of the row MUTANT with its unit, from reset, by the
# unit's miter in mutants/equiv
mutant-equiv:
	@test -n "$(MUTANT)" || { echo "mutant-equiv: MUTANT must name a row"; exit 1; }
	cd $(mutants_root) && $(PYTHON) mutants/prove.py --table mutants/table.csv --id $(MUTANT) \
		--build $(mutants_build)/equiv --sby $(SBY)

mutants_draw_command = $(PYTHON) mutants/draw.py --table mutants/table.csv --seed 1 \
	--count $(mutants_draw_$(1)_count) $(addprefix --test ,$(mutants_tests)) \
	$(mutants_draw_$(1)_files)

# adds rows to the table and never moves one; commit the table before running new rows
mutants-draw:
	cd $(mutants_root) $(foreach draw,$(mutants_draws),&& $(call mutants_draw_command,$(draw)))

coverage_root := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BUILD ?= build
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3

coverage_build = $(abspath $(BUILD))/coverage
coverage_vflags := --binary --timing --assert --coverage-line --coverage-user \
	--x-assign unique --x-initial unique -Wno-fatal -j 0 coverage/exclusions.vlt \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
coverage_random := +verilator+seed+1 +verilator+rand+reset+2

# models, each built once from a test's own file list
coverage_models := secded ram_sp ram_1r1w fifo pos_mac lot_round orders_coalesce orders_slim \
	rx_parse ctrl

coverage_model_secded := dv/unit/common/btw_common.vlt -f dv/unit/common/btw_secded_tb.f \
	--top btw_secded_tb
coverage_model_ram_sp := dv/unit/common/btw_common.vlt -f dv/unit/common/btw_ram_sp_tb.f \
	--top btw_ram_sp_tb
coverage_model_ram_1r1w := dv/unit/common/btw_common.vlt -f dv/unit/common/btw_ram_1r1w_tb.f \
	--top btw_ram_1r1w_tb
coverage_model_fifo := dv/unit/common/btw_common.vlt -f dv/unit/common/btw_fifo_tb.f \
	--top btw_fifo_tb
coverage_model_pos_mac := dv/unit/pos_mac/pos_mac.vlt -f dv/unit/pos_mac/pos_mac.f \
	--top btw_pos_mac_tb
coverage_model_lot_round := dv/unit/lot_round/lot_round.vlt -f dv/unit/lot_round/lot_round.f \
	--top tb
coverage_model_orders_coalesce := -f dv/unit/orders/btw_orders_tb.f --top btw_orders_tb \
	-GCoalesce=1
coverage_model_orders_slim := -f dv/unit/orders/btw_orders_tb.f --top btw_orders_tb \
	-GCoalesce=0
coverage_model_rx_parse := -F dv/unit/rx_parse/rx_parse.f --top btw_rx_parse_tb
coverage_model_ctrl := dv/unit/ctrl/btw_ctrl_tb.vlt -f dv/unit/ctrl/btw_ctrl_tb.f --top btw_ctrl_tb

# runs of those models, with the seeds and arguments of their unit tests
coverage_runs := secded ram_sp ram_1r1w fifo pos_mac lot_round orders_coalesce orders_slim \
	rx_parse_1 rx_parse_2 rx_parse_3 ctrl

coverage_run_secded := secded $(coverage_random)
coverage_run_ram_sp := ram_sp $(coverage_random)
coverage_run_ram_1r1w := ram_1r1w $(coverage_random)
coverage_run_fifo := fifo $(coverage_random)
coverage_run_pos_mac := pos_mac +tb_seed=1 $(coverage_random)
coverage_run_lot_round := lot_round +lot_stride=1 +random_ops=40000 $(coverage_random)
coverage_run_orders_coalesce := orders_coalesce +verilator+seed+1
coverage_run_orders_slim := orders_slim +verilator+seed+1
coverage_run_rx_parse_1 := rx_parse +verilator+seed+1
coverage_run_rx_parse_2 := rx_parse +verilator+seed+2
coverage_run_rx_parse_3 := rx_parse +verilator+seed+3
coverage_run_ctrl := ctrl $(coverage_random) +verilator+error+limit+100000

# top-level tests of both builds, with the regression's test lists
ifndef TB_REGRESS_TESTS_default
-include $(coverage_root)/dv/tb.mk
endif

coverage_top_files := -f rtl/macros/btw_macros.f -f rtl/btw.f -f rtl/btw_chk.f -f dv/tb/btw_tb.f \
	$(coverage_root)/dv/model/btw_model.c --top tb -Wno-lint -Wno-style
coverage_models += top_default top_slim
coverage_model_top_default := $(coverage_top_files) -GLineBEnable=1 -GCoalesce=1
coverage_model_top_slim := $(coverage_top_files) -GLineBEnable=0 -GCoalesce=0
coverage_top_args = +test=$(1) +seed=1 +cases=$(coverage_root)/dv/tests/cases $(coverage_random)

define coverage_top_runs
coverage_runs += top_$(1)_$(2)
coverage_run_top_$(1)_$(2) := top_$(1) $$(call coverage_top_args,$(2))
coverage_known_top_$(1)_$(2) := $(2) $(1)
endef

$(foreach test,$(TB_REGRESS_TESTS_default),$(eval $(call coverage_top_runs,default,$(test))))
$(foreach test,$(TB_REGRESS_TESTS_slim),$(eval $(call coverage_top_runs,slim,$(test))))

# top-level tests outside the regression lists
coverage_top_tests := stale
$(foreach build,default slim,$(foreach test,$(coverage_top_tests),\
	$(eval $(call coverage_top_runs,$(build),$(test)))))

# units of the report, by file name
coverage_units := \
	common=rtl/common/ \
	rx_parse=rtl/units/btw_rx_parse \
	seq_win=rtl/units/btw_seq_win,rtl/units/btw_win_ \
	opt_tbl=rtl/units/btw_opt_tbl \
	pos_mac=rtl/units/btw_pos_ \
	lot_round=rtl/units/btw_lot_ \
	hedge_q=rtl/units/btw_hedge_q \
	tx_build=rtl/units/btw_tx_ \
	ctrl=rtl/units/btw_ctrl \
	top=rtl/btw_top

.PHONY: coverage coverage-hedge $(coverage_models:%=coverage-model-%) $(coverage_runs:%=coverage-run-%)

# The TCP report never stops make, so the hedging engine's report is always
# written, and its result is checked once both are done.
coverage: coverage-hedge coverage-tcp-report
	@test ! -e $(coverage_tcp_build)/failed || { cat $(coverage_tcp_build)/failed; exit 1; }

# the top-level builds and runs take longest, so make -j starts them first
coverage-hedge: $(addprefix coverage-run-,$(filter top_%,$(coverage_runs)) $(filter-out top_%,$(coverage_runs)))
	cd $(coverage_root) && $(VERILATOR_COVERAGE) --write $(coverage_build)/merged.dat \
		$(wildcard $(coverage_runs:%=$(coverage_build)/%.dat))
	cd $(coverage_root) && $(VERILATOR_COVERAGE) --annotate $(coverage_build)/annotated \
		$(coverage_build)/merged.dat > /dev/null
	cd $(coverage_root) && $(PYTHON) coverage/report.py --data $(coverage_build)/merged.dat \
		--files rtl/btw.f $(addprefix --unit ,$(coverage_units)) \
		--compiled $(wildcard $(coverage_build)/*/*__ver.d) --plan doc/test_plan.rst \
		--unmet coverage/unmet.txt --other-plan doc/tcp_test_plan.rst > $(coverage_build)/report.txt; \
		status=$$?; cat $(coverage_build)/report.txt; exit $$status

$(coverage_models:%=coverage-model-%): coverage-model-%:
	@mkdir -p $(coverage_build)/$*
	cd $(coverage_root) && $(VERILATOR) $(coverage_vflags) $(coverage_model_$*) \
		--Mdir $(coverage_build)/$* -o sim > $(coverage_build)/$*/build.log 2>&1 \
		|| { cat $(coverage_build)/$*/build.log; exit 1; }

# A top-level test on the known-issue list may fail, and then adds no data.
define coverage_run_rule
coverage-run-$(1): coverage-model-$(firstword $(coverage_run_$(1)))
	@rm -f $$(coverage_build)/$(1).dat
	cd $$(coverage_root) && $$(coverage_build)/$(firstword $(coverage_run_$(1)))/sim \
		$(wordlist 2,9,$(coverage_run_$(1))) \
		+verilator+coverage+file+$$(coverage_build)/$(1).dat > $$(coverage_build)/$(1).log 2>&1 \
		|| $(if $(coverage_known_$(1)),grep -q "^$(coverage_known_$(1)) " \
		$$(coverage_root)/dv/tests/known_issues.txt,false) \
		|| { tail -n 30 $$(coverage_build)/$(1).log; exit 1; }
endef

$(foreach run,$(coverage_runs),$(eval $(call coverage_run_rule,$(run))))

# TCP engine: the top-level bench built once, with the regression's tests, and the unit benches
ifndef TCP_REGRESS_TESTS
-include $(coverage_root)/dv/tcp/tcp_tb.mk
endif

coverage_tcp_build = $(coverage_build)/tcp
coverage_tcp_models := tcp_top tcp_msg_in tcp_sndbuf tcp_tx tcp_rx tcp_conn tcp_ctrl

coverage_model_tcp_top := -f rtl/macros/btw_macros.f -f rtl/btw_tcp.f -f rtl/btw_tcp_chk.f \
	-f dv/tcp/tb/btw_tcp_tb.f $(addprefix $(coverage_root)/,$(TCP_TB_MODELS)) --top tcp_tb \
	-Wno-lint -Wno-style
coverage_model_tcp_msg_in := -f dv/tcp/unit/msg_in/msg_in.f --top btw_tcp_msg_in_tb -Wno-lint -Wno-style
coverage_model_tcp_sndbuf := -f dv/tcp/unit/sndbuf/btw_tcp_sndbuf_tb.f --top btw_tcp_sndbuf_tb \
	-Wno-lint -Wno-style
coverage_model_tcp_tx := dv/tcp/unit/tx/btw_tcp_tx_tb.vlt -f dv/tcp/unit/tx/btw_tcp_tx_tb.f \
	--top btw_tcp_tx_tb -Wno-lint -Wno-style
coverage_model_tcp_rx := -f dv/tcp/unit/rx/rx.f --top btw_tcp_rx_tb -Wno-lint -Wno-style
coverage_model_tcp_conn := dv/tcp/unit/conn/btw_tcp_conn_tb.vlt -f dv/tcp/unit/conn/btw_tcp_conn_tb.f \
	--top btw_tcp_conn_tb -Wno-lint -Wno-style
coverage_model_tcp_ctrl := -f dv/tcp/unit/ctrl/btw_tcp_ctrl_tb.f --top btw_tcp_ctrl_tb -Wno-lint -Wno-style

# unit runs with the seeds and arguments of their unit tests
coverage_tcp_runs := tcp_msg_in tcp_sndbuf tcp_tx tcp_rx_1 tcp_rx_2 tcp_rx_3 tcp_conn tcp_ctrl

coverage_run_tcp_msg_in := tcp_msg_in $(coverage_random)
coverage_run_tcp_sndbuf := tcp_sndbuf $(coverage_random)
coverage_run_tcp_tx := tcp_tx $(coverage_random) +verilator+error+limit+100000
coverage_run_tcp_rx_1 := tcp_rx +seed=1 $(coverage_random)
coverage_run_tcp_rx_2 := tcp_rx +seed=2 +verilator+seed+2 +verilator+rand+reset+2
coverage_run_tcp_rx_3 := tcp_rx +seed=3 +verilator+seed+3 +verilator+rand+reset+2
coverage_run_tcp_conn := tcp_conn $(coverage_random)
coverage_run_tcp_ctrl := tcp_ctrl $(coverage_random)

# top-level tests, keyed in the known-issue list by test and build
define coverage_tcp_top_run
coverage_tcp_runs += tcp_top_$(1)
coverage_run_tcp_top_$(1) := tcp_top +test=$(1) +seed=1 $(coverage_random)
coverage_known_tcp_top_$(1) := $(1) default
endef

$(foreach test,$(TCP_REGRESS_TESTS),$(eval $(call coverage_tcp_top_run,$(test))))

coverage_tcp_units := \
	msg_in=rtl/tcp/units/btw_tcp_msg_ \
	sndbuf=rtl/tcp/units/btw_tcp_sndbuf \
	tx=rtl/tcp/units/btw_tcp_tx \
	rx=rtl/tcp/units/btw_tcp_rx \
	conn=rtl/tcp/units/btw_tcp_conn \
	ctrl=rtl/tcp/units/btw_tcp_ctrl \
	top=rtl/tcp/btw_tcp_top

.PHONY: coverage-tcp coverage-tcp-report $(coverage_tcp_models:%=coverage-model-%) \
	$(coverage_tcp_runs:%=coverage-run-%)

coverage-tcp: coverage-tcp-report
	@test ! -e $(coverage_tcp_build)/failed || { cat $(coverage_tcp_build)/failed; exit 1; }

# Runs that failed are named in the report's failed file, and only the goals
# above turn it into an error.
coverage-tcp-report: $(addprefix coverage-run-,$(filter tcp_top_%,$(coverage_tcp_runs)) \
		$(filter-out tcp_top_%,$(coverage_tcp_runs)))
	@rm -f $(coverage_tcp_build)/failed
	@cd $(coverage_tcp_build) && failed=$$(ls *.failed 2>/dev/null | sed 's/\.failed$$//'); \
		test -z "$$failed" || { echo "coverage runs that failed:" $$failed > failed; cat failed; }
	cd $(coverage_root) && $(VERILATOR_COVERAGE) --write $(coverage_tcp_build)/merged.dat \
		$(wildcard $(coverage_tcp_runs:%=$(coverage_tcp_build)/%.dat))
	cd $(coverage_root) && $(VERILATOR_COVERAGE) --annotate $(coverage_tcp_build)/annotated \
		$(coverage_tcp_build)/merged.dat > /dev/null
	cd $(coverage_root) && $(PYTHON) coverage/report.py --data $(coverage_tcp_build)/merged.dat \
		--files rtl/btw_tcp.f --shipped rtl/tcp/units/ --shipped rtl/tcp/btw_tcp_top \
		$(addprefix --unit ,$(coverage_tcp_units)) \
		--compiled $(wildcard $(coverage_tcp_build)/*/*__ver.d) --plan doc/tcp_test_plan.rst \
		--unmet coverage/unmet.txt --other-plan doc/test_plan.rst > $(coverage_tcp_build)/report.txt \
		|| echo "TCP coverage below target, see $(coverage_tcp_build)/report.txt" >> $(coverage_tcp_build)/failed; \
		cat $(coverage_tcp_build)/report.txt

$(coverage_tcp_models:%=coverage-model-%): coverage-model-%:
	@mkdir -p $(coverage_tcp_build)/$*
	cd $(coverage_root) && $(VERILATOR) $(coverage_vflags) $(coverage_model_$*) \
		--Mdir $(coverage_tcp_build)/$* -o sim > $(coverage_tcp_build)/$*/build.log 2>&1 \
		|| { cat $(coverage_tcp_build)/$*/build.log; exit 1; }

# A failing run adds no data. One on the known-issue list is only noted, and
# any other is marked as failed.
define coverage_tcp_run_rule
coverage-run-$(1): coverage-model-$(firstword $(coverage_run_$(1)))
	@rm -f $$(coverage_tcp_build)/$(1).dat $$(coverage_tcp_build)/$(1).failed
	@cd $$(coverage_root) && $$(coverage_tcp_build)/$(firstword $(coverage_run_$(1)))/sim \
		$(wordlist 2,9,$(coverage_run_$(1))) \
		+verilator+coverage+file+$$(coverage_tcp_build)/$(1).dat > $$(coverage_tcp_build)/$(1).log 2>&1 \
		|| { rm -f $$(coverage_tcp_build)/$(1).dat; \
		if $(if $(coverage_known_$(1)),grep -v '^#' $$(coverage_root)/dv/tcp/tests/known_issues.txt \
		| grep -q "^$(coverage_known_$(1)) ",false); \
		then echo "known issue, no data: $(1)"; \
		else echo "FAIL, no data: $(1) ($$(coverage_tcp_build)/$(1).log)"; \
		touch $$(coverage_tcp_build)/$(1).failed; fi; }
endef

$(foreach run,$(coverage_tcp_runs),$(eval $(call coverage_tcp_run_rule,$(run))))

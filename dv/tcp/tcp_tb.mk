ifndef SIM_RUN
include tools/tools.mk
endif

BUILD ?= build
TCP_TB_DIR := $(BUILD)/tcp

TEST ?= smoke
SEED ?= 1
TCP_TB_JOBS ?= 8
TCP_TB_TIMEOUT ?= 1200
VERILATOR ?= verilator

# bound checkers join the build once their file list exists
TCP_TB_RTL ?= -f rtl/macros/btw_macros.f -f rtl/btw_tcp.f $(if $(wildcard rtl/btw_tcp_chk.f),-f rtl/btw_tcp_chk.f)
TCP_TB_FILES = $(TCP_TB_RTL) -f dv/tcp/tb/btw_tcp_tb.f
TCP_TB_MODELS ?= dv/tcp/model/btw_tcp_model.c dv/tcp/model/btw_tcp_venue.c
# +define+BTW_TCP_TB_NO_SNDBUF builds the bench without the send buffer RAM's names
TCP_TB_DEFINES ?=
TCP_TB_KNOWN_ISSUES := dv/tcp/tests/known_issues.txt
TCP_TB_DEPS := $(wildcard rtl/*.f rtl/common/*.sv rtl/macros/*.sv rtl/tcp/*.sv rtl/tcp/*/*.sv \
	dv/tcp/tb/* dv/tcp/model/*.c dv/tcp/model/*.h)

TCP_REGRESS_SIMS ?= sim vl
TCP_REGRESS_TESTS ?= smoke spec endings faults full_rate lifecycle bitflip reset_mid \
	b2b_tx b2b_rx fast_retrans figures t1_fast_path t2_wrap t3_close_race t4_dead_conn \
	t5_rx_reset lone_abort ack_frame_end window_zero overlap rx_fail_b2b len_512_513 \
	close_mid_msg buffer_full close_deferred rx_drops
TCP_REGRESS_SEEDS ?= 1
TCP_MODEL_TESTS ?= tcp-model tcp-venue

TCP_TB_PLUSARGS ?=
tcp_tb_plusargs = +test=$(1) +seed=$(2) $(TCP_TB_PLUSARGS)

# the simulator compiles and runs in one step
tcp_tb_sim_cmd = $(SIM_RUN) $(TCP_TB_FILES) $(TCP_TB_DEFINES) $(TCP_TB_MODELS) --top tcp_tb \
	--seed $(2) $(call SIM_RANDOM_STATE,$(2),btw_tcp_top) $(call tcp_tb_plusargs,$(1),$(2))

tcp_tb_vl_cmd = $(TCP_TB_DIR)/vl/Vtcp_tb +verilator+seed+$(2) +verilator+rand+reset+2 \
	$(call tcp_tb_plusargs,$(1),$(2))

.PHONY: tcp-tb-build-vl tcp-tb-run-sim tcp-tb-run-vl tcp-regress

tcp-tb-run-sim:
	$(call tcp_tb_sim_cmd,$(TEST),$(SEED))

tcp-tb-build-vl: $(TCP_TB_DIR)/vl/Vtcp_tb

tcp-tb-run-vl: $(TCP_TB_DIR)/vl/Vtcp_tb
	$(call tcp_tb_vl_cmd,$(TEST),$(SEED))

$(TCP_TB_DIR)/vl/Vtcp_tb: $(TCP_TB_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
		--x-assign unique --x-initial unique --top-module tcp_tb -Mdir $(@D) -o Vtcp_tb \
		-j $(TCP_TB_JOBS) -CFLAGS -O2 $(TCP_TB_FILES) $(TCP_TB_DEFINES) \
		$(abspath $(TCP_TB_MODELS)) > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# regression: both simulators, every test and seed, in parallel; runs are named
# sim.default.test.seed so that a known issue is keyed by test and build as in the other benches
TCP_RUNS := $(foreach s,$(TCP_REGRESS_SIMS),$(foreach t,$(TCP_REGRESS_TESTS),\
	$(foreach n,$(TCP_REGRESS_SEEDS),$(TCP_TB_DIR)/regress/$(s).default.$(t).$(n).log)))
TCP_RUN_NAMES := $(patsubst $(TCP_TB_DIR)/regress/%.log,%,$(TCP_RUNS))

tcp_tb_field = $(word $(1),$(subst ., ,$(basename $(notdir $(2)))))

$(filter $(TCP_TB_DIR)/regress/vl.%,$(TCP_RUNS)): $(TCP_TB_DIR)/vl/Vtcp_tb

tcp-regress:
	@rm -rf $(TCP_TB_DIR)/regress
	@mkdir -p $(TCP_TB_DIR)/regress
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
		$(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(TCP_TB_JOBS)) -k \
		$(if $(filter vl,$(TCP_REGRESS_SIMS)),$(TCP_TB_DIR)/vl/Vtcp_tb) $(TCP_RUNS) || true; \
	names="$(TCP_RUN_NAMES)"; \
	for target in $(TCP_MODEL_TESTS); do \
	  if $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -n $$target > /dev/null 2>&1; then \
	    if $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $$target \
	        > $(TCP_TB_DIR)/regress/$$target.log 2>&1; \
	    then echo pass > $(TCP_TB_DIR)/regress/$$target.status; echo "pass $$target"; \
	    else echo fail > $(TCP_TB_DIR)/regress/$$target.status; echo "FAIL $$target"; fi; \
	    names="$$names $$target"; \
	  fi; \
	done; \
	passed=0; failed=0; known=0; \
	for run in $$names; do \
	  status=$$(cat $(TCP_TB_DIR)/regress/$$run.status 2>/dev/null || echo fail); \
	  key=$$(echo $$run | awk -F. 'NF == 4 { print $$3 " " $$2 }'); \
	  reason=""; \
	  if [ -n "$$key" ]; then reason=$$(grep -v '^#' $(TCP_TB_KNOWN_ISSUES) | grep "^$$key " | cut -d' ' -f3-); fi; \
	  if [ "$$status" = pass ]; then \
	    passed=$$((passed + 1)); \
	    if [ -n "$$reason" ]; then echo "listed as a known issue but passed: $$run"; fi; \
	  elif [ -n "$$reason" ]; then \
	    known=$$((known + 1)); echo "known issue: $$run ($$reason)"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL $$run ($(TCP_TB_DIR)/regress/$$run.log)"; \
	  fi; \
	done; \
	echo "$$known known issues, regression took $$(( $$(date +%s) - start )) s"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

$(TCP_TB_DIR)/regress/%.log:
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	if timeout $(TCP_TB_TIMEOUT) $(call tcp_tb_$(call tcp_tb_field,1,$@)_cmd,$(call \
		tcp_tb_field,3,$@),$(call tcp_tb_field,4,$@)) > $@ 2>&1 && grep -q '^[0-9]* passed, 0 failed' $@; \
	then result=pass; else result=fail; fi; \
	echo $$result > $(basename $@).status; \
	echo "$$result $* ($$(( $$(date +%s) - start )) s) $$(grep -h '^figure .* max' $@ | tr '\n' ' ')"

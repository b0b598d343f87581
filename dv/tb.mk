ifndef SIM_RUN
include tools/tools.mk
endif

BUILD ?= build
TB_DIR := $(BUILD)/tb

TEST ?= smoke
SEED ?= 1
BUILD_PARAMS ?= LineBEnable=1 Coalesce=1
TB_JOBS ?= 8
TB_TIMEOUT ?= 600
VERILATOR ?= verilator

TB_RTL ?= -f rtl/macros/btw_macros.f -f rtl/btw.f -f rtl/btw_chk.f
TB_FILES = $(TB_RTL) -f dv/tb/btw_tb.f
TB_MODEL := dv/model/btw_model.c
TB_CASES := $(abspath dv/tests/cases)
TB_KNOWN_ISSUES := dv/tests/known_issues.txt
TB_DEPS := $(wildcard rtl/*.f rtl/*.sv rtl/*/*.f rtl/*/*.sv dv/tb/* dv/model/*.c dv/model/*.h sw/*.h)

TB_PARAMS_default := LineBEnable=1 Coalesce=1
TB_PARAMS_slim := LineBEnable=0 Coalesce=0
TB_REGRESS_BUILDS ?= default slim
TB_REGRESS_SIMS ?= sim vl
TB_REGRESS_TESTS_default ?= id smoke rounding rollback random_a reset rx_faults random_ab gap kill evq \
	late_fail both_fail dup_b backtoback stress bitflip last_beat freeze void reset_cut kill_last \
	opt_race resume fail_long same_cycle wide_gap rollback_gap \
	bitflip_queue bitflip_fifo bitflip_events load reset_one verdict_backlog \
	kill_late fill_disarmed index_burst kill_sweep session_open opt_writeback
TB_REGRESS_TESTS_slim ?= id smoke rounding rollback random_a reset rx_faults kill evq \
	late_fail backtoback stress bitflip last_beat freeze void reset_cut kill_last opt_race \
	bitflip_queue bitflip_fifo bitflip_events load reset_one kill_late fill_disarmed kill_sweep \
	session_open opt_writeback
TB_REGRESS_SEEDS ?= 1

# the Verilator build folder names its parameters, LineBEnable-1_Coalesce-1
tb_empty :=
tb_space := $(tb_empty) $(tb_empty)
tb_tag = $(subst =,-,$(subst $(tb_space),_,$(strip $(1))))
tb_vl_dir = $(TB_DIR)/vl_$(call tb_tag,$(1))
tb_plusargs = +test=$(2) +seed=$(3) +cases=$(TB_CASES)

# simulator runs compile and simulate in one step
tb_sim_cmd = $(SIM_RUN) $(TB_FILES) $(TB_MODEL) --top tb \
	$(foreach p,$(1),$(call SIM_TOP_PARAM,$(p))) --seed $(3) \
	$(call SIM_RANDOM_STATE,$(3),btw_top) $(call tb_plusargs,$(1),$(2),$(3))

tb_vl_cmd = $(call tb_vl_dir,$(1))/Vtb +verilator+seed+$(3) +verilator+rand+reset+2 \
	$(call tb_plusargs,$(1),$(2),$(3))

.PHONY: tb-model tb-build-sim tb-build-vl tb-run-sim tb-run-vl tb-regress

# reference model self-test
tb-model: $(TB_DIR)/test_model
	$(TB_DIR)/test_model

$(TB_DIR)/test_model: dv/model/test_model.c dv/model/btw_model.c dv/model/btw_model.h sw/btw_regs.h
	@mkdir -p $(@D)
	$(CC) -O2 -Wall -Wextra -o $@ dv/model/test_model.c dv/model/btw_model.c

# the simulator has no separate build step, so its build target elaborates and runs the id test
tb-build-sim:
	$(call tb_sim_cmd,$(BUILD_PARAMS),id,1)

tb-run-sim:
	$(call tb_sim_cmd,$(BUILD_PARAMS),$(TEST),$(SEED))

tb-build-vl: $(call tb_vl_dir,$(BUILD_PARAMS))/Vtb

tb-run-vl: $(call tb_vl_dir,$(BUILD_PARAMS))/Vtb
	$(call tb_vl_cmd,$(BUILD_PARAMS),$(TEST),$(SEED))

$(TB_DIR)/vl_%/Vtb: $(TB_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
		--x-assign unique --x-initial unique --top-module tb -Mdir $(@D) -o Vtb -j $(TB_JOBS) \
		$(foreach p,$(subst _, ,$(subst -,=,$*)),-G$(p)) \
		-CFLAGS -O2 $(TB_FILES) $(abspath $(TB_MODEL)) > $(@D)/build.log 2>&1 || \
		{ tail -40 $(@D)/build.log; exit 1; }

# regression: every simulator, build, test and seed, in parallel
TB_RUNS := $(foreach s,$(TB_REGRESS_SIMS),$(foreach b,$(TB_REGRESS_BUILDS),$(foreach t,$(TB_REGRESS_TESTS_$(b)),\
	$(foreach n,$(TB_REGRESS_SEEDS),$(TB_DIR)/regress/$(s).$(b).$(t).$(n).log))))
TB_RUNS += $(TB_DIR)/regress/model.log
TB_RUN_NAMES := $(patsubst $(TB_DIR)/regress/%.log,%,$(TB_RUNS))

tb_field = $(word $(1),$(subst ., ,$(basename $(notdir $(2)))))

# Verilator runs wait for their own build, which starts first; simulator runs start at once
TB_VL_BINS := $(if $(filter vl,$(TB_REGRESS_SIMS)),$(foreach b,$(TB_REGRESS_BUILDS),$(call tb_vl_dir,$(TB_PARAMS_$(b)))/Vtb))
$(foreach b,$(TB_REGRESS_BUILDS),$(eval $(filter $(TB_DIR)/regress/vl.$(b).%,$(TB_RUNS)): \
	$(call tb_vl_dir,$(TB_PARAMS_$(b)))/Vtb))

# a known issue is a listed test and build that fails; the closing line counts the others
tb-regress:
	@rm -rf $(TB_DIR)/regress
	@mkdir -p $(TB_DIR)/regress
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
		$(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(TB_JOBS)) -k $(TB_VL_BINS) $(TB_RUNS) || true; \
	passed=0; failed=0; known=0; \
	for run in $(TB_RUN_NAMES); do \
	  status=$$(cat $(TB_DIR)/regress/$$run.status 2>/dev/null || echo fail); \
	  key=$$(echo $$run | awk -F. 'NF == 4 { print $$3 " " $$2 }'); \
	  reason=""; \
	  if [ -n "$$key" ]; then reason=$$(grep -v '^#' $(TB_KNOWN_ISSUES) | grep "^$$key " | cut -d' ' -f3-); fi; \
	  if [ "$$status" = pass ]; then \
	    passed=$$((passed + 1)); \
	    if [ -n "$$reason" ]; then echo "listed as a known issue but passed: $$run"; fi; \
	  elif [ -n "$$reason" ]; then \
	    known=$$((known + 1)); echo "known issue: $$run ($$reason)"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL $$run ($(TB_DIR)/regress/$$run.log)"; \
	  fi; \
	done; \
	echo "$$known known issues, regression took $$(( $$(date +%s) - start )) s"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

$(TB_DIR)/regress/model.log: $(TB_DIR)/test_model
	@if $(TB_DIR)/test_model > $@ 2>&1; then echo pass > $(basename $@).status; echo "pass model"; \
	else echo fail > $(basename $@).status; echo "FAIL model"; fi

$(TB_DIR)/regress/%.log:
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	if timeout $(TB_TIMEOUT) $(call tb_$(call tb_field,1,$@)_cmd,$(TB_PARAMS_$(call tb_field,2,$@)),$(call \
		tb_field,3,$@),$(call tb_field,4,$@)) > $@ 2>&1 && grep -q '^[0-9]* passed, 0 failed' $@; \
	then result=pass; else result=fail; fi; \
	echo $$result > $(basename $@).status; \
	echo "$$result $* ($$(( $$(date +%s) - start )) s) $$(grep -h '^latency max' $@)"

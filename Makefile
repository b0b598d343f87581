BUILD ?= build
BUILD_DIR := $(abspath $(BUILD))
SEED ?= 1

include tools/tools.mk

# Verilator builds go through the compiler cache where there is one, so that
# the runtime objects and unchanged models compile once per flag set
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(BUILD_DIR)/ccache
endif

RTL_F := rtl/btw.f
CHK_F := rtl/btw_chk.f
MACROS_F := rtl/macros/btw_macros.f

# the order-entry TCP engine, a block of its own with one build
TCP_RTL_F := rtl/btw_tcp.f
TCP_CHK_F := rtl/btw_tcp_chk.f

BUILDS := default slim
PARAMS_default := -GLineBEnable=1 -GCoalesce=1
PARAMS_slim := -GLineBEnable=0 -GCoalesce=0

# Unit models are built as unoptimized C++ in one file per class, the form the
# mutant runner builds. That compiles several times faster than split or
# optimized C++, the unit runs are short, and a mutant's build finds the
# classes it does not change in the compiler cache. Units whose runs are long
# add -O1.
UNIT_BUILD_FLAGS := --output-split 0 --output-split-cfuncs 4000 \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

UNIT_TESTS := unit-common unit-rx_parse unit-seq_win unit-pos_mac unit-lot_round unit-orders unit-ctrl
TCP_UNIT_TESTS := unit-tcp-msg_in unit-tcp-sndbuf unit-tcp-tx unit-tcp-rx unit-tcp-conn \
	unit-tcp-ctrl

.PHONY: all signoff lint test elab model synth pnr check-tools clean \
	$(BUILDS:%=lint-verilator-%) $(BUILDS:%=lint-slang-%) $(BUILDS:%=elab-%) \
	lint-verilator-tcp lint-slang-tcp elab-tcp

all: lint test elab

# the sign-off checks that continuous integration adds, the longest first so
# that make -j starts it before the short jobs fill every slot
signoff: mutants formal coverage

check-tools:
	@for tool in verilator verilator_coverage slang gcc python3 sby yosys $(firstword $(SIM_RUN)) $(firstword $(ELAB_LINT)); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# lint: every build, RTL and bound checkers, warnings are errors
lint: $(BUILDS:%=lint-verilator-%) $(BUILDS:%=lint-slang-%) lint-verilator-tcp lint-slang-tcp

$(BUILDS:%=lint-verilator-%): lint-verilator-%:
	verilator --lint-only -Wall rtl/lint.vlt -f $(MACROS_F) -f $(RTL_F) -f $(CHK_F) \
		--top-module btw_top $(PARAMS_$*)

# width casts stay where a parameter makes them useless in only one build
$(BUILDS:%=lint-slang-%): lint-slang-%:
	slang --quiet -Wextra -Wno-useless-cast -Werror \
		-f $(MACROS_F) -f $(RTL_F) -f $(CHK_F) --top btw_top $(PARAMS_$*)

lint-verilator-tcp:
	verilator --lint-only -Wall rtl/tcp/lint.vlt -f $(MACROS_F) -f $(TCP_RTL_F) -f $(TCP_CHK_F) \
		--top-module btw_tcp_top

lint-slang-tcp:
	slang --quiet -Wextra -Wno-useless-cast -Werror \
		-f $(MACROS_F) -f $(TCP_RTL_F) -f $(TCP_CHK_F) --top btw_tcp_top

# elab: the synthesis front end refuses latches, loops, undriven and multiply driven nets
elab: $(BUILDS:%=elab-%) elab-tcp

$(BUILDS:%=elab-%): elab-%:
	@mkdir -p $(BUILD_DIR)/elab-$*
	$(ELAB_LINT) --top btw_top $(PARAMS_$*) \
		$(foreach f,$(shell grep -v '^#' $(MACROS_F)),--ours $(f)) \
		-f $(RTL_F) > $(BUILD_DIR)/elab-$*/elab.log 2>&1 \
		|| { cat $(BUILD_DIR)/elab-$*/elab.log; exit 1; }
	@echo "elab-$*: passed"

elab-tcp:
	@mkdir -p $(BUILD_DIR)/elab-tcp
	$(ELAB_LINT) --top btw_tcp_top \
		$(foreach f,$(shell grep -v '^#' $(MACROS_F)),--ours $(f)) \
		-f $(TCP_RTL_F) > $(BUILD_DIR)/elab-tcp/elab.log 2>&1 \
		|| { cat $(BUILD_DIR)/elab-tcp/elab.log; exit 1; }
	@echo "elab-tcp: passed"

# test: the top-level regressions of both blocks in both simulators, and the
# unit tests; the regressions are named first because make -j starts
# prerequisites in order and they take longest
test: tb-regress tcp-regress $(UNIT_TESTS) $(TCP_UNIT_TESTS)

-include dv/unit/common/common.mk
-include dv/unit/rx_parse/rx_parse.mk
-include dv/unit/seq_win/seq_win.mk
-include dv/unit/pos_mac/pos_mac.mk
-include dv/unit/lot_round/lot_round.mk
-include dv/unit/orders/orders.mk
-include dv/unit/ctrl/ctrl.mk
-include dv/tb.mk
-include dv/tcp/model/model.mk
-include dv/tcp/model/venue.mk
-include dv/tcp/tcp_tb.mk
-include $(wildcard dv/tcp/unit/*/*.mk)
-include tools/synth.mk
-include tools/gate.mk
-include formal/formal.mk
-include mutants/mutants.mk
-include coverage/coverage.mk

# protocol models, run outside continuous integration
model:
	$(MAKE) -C model BUILD=$(BUILD_DIR)/model

clean:
	rm -rf $(BUILD_DIR)

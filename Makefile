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

# lint and elab run on both builds of the hedging engine and on the TCP engine
CHECKED := $(BUILDS) tcp
$(foreach b,$(BUILDS),$(eval TOP_$(b) := btw_top)$(eval RTL_F_$(b) := $(RTL_F))\
	$(eval CHK_F_$(b) := $(CHK_F))$(eval LINT_VLT_$(b) := rtl/lint.vlt))
TOP_tcp := btw_tcp_top
RTL_F_tcp := $(TCP_RTL_F)
CHK_F_tcp := $(TCP_CHK_F)
LINT_VLT_tcp := rtl/tcp/lint.vlt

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
	$(CHECKED:%=lint-verilator-%) $(CHECKED:%=lint-slang-%) $(CHECKED:%=elab-%)

all: lint test elab

# the sign-off checks that continuous integration adds, the longest first so
# that make -j starts it before the short jobs fill every slot
signoff: mutants formal coverage

check-tools:
	@for tool in verilator verilator_coverage slang gcc python3 sby yosys $(firstword $(SIM_RUN)) $(firstword $(ELAB_LINT)); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# lint: every build of each block, RTL and bound checkers, warnings are errors
lint: $(CHECKED:%=lint-verilator-%) $(CHECKED:%=lint-slang-%)

$(CHECKED:%=lint-verilator-%): lint-verilator-%:
	verilator --lint-only -Wall $(LINT_VLT_$*) -f $(MACROS_F) -f $(RTL_F_$*) -f $(CHK_F_$*) \
		--top-module $(TOP_$*) $(PARAMS_$*)

# width casts stay where a parameter makes them useless in only one build
$(CHECKED:%=lint-slang-%): lint-slang-%:
	slang --quiet -Wextra -Wno-useless-cast -Werror \
		-f $(MACROS_F) -f $(RTL_F_$*) -f $(CHK_F_$*) --top $(TOP_$*) $(PARAMS_$*)

# elab: the synthesis front end refuses latches, loops, undriven and multiply driven nets
elab: $(CHECKED:%=elab-%)

$(CHECKED:%=elab-%): elab-%:
	@mkdir -p $(BUILD_DIR)/elab-$*
	$(ELAB_LINT) --top $(TOP_$*) $(PARAMS_$*) \
		$(foreach f,$(shell grep -v '^#' $(MACROS_F)),--ours $(f)) \
		-f $(RTL_F_$*) > $(BUILD_DIR)/elab-$*/elab.log 2>&1 \
		|| { cat $(BUILD_DIR)/elab-$*/elab.log; exit 1; }
	@echo "elab-$*: passed"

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

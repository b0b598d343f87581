# synthesis, layout and equivalence; run outside continuous integration

SYN_CONFIG := $(abspath syn/config.mk)
SYN_SDC := $(abspath syn/btw_top.sdc)
SYN_SCRIPT := $(abspath tools/synth.tcl)
SYN_THREADS ?= $(shell nproc)
SYN_EFFORT ?= medium

# units laid out one by one by make pnr
PNR_UNITS ?= btw_rx_parse btw_seq_win btw_opt_tbl btw_pos_mac btw_lot_round btw_hedge_q \
	btw_tx_build btw_ctrl

# a unit is read with the shared sources; its own modules are found in rtl/units by name
UNIT_SOURCES = rtl/btw_pkg.sv $(wildcard rtl/units/*_pkg.sv) $(wildcard rtl/if/*.sv) \
	$(wildcard rtl/common/*.sv) rtl/units/$(1).sv

FLOW_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG)

.PHONY: synth synth-default synth-slim synth-tcp synth-unit pnr equiv check-flow

check-flow:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" \
		|| { echo "FLOW_HOME must name the OpenROAD flow scripts' flow folder"; exit 1; }
	@test -x "$(LAYOUT_EXE)" || { echo "missing tool: router"; exit 1; }
	@for tool in $(SYNTH) $(EQUIV) yosys tclsh; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# libraries, LEF and barred cells of the slow corner, as the flow's config gives them
$(BUILD_DIR)/syn/flow.env: $(SYN_CONFIG) | check-flow
	@mkdir -p $(@D)
	$(FLOW_MAKE) -s WORK_HOME=$(@D) print-WC_LIB_FILES print-TECH_LEF print-SC_LEF \
		print-DONT_USE_CELLS print-CORNERS \
		| sed -nE 's/^([A-Z_]+): *(.*[^ ]) *$$/export \1="\2"/p' > $@.tmp
	@grep -q WC_LIB_FILES $@.tmp || { echo "no libraries from $(SYN_CONFIG)"; exit 1; }
	@mv $@.tmp $@

# one synthesis: $(1) top, $(2) file list, $(3) unit folder or empty, $(4) parameters,
# $(5) output folder, $(6) stages folder or empty
define syn_run
	. $(BUILD_DIR)/syn/flow.env && \
	SYNTH_TOP=$(1) SYNTH_SOURCES=$(2) SYNTH_LIBRARY_DIR=$(3) SYNTH_PARAMS="$(4)" \
	SYNTH_LIBS="$$WC_LIB_FILES" SYNTH_LEFS="$$TECH_LEF $$SC_LEF" \
	SYNTH_DONT_USE="$$DONT_USE_CELLS" SYNTH_SDC=$(SYN_SDC) SYNTH_OUT=$(5) \
	SYNTH_STAGES=$(6) SYNTH_THREADS=$(SYN_THREADS) SYNTH_EFFORT=$(SYN_EFFORT) \
	$(SYNTH) $(SYN_SCRIPT) > $(5)/synth.log 2>&1 \
		|| { tail -40 $(5)/synth.log; exit 1; }
	@grep -E '\[(FLOW-04[0-9]|PROOF-001)\]' $(5)/synth.log > $(5)/notes.txt || true
	@cat $(5)/summary.txt
endef

# whole design, both builds; the default build's netlist is the one simulated
synth: synth-default synth-slim

synth-default: $(BUILD_DIR)/syn/flow.env
	@test -f $(RTL_F) || { echo "$(RTL_F) is missing"; exit 1; }
	@mkdir -p $(BUILD_DIR)/synth
	$(call syn_run,btw_top,$(abspath $(RTL_F)),,$(PARAMS_default:-G%=%),$(BUILD_DIR)/synth,)

synth-slim: $(BUILD_DIR)/syn/flow.env
	@test -f $(RTL_F) || { echo "$(RTL_F) is missing"; exit 1; }
	@mkdir -p $(BUILD_DIR)/synth-slim
	$(call syn_run,btw_top,$(abspath $(RTL_F)),,$(PARAMS_slim:-G%=%),$(BUILD_DIR)/synth-slim,)

# the order-entry TCP engine, a block of its own
synth-tcp: $(BUILD_DIR)/syn/flow.env
	@test -f $(TCP_RTL_F) || { echo "$(TCP_RTL_F) is missing"; exit 1; }
	@mkdir -p $(BUILD_DIR)/synth-tcp
	$(call syn_run,btw_tcp_top,$(abspath $(TCP_RTL_F)),,,$(BUILD_DIR)/synth-tcp,)

# one unit alone
synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=btw_lot_round"; exit 1; }
	$(MAKE) --no-print-directory synth-unit-$(UNIT)

synth-unit-%: $(BUILD_DIR)/syn/flow.env
	@test -f rtl/units/$*.sv || { echo "no unit rtl/units/$*.sv"; exit 1; }
	@rm -rf $(BUILD_DIR)/synth-unit/$*
	@mkdir -p $(BUILD_DIR)/synth-unit/$*
	@printf '%s\n' $(call UNIT_SOURCES,$*) > $(BUILD_DIR)/synth-unit/$*/sources.f
	$(call syn_run,$*,$(BUILD_DIR)/synth-unit/$*/sources.f,rtl/units,$(UNIT_PARAMS),$(BUILD_DIR)/synth-unit/$*,$(BUILD_DIR)/synth-unit/$*/stages)

# Layout of each unit, or of UNIT alone, through the stock flow scripts. Each
# unit records the flow's exit code and goes on to the next, and the summary
# of all units fails if any of them misses.
PNR_LIST = $(if $(UNIT),$(UNIT),$(PNR_UNITS))

pnr: $(PNR_LIST:%=pnr-%)
	tclsh syn/pnr_summary.tcl $(BUILD_DIR)/pnr $(PNR_LIST)

pnr-%: synth-unit-%
	@rm -rf $(BUILD_DIR)/pnr/$*
	@mkdir -p $(BUILD_DIR)/pnr/$*
	$(FLOW_MAKE) WORK_HOME=$(BUILD_DIR)/pnr/$* DESIGN_NAME=$* \
		OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(SYN_THREADS) \
		POST_DETAIL_ROUTE_TCL=$(abspath tools/route_check.tcl) \
		VERILOG_FILES=$(BUILD_DIR)/synth-unit/$*/$*.v \
		SYNTH_NETLIST_FILES=$(BUILD_DIR)/synth-unit/$*/$*.v \
		> $(BUILD_DIR)/pnr/$*/flow.log 2>&1; \
		echo $$? > $(BUILD_DIR)/pnr/$*/flow.status
	@test "$$(cat $(BUILD_DIR)/pnr/$*/flow.status)" = 0 || tail -20 $(BUILD_DIR)/pnr/$*/flow.log
	-@tclsh syn/pnr_summary.tcl $(BUILD_DIR)/pnr $*

# Equivalence against the RTL: the netlist of synth-unit for UNIT, its routed
# netlist from make pnr with ROUTED=1, or without UNIT a new synthesis of btw_top.
EQUIV_TOP = $(if $(UNIT),$(UNIT),btw_top)
EQUIV_DIR = $(BUILD_DIR)/equiv/$(EQUIV_TOP)$(if $(ROUTED),-routed)$(if $(EQUIV_NETLIST),-given)
EQUIV_ROUTED = $(BUILD_DIR)/pnr/$(UNIT)/results/asap7/$(UNIT)/base/6_final.v

# EQUIV_NETLIST names a unit netlist made by synth-unit elsewhere (a mutant's
# copy of the tree), with its stages beside it, to check against this RTL.
# EQUIV_RESET (name=value) compares both designs only from that reset, held
# EQUIV_RESET_CYCLES cycles, instead of matching every power-up.
EQUIV_NETLIST ?=
EQUIV_RESET ?=
EQUIV_RESET_CYCLES ?= 1
# wall-clock limit of the check in seconds; running out of it is a failure
EQUIV_BUDGET_S ?= 3600
# threads and memory limit (GB) of the check; empty leaves the checker's own
EQUIV_THREADS ?=
EQUIV_RSS_GB ?=
EQUIV_UNIT_NETLIST = $(if $(EQUIV_NETLIST),$(abspath $(EQUIV_NETLIST)),$(if $(ROUTED),$(EQUIV_ROUTED),$(BUILD_DIR)/synth-unit/$(UNIT)/$(UNIT).v))
EQUIV_UNIT_STAGES = $(if $(EQUIV_NETLIST),$(dir $(abspath $(EQUIV_NETLIST)))stages,$(BUILD_DIR)/synth-unit/$(UNIT)/stages)

equiv: $(BUILD_DIR)/syn/flow.env $(if $(UNIT),$(if $(ROUTED),,synth-unit-$(UNIT)))
	@test -z "$(EQUIV_NETLIST)" || test -n "$(UNIT)" || { echo "EQUIV_NETLIST needs UNIT"; exit 1; }
	@test -z "$(EQUIV_NETLIST)" || test -f "$(EQUIV_NETLIST)" || { echo "$(EQUIV_NETLIST) is missing"; exit 1; }
	@rm -rf $(EQUIV_DIR)
	@mkdir -p $(EQUIV_DIR)/in
ifneq ($(UNIT),)
	cp -r $(BUILD_DIR)/synth-unit/$(UNIT)/sources.f $(EQUIV_UNIT_STAGES) $(EQUIV_DIR)/in/
	cp $(EQUIV_UNIT_NETLIST) $(EQUIV_DIR)/in/$(UNIT).v
else
	@test -f $(RTL_F) || { echo "$(RTL_F) is missing"; exit 1; }
	cp $(RTL_F) $(EQUIV_DIR)/in/sources.f
	$(call syn_run,btw_top,$(EQUIV_DIR)/in/sources.f,,$(PARAMS_default:-G%=%),$(EQUIV_DIR)/in,$(EQUIV_DIR)/in/stages)
endif
	. $(BUILD_DIR)/syn/flow.env && SYNTH=$(SYNTH) EQUIV=$(EQUIV) \
		EQUIV_RESET="$(EQUIV_RESET)" EQUIV_RESET_CYCLES=$(EQUIV_RESET_CYCLES) \
		EQUIV_BUDGET_S=$(EQUIV_BUDGET_S) EQUIV_THREADS=$(EQUIV_THREADS) \
		EQUIV_RSS_GB=$(EQUIV_RSS_GB) \
		tclsh tools/equiv.tcl $(EQUIV_DIR) $(EQUIV_TOP) -f $(MACROS_F) \
		$(if $(UNIT),-y rtl/units $(UNIT_PARAMS:%=-G%),$(PARAMS_default))

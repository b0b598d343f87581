# simulation of the synthesized netlist; run outside continuous integration

GATE_DIR = $(BUILD_DIR)/gate
GATE_SYNTH_NETLIST = $(BUILD_DIR)/synth/btw_top.v
GATE_NETLIST = $(GATE_DIR)/btw_top_netlist.v
GATE_TEST ?= smoke
# reset lengths of gate-reset, one run and one log each
GATE_RESET_CYCLES ?= 8 1
GATE_THREADS ?= 4
GATE_TIMEOUT ?= 3600

# functional cell models of the platform; timing comes from the reports, not from here
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# four states from X: no register or memory word is drawn at random
GATE_SIM = $(SIM_RUN) --timescale 1ns/1ps -nospecify --threads $(GATE_THREADS) \
	$(GATE_CELLS:%=-v %) -f $(MACROS_F) $(GATE_NETLIST)

.PHONY: gate gate-reset check-gate

check-gate:
	@test -n "$(FLOW_HOME)" && test -d "$(FLOW_HOME)/platforms/asap7/verilog/stdcell" \
		|| { echo "FLOW_HOME must name the OpenROAD flow scripts' flow folder"; exit 1; }
	@command -v $(firstword $(SIM_RUN)) >/dev/null || { echo "missing tool: simulator"; exit 1; }

$(GATE_SYNTH_NETLIST): $(wildcard rtl/*.f rtl/*.sv rtl/*/*.sv) $(SYN_SDC) $(SYN_SCRIPT) $(SYN_CONFIG)
	$(MAKE) --no-print-directory synth-default

# The testbench instantiates btw_top with parameters, so the netlist's module
# is renamed and dv/gate/btw_gate_top.sv takes its name.
$(GATE_NETLIST): $(GATE_SYNTH_NETLIST)
	@mkdir -p $(@D)
	sed '0,/^module btw_top(/s//module btw_top_netlist(/' $< > $@.tmp
	@test $$(grep -c '^module btw_top_netlist(' $@.tmp) -eq 1 \
		|| { echo "no module btw_top in $<"; exit 1; }
	@mv $@.tmp $@

# a run passes on exit 0 with the closing line "N passed, 0 failed"
define gate_check
	@mkdir -p $(GATE_DIR)
	@status=0; \
	timeout $(GATE_TIMEOUT) $(1) > $(2) 2>&1 || status=$$?; \
	tail -n 5 $(2); \
	if [ $$status -ne 0 ]; then echo "FAIL $(3): exit $$status ($(2))"; exit 1; fi; \
	grep -q '^[0-9]* passed, 0 failed$$' $(2) || { echo "FAIL $(3): no passing closing line ($(2))"; exit 1; }; \
	echo "pass $(3)"
endef

gate: check-gate $(GATE_NETLIST)
	$(call gate_check,$(GATE_SIM) -f dv/gate/btw_gate_tb.f $(TB_MODEL) --top tb --seed $(SEED) \
		+test=$(GATE_TEST) +seed=$(SEED) +cases=$(TB_CASES),$(GATE_DIR)/$(GATE_TEST).$(SEED).log,gate $(GATE_TEST))

# every length runs even after one fails, and the target fails if any did
GATE_RESET_RUNS = $(GATE_RESET_CYCLES:%=gate-reset-%)

.PHONY: $(GATE_RESET_RUNS)

gate-reset: check-gate $(GATE_NETLIST)
	@status=0; \
	for run in $(GATE_RESET_RUNS); do \
	  $(MAKE) --no-print-directory $$run || status=1; \
	done; \
	exit $$status

$(GATE_RESET_RUNS): gate-reset-%: check-gate $(GATE_NETLIST)
	$(call gate_check,$(GATE_SIM) dv/gate/btw_gate_top.sv dv/gate/btw_gate_reset_tb.sv \
		--top btw_gate_reset_tb $(call SIM_TOP_PARAM,ResetCycles=$*),$(GATE_DIR)/reset.$*.log,gate-reset $*)

tcp_ctrl_root := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../../..)
BUILD ?= build
SEED ?= 1
VERILATOR ?= verilator

tcp_ctrl_build := $(abspath $(if $(filter /%,$(BUILD)),$(BUILD),$(tcp_ctrl_root)/$(BUILD)))/unit-tcp-ctrl
tcp_ctrl_files := dv/tcp/unit/ctrl/btw_tcp_ctrl_tb.f
tcp_ctrl_vflags := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique $(UNIT_BUILD_FLAGS)

.PHONY: unit-tcp-ctrl

# the same bench in both simulators, the four-state one from a random register state
unit-tcp-ctrl:
	@test -n "$(SIM_RUN)" || { echo "unit-tcp-ctrl: SIM_RUN is not set, include tools/tools.mk"; exit 1; }
	@mkdir -p $(tcp_ctrl_build)
	cd $(tcp_ctrl_root) && $(VERILATOR) $(tcp_ctrl_vflags) -f $(tcp_ctrl_files) \
		--top-module btw_tcp_ctrl_tb --Mdir $(tcp_ctrl_build)/obj -o btw_tcp_ctrl_tb \
		> $(tcp_ctrl_build)/build.log 2>&1 || { cat $(tcp_ctrl_build)/build.log; exit 1; }
	$(tcp_ctrl_build)/obj/btw_tcp_ctrl_tb +verilator+seed+$(SEED) +verilator+rand+reset+2 \
		> $(tcp_ctrl_build)/run.log 2>&1; status=$$?; grep -E "PASS|FAIL|rror" $(tcp_ctrl_build)/run.log | tail -n 5; \
		grep -q "PASS" $(tcp_ctrl_build)/run.log && exit $$status || exit 1
	cd $(tcp_ctrl_root) && $(SIM_RUN) -f $(tcp_ctrl_files) --top btw_tcp_ctrl_tb --seed $(SEED) \
		$(call SIM_RANDOM_STATE,$(SEED),btw_tcp_ctrl) > $(tcp_ctrl_build)/sim.log 2>&1; \
		status=$$?; grep -E "PASS|FAIL|rror" $(tcp_ctrl_build)/sim.log | tail -n 5; \
		grep -q "PASS" $(tcp_ctrl_build)/sim.log && exit $$status || exit 1

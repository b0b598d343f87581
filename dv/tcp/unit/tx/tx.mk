tx_root := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../../..)
BUILD ?= build
SEED ?= 1
VERILATOR ?= verilator

tx_build := $(abspath $(if $(filter /%,$(BUILD)),$(BUILD),$(tx_root)/$(BUILD)))/unit-tcp-tx
tx_files := dv/tcp/unit/tx/btw_tcp_tx_tb.f
tx_sources := $(addprefix $(tx_root)/,$(shell cat $(tx_root)/$(tx_files)))
tx_vflags := --binary --timing --assert -Wall dv/tcp/unit/tx/btw_tcp_tx_tb.vlt -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-UNDRIVEN \
	--x-assign unique --x-initial unique $(UNIT_BUILD_FLAGS)

# every check reports before the run ends, so $error must not stop it
tx_run := +verilator+seed+$(SEED) +verilator+rand+reset+2 +verilator+error+limit+100000

.PHONY: unit-tcp-tx unit-tcp-tx-vl unit-tcp-tx-sim

unit-tcp-tx: unit-tcp-tx-vl unit-tcp-tx-sim

unit-tcp-tx-vl: $(tx_build)/obj/btw_tcp_tx_tb
	$(tx_build)/obj/btw_tcp_tx_tb $(tx_run) > $(tx_build)/vl.log 2>&1; \
		status=$$?; tail -n 8 $(tx_build)/vl.log; exit $$status

$(tx_build)/obj/btw_tcp_tx_tb: $(tx_sources) $(tx_root)/$(tx_files)
	@mkdir -p $(tx_build)
	cd $(tx_root) && $(VERILATOR) $(tx_vflags) -f $(tx_files) --top-module btw_tcp_tx_tb \
		--Mdir $(tx_build)/obj -o btw_tcp_tx_tb > $(tx_build)/build.log 2>&1 \
		|| { cat $(tx_build)/build.log; exit 1; }

# the four-state simulator, from a random register state of the unit
unit-tcp-tx-sim:
	@test -n "$(SIM_RUN)" || { echo "unit-tcp-tx-sim: SIM_RUN is not set, include tools/tools.mk"; exit 1; }
	@mkdir -p $(tx_build)
	cd $(tx_root) && $(SIM_RUN) -f $(tx_files) --top btw_tcp_tx_tb --seed $(SEED) \
		$(call SIM_RANDOM_STATE,$(SEED),btw_tcp_tx) > $(tx_build)/sim.log 2>&1; \
		status=$$?; tail -n 8 $(tx_build)/sim.log; exit $$status

conn_root := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../../..)
BUILD ?= build
SEED ?= 1
VERILATOR ?= verilator

conn_build := $(abspath $(if $(filter /%,$(BUILD)),$(BUILD),$(conn_root)/$(BUILD)))/unit-tcp-conn
conn_files := dv/tcp/unit/conn/btw_tcp_conn_tb.f
conn_vflags := --binary --timing --assert -Wall dv/tcp/unit/conn/btw_tcp_conn_tb.vlt \
	--x-assign unique --x-initial unique $(UNIT_BUILD_FLAGS)
conn_run := +verilator+seed+$(SEED) +verilator+rand+reset+2

.PHONY: unit-tcp-conn

# both simulators, the four-state one from a random register state
unit-tcp-conn:
	@test -n "$(SIM_RUN)" || { echo "unit-tcp-conn: SIM_RUN is not set, include tools/tools.mk"; exit 1; }
	@mkdir -p $(conn_build)
	cd $(conn_root) && $(VERILATOR) $(conn_vflags) -f $(conn_files) --top btw_tcp_conn_tb \
		--Mdir $(conn_build)/obj -o btw_tcp_conn_tb > $(conn_build)/build.log 2>&1 \
		|| { cat $(conn_build)/build.log; exit 1; }
	$(conn_build)/obj/btw_tcp_conn_tb $(conn_run) > $(conn_build)/run.log 2>&1; \
		status=$$?; tail -n 5 $(conn_build)/run.log; exit $$status
	cd $(conn_root) && $(SIM_RUN) -f $(conn_files) --top btw_tcp_conn_tb --seed $(SEED) \
		$(call SIM_RANDOM_STATE,$(SEED),btw_tcp_conn) > $(conn_build)/sim.log 2>&1; \
		status=$$?; tail -n 5 $(conn_build)/sim.log; exit $$status

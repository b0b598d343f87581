tcp_sndbuf_root := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../../..)
BUILD ?= build
SEED ?= 1
VERILATOR ?= verilator

tcp_sndbuf_build := $(abspath $(if $(filter /%,$(BUILD)),$(BUILD),$(tcp_sndbuf_root)/$(BUILD)))/unit-tcp-sndbuf
tcp_sndbuf_files := dv/tcp/unit/sndbuf/btw_tcp_sndbuf_tb.f
tcp_sndbuf_vflags := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique $(UNIT_BUILD_FLAGS)

.PHONY: unit-tcp-sndbuf

# the same bench in both simulators, the four-state one from a random register state
unit-tcp-sndbuf:
	@test -n "$(SIM_RUN)" || { echo "unit-tcp-sndbuf: SIM_RUN is not set, include tools/tools.mk"; exit 1; }
	@mkdir -p $(tcp_sndbuf_build)
	cd $(tcp_sndbuf_root) && $(VERILATOR) $(tcp_sndbuf_vflags) -f $(tcp_sndbuf_files) \
		--top-module btw_tcp_sndbuf_tb --Mdir $(tcp_sndbuf_build)/obj -o btw_tcp_sndbuf_tb \
		> $(tcp_sndbuf_build)/build.log 2>&1 || { cat $(tcp_sndbuf_build)/build.log; exit 1; }
	$(tcp_sndbuf_build)/obj/btw_tcp_sndbuf_tb +verilator+seed+$(SEED) +verilator+rand+reset+2 \
		> $(tcp_sndbuf_build)/run.log 2>&1; status=$$?; grep -E "PASS|FAIL|rror" $(tcp_sndbuf_build)/run.log | tail -n 5; \
		grep -q "PASS" $(tcp_sndbuf_build)/run.log && exit $$status || exit 1
	cd $(tcp_sndbuf_root) && $(SIM_RUN) -f $(tcp_sndbuf_files) --top btw_tcp_sndbuf_tb --seed $(SEED) \
		$(call SIM_RANDOM_STATE,$(SEED),btw_tcp_sndbuf) > $(tcp_sndbuf_build)/sim.log 2>&1; \
		status=$$?; grep -E "PASS|FAIL|rror" $(tcp_sndbuf_build)/sim.log | tail -n 5; \
		grep -q "PASS" $(tcp_sndbuf_build)/sim.log && exit $$status || exit 1

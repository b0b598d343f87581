TCP_RX_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

ifndef SIM_RUN
include tools/tools.mk
endif

BUILD ?= build

TCP_RX_OUT := $(BUILD)/unit-tcp-rx
TCP_RX_SOURCES := $(filter-out -f %,$(shell cat $(TCP_RX_DIR)/rx.f)) $(shell cat rtl/macros/btw_macros.f)
TCP_RX_SEEDS ?= 1 2 3
VERILATOR ?= verilator

.PHONY: unit-tcp-rx unit-tcp-rx-sim unit-tcp-rx-vl

unit-tcp-rx: unit-tcp-rx-sim unit-tcp-rx-vl

unit-tcp-rx-sim:
	@mkdir -p $(TCP_RX_OUT)
	@for seed in $(TCP_RX_SEEDS); do \
	  echo "tcp rx, simulator, seed $$seed"; \
	  $(SIM_RUN) -f $(TCP_RX_DIR)/rx.f --top btw_tcp_rx_tb --seed $$seed \
	    $(call SIM_RANDOM_STATE,$$seed,btw_tcp_rx) +seed=$$seed \
	    > $(TCP_RX_OUT)/sim_$$seed.log 2>&1 || { tail -20 $(TCP_RX_OUT)/sim_$$seed.log; exit 1; }; \
	  grep "passed" $(TCP_RX_OUT)/sim_$$seed.log || exit 1; \
	done

unit-tcp-rx-vl: $(TCP_RX_OUT)/vl/tb
	@for seed in $(TCP_RX_SEEDS); do \
	  echo "tcp rx, Verilator, seed $$seed"; \
	  $(TCP_RX_OUT)/vl/tb +verilator+seed+$$seed +verilator+rand+reset+2 +seed=$$seed || exit 1; \
	done

$(TCP_RX_OUT)/vl/tb: $(TCP_RX_SOURCES) $(TCP_RX_DIR)/rx.f
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique -f $(TCP_RX_DIR)/rx.f --top-module btw_tcp_rx_tb \
	  -Mdir $(@D) -o tb > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

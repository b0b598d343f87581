pos_mac_root := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= build
SEED ?= 1
VERILATOR ?= verilator

ifndef SIM_RUN
include $(pos_mac_root)/tools/tools.mk
endif

pos_mac_build = $(abspath $(BUILD))/unit-pos_mac
pos_mac_vflags := --binary --timing --assert -Wall -j 0 --x-assign unique --x-initial unique \
	$(UNIT_BUILD_FLAGS) dv/unit/pos_mac/pos_mac.vlt
pos_mac_args = +tb_seed=$(SEED)

.PHONY: unit-pos_mac unit-pos_mac-sim

# position pipeline and option table against the testbench model
unit-pos_mac:
	@mkdir -p $(pos_mac_build)
	cd $(pos_mac_root) && $(VERILATOR) $(pos_mac_vflags) -f dv/unit/pos_mac/pos_mac.f \
		--top btw_pos_mac_tb --Mdir $(pos_mac_build)/verilator -o btw_pos_mac_tb \
		> $(pos_mac_build)/build.log 2>&1 || { cat $(pos_mac_build)/build.log; exit 1; }
	$(pos_mac_build)/verilator/btw_pos_mac_tb $(pos_mac_args) +verilator+seed+$(SEED) \
		+verilator+rand+reset+2

# the same test in the four-state simulator
unit-pos_mac-sim:
	@mkdir -p $(pos_mac_build)
	cd $(pos_mac_root) && $(SIM_RUN) -f dv/unit/pos_mac/pos_mac.f --top btw_pos_mac_tb \
		$(pos_mac_args)

lot_round_root := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= build
SEED ?= 1
VERILATOR ?= verilator

# The sweep covers every lot value by default. LOT_STRIDE > 1 thins it for
# slower simulators, and the last lot value is always included.
LOT_STRIDE ?= 1
RANDOM_OPS ?= 40000

lot_round_build := $(abspath $(if $(filter /%,$(BUILD)),$(BUILD),$(lot_round_root)/$(BUILD)))/unit-lot_round
lot_round_vflags := --binary --timing --assert -Wall dv/unit/lot_round/lot_round.vlt \
	--build-jobs 0 $(UNIT_BUILD_FLAGS) -CFLAGS -O1 \
	--x-assign unique --x-initial unique
lot_round_run := +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	+lot_stride=$(LOT_STRIDE) +random_ops=$(RANDOM_OPS)

.PHONY: unit-lot_round

unit-lot_round:
	@mkdir -p $(lot_round_build)
	cd $(lot_round_root) && $(VERILATOR) $(lot_round_vflags) -f dv/unit/lot_round/lot_round.f \
		--top tb --Mdir $(lot_round_build)/obj -o lot_round_tb \
		> $(lot_round_build)/build.log 2>&1 \
		|| { cat $(lot_round_build)/build.log; exit 1; }
	$(lot_round_build)/obj/lot_round_tb $(lot_round_run) > $(lot_round_build)/run.log 2>&1; \
		status=$$?; tail -n 20 $(lot_round_build)/run.log; exit $$status

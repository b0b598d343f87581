common_root := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(abspath $(common_root)/../build)
SEED ?= 1
VERILATOR ?= verilator

common_build := $(BUILD_DIR)/common
common_tests := btw_secded_tb btw_ram_sp_tb btw_ram_1r1w_tb btw_fifo_tb
common_vflags := --binary --timing --assert -Wall --x-assign unique --x-initial unique \
	$(UNIT_BUILD_FLAGS) dv/unit/common/btw_common.vlt
common_run := +verilator+seed+$(SEED) +verilator+rand+reset+2

.PHONY: unit-common unit-common-shape-errors unit-common-fifo-checker \
	$(common_tests:%=unit-common-%)

unit-common: $(common_tests:%=unit-common-%) unit-common-shape-errors unit-common-fifo-checker

$(common_tests:%=unit-common-%): unit-common-%:
	@mkdir -p $(common_build)
	cd $(common_root) && $(VERILATOR) $(common_vflags) -f dv/unit/common/$*.f --top $* \
		--Mdir $(common_build)/$* -o $* > $(common_build)/$*.build.log 2>&1 \
		|| { cat $(common_build)/$*.build.log; exit 1; }
	$(common_build)/$*/$* $(common_run)

# shapes with no macro tiling must stop elaboration
unit-common-shape-errors:
	@mkdir -p $(common_build)
	cd $(common_root) && ! $(VERILATOR) --lint-only -f rtl/macros/btw_macros.f \
		rtl/common/btw_ram_sp.sv --top btw_ram_sp -GDepth=1000 -GWidth=16 \
		> $(common_build)/shape_sp.log 2>&1
	grep "no macro tiling for 1000 x 16" $(common_build)/shape_sp.log
	cd $(common_root) && ! $(VERILATOR) --lint-only -f rtl/macros/btw_macros.f \
		rtl/common/btw_ram_1r1w.sv --top btw_ram_1r1w -GDepth=100 -GWidth=64 \
		> $(common_build)/shape_1r1w.log 2>&1
	grep "no macro tiling for 100 x 64" $(common_build)/shape_1r1w.log

# the bound checker must stop a run that pushes into a full FIFO
unit-common-fifo-checker: unit-common-btw_fifo_tb
	! $(common_build)/btw_fifo_tb/btw_fifo_tb $(common_run) +illegal_push \
		> $(common_build)/fifo_illegal.log 2>&1
	grep "push into a full FIFO" $(common_build)/fifo_illegal.log

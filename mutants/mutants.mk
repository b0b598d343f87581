mutants_root := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BUILD ?= build
MUTANT_JOBS ?= 4
PYTHON ?= python3

mutants_build = $(abspath $(BUILD))/mutants

# the unit test that must catch a fault in each group of files
mutants_tests := \
	rtl/common/btw_fifo=unit-common-btw_fifo_tb \
	rtl/common/btw_ram_1r1w=unit-common-btw_ram_1r1w_tb \
	rtl/common/btw_ram_sp=unit-common-btw_ram_sp_tb \
	rtl/common/btw_secded_=unit-common-btw_secded_tb \
	rtl/units/btw_opt_tbl=unit-pos_mac \
	rtl/units/btw_pos_=unit-pos_mac \
	rtl/units/btw_lot_=unit-lot_round \
	rtl/units/btw_hedge_q=unit-orders \
	rtl/units/btw_tx_=unit-orders \
	rtl/units/btw_rx_parse=unit-rx_parse

.PHONY: mutants mutants-draw

# every row must be killed by its test, apart from at most two waived rows
mutants:
	cd $(mutants_root) && $(PYTHON) mutants/run.py --table mutants/table.csv \
		--build $(mutants_build) --jobs $(MUTANT_JOBS)

# adds rows to the table and never moves one; commit the table before running new rows
mutants-draw:
	cd $(mutants_root) && $(PYTHON) mutants/draw.py --table mutants/table.csv --seed 1 \
		--count 30 $(addprefix --test ,$(mutants_tests)) \
		$$(git ls-files 'rtl/units/*.sv' 'rtl/common/*.sv')

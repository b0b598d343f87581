BUILD ?= build
VERILATOR ?= verilator

ORDERS_DIR := dv/unit/orders
ORDERS_BUILD := $(BUILD)/unit-orders
ORDERS_FILES := $(ORDERS_DIR)/btw_orders_tb.f
ORDERS_SOURCES := $(shell grep -v '^-' $(ORDERS_FILES))
ORDERS_SEED ?= 1

# the package serves every unit, so parameters these two units do not use are expected
ORDERS_VFLAGS := --binary --timing --assert -Wall -Wno-UNUSEDPARAM -j 0 $(UNIT_BUILD_FLAGS) \
	--top-module btw_orders_tb -f $(ORDERS_FILES)

.PHONY: unit-orders
# the slim model is built after the coalescing run passes, so a failing
# mutant does not pay for it
unit-orders: $(ORDERS_BUILD)/coalesce/sim
	$(ORDERS_BUILD)/coalesce/sim +verilator+seed+$(ORDERS_SEED)
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(ORDERS_BUILD)/slim/sim
	$(ORDERS_BUILD)/slim/sim +verilator+seed+$(ORDERS_SEED)

$(ORDERS_BUILD)/coalesce/sim: $(ORDERS_SOURCES) $(ORDERS_FILES)
	mkdir -p $(@D)
	$(VERILATOR) $(ORDERS_VFLAGS) -GCoalesce=1 --Mdir $(@D) -o sim

$(ORDERS_BUILD)/slim/sim: $(ORDERS_SOURCES) $(ORDERS_FILES)
	mkdir -p $(@D)
	$(VERILATOR) $(ORDERS_VFLAGS) -GCoalesce=0 --Mdir $(@D) -o sim

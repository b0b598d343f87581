# unit bench of the message unit, run from the repository root in both simulators
BUILD ?= build
SEED ?= 1
VERILATOR ?= verilator

MSG_IN_DIR := dv/tcp/unit/msg_in
MSG_IN_BUILD := $(BUILD)/unit-tcp-msg_in
MSG_IN_FILES := $(MSG_IN_DIR)/msg_in.f
MSG_IN_SOURCES := $(shell grep -v '^-' $(MSG_IN_FILES))

# the views carry fields of units that the bench ties off, and the bench's
# model runs with blocking assignments in clocked tasks
MSG_IN_VFLAGS := --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-BLKSEQ \
	--x-assign unique --x-initial unique $(UNIT_BUILD_FLAGS) \
	--top-module btw_tcp_msg_in_tb -f $(MSG_IN_FILES)

.PHONY: unit-tcp-msg_in

# Verilator first, then the four-state simulator from a random register state
unit-tcp-msg_in: $(MSG_IN_BUILD)/vl/sim
	$(MSG_IN_BUILD)/vl/sim +verilator+seed+$(SEED) +verilator+rand+reset+2 \
		> $(MSG_IN_BUILD)/vl.log 2>&1; status=$$?; grep -v "^- " $(MSG_IN_BUILD)/vl.log | tail -n 3; exit $$status
	@test -n "$(SIM_RUN)" || { echo "unit-tcp-msg_in: SIM_RUN is not set, include tools/tools.mk"; exit 1; }
	$(SIM_RUN) -f $(MSG_IN_FILES) --top btw_tcp_msg_in_tb --seed $(SEED) \
		$(call SIM_RANDOM_STATE,$(SEED),btw_tcp_msg_in) \
		> $(MSG_IN_BUILD)/sim.log 2>&1; status=$$?; tail -n 3 $(MSG_IN_BUILD)/sim.log; exit $$status

$(MSG_IN_BUILD)/vl/sim: $(MSG_IN_SOURCES) $(MSG_IN_FILES)
	@mkdir -p $(@D)
	$(VERILATOR) $(MSG_IN_VFLAGS) --Mdir $(@D) -o sim > $(@D)/build.log 2>&1 \
		|| { cat $(@D)/build.log; exit 1; }

ctrl_root := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= build
SEED ?= 1
VERILATOR ?= verilator

ctrl_build := $(abspath $(if $(filter /%,$(BUILD)),$(BUILD),$(ctrl_root)/$(BUILD)))/unit-ctrl
ctrl_files := dv/unit/ctrl/btw_ctrl_tb.f
ctrl_vflags := --binary --timing --assert -Wall dv/unit/ctrl/btw_ctrl_tb.vlt \
	--x-assign unique --x-initial unique $(UNIT_BUILD_FLAGS)

# every check reports before the run ends, so $error must not stop it
ctrl_run := +verilator+seed+$(SEED) +verilator+rand+reset+2 +verilator+error+limit+100000

.PHONY: unit-ctrl unit-ctrl-sim

unit-ctrl:
	@mkdir -p $(ctrl_build)
	cd $(ctrl_root) && $(VERILATOR) $(ctrl_vflags) -f $(ctrl_files) --top btw_ctrl_tb \
		--Mdir $(ctrl_build)/obj -o btw_ctrl_tb > $(ctrl_build)/build.log 2>&1 \
		|| { cat $(ctrl_build)/build.log; exit 1; }
	$(ctrl_build)/obj/btw_ctrl_tb $(ctrl_run) > $(ctrl_build)/run.log 2>&1; \
		status=$$?; tail -n 20 $(ctrl_build)/run.log; exit $$status

# the same test in the four-state simulator, default and slim builds, from a
# random register state
unit-ctrl-sim:
	@test -n "$(SIM_RUN)" || { echo "unit-ctrl-sim: SIM_RUN is not set, include tools/tools.mk"; exit 1; }
	@mkdir -p $(ctrl_build)
	cd $(ctrl_root) && $(SIM_RUN) -f $(ctrl_files) --top btw_ctrl_tb --seed $(SEED) \
		$(call SIM_RANDOM_STATE,$(SEED),btw_ctrl) > $(ctrl_build)/sim_default.log 2>&1; \
		status=$$?; tail -n 5 $(ctrl_build)/sim_default.log; exit $$status
	cd $(ctrl_root) && $(SIM_RUN) -f $(ctrl_files) --top btw_ctrl_tb --seed $(SEED) \
		$(call SIM_TOP_PARAM,LineBEnable=0) $(call SIM_TOP_PARAM,Coalesce=0) \
		$(call SIM_RANDOM_STATE,$(SEED),btw_ctrl) > $(ctrl_build)/sim_slim.log 2>&1; \
		status=$$?; tail -n 5 $(ctrl_build)/sim_slim.log; exit $$status

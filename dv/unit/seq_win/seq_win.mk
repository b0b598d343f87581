# unit bench of the sequence window, run from the repository root
BUILD ?= build
SEQ_WIN_DIR := $(BUILD)/unit-seq_win
# seeds of the default build's run, whose random scenarios differ by seed;
# 7 is a seed on which the verdict order broke before the interlock
SEQ_WIN_SEED ?= 1
SEQ_WIN_SEEDS ?= $(SEQ_WIN_SEED) 7
# most scenarios drive the window faster than the ports, which turns off the
# early-release checker's port-timing wait bound
SEQ_WIN_PLUSARGS ?= +window_unpaced
SEQ_WIN_SRC := $(shell sed -n 's/^\([a-z].*\.svh\?\)$$/\1/p' dv/unit/seq_win/seq_win.f) \
	dv/unit/seq_win/seq_win_scenarios.svh

# waivers: package constants other units use, bench variables that are
# passed as int and read in part, and the model class in its package file
SEQ_WIN_VFLAGS := --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
	-Wno-DECLFILENAME -j 0 $(UNIT_BUILD_FLAGS) \
	--top-module tb -f dv/unit/seq_win/seq_win.f

.PHONY: unit-seq_win unit-seq_win-seeds

# the slim model is built after the default runs pass, so a failing mutant
# does not pay for it
unit-seq_win: $(SEQ_WIN_DIR)/default/Vtb
	@set -e; for seed in $(SEQ_WIN_SEEDS); do \
	  echo "unit-seq_win: default build, seed $$seed"; \
	  $(SEQ_WIN_DIR)/default/Vtb +verilator+seed+$$seed $(SEQ_WIN_PLUSARGS); \
	done
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(SEQ_WIN_DIR)/slim/Vtb
	$(SEQ_WIN_DIR)/slim/Vtb +verilator+seed+$(SEQ_WIN_SEED) $(SEQ_WIN_PLUSARGS)

# every seed from 1 to 10 of the default build
unit-seq_win-seeds: $(SEQ_WIN_DIR)/default/Vtb
	@set -e; for seed in 1 2 3 4 5 6 7 8 9 10; do \
	  echo "unit-seq_win: default build, seed $$seed"; \
	  $(SEQ_WIN_DIR)/default/Vtb +verilator+seed+$$seed $(SEQ_WIN_PLUSARGS); \
	done

$(SEQ_WIN_DIR)/default/Vtb: $(SEQ_WIN_SRC)
	mkdir -p $(SEQ_WIN_DIR)/default
	verilator $(SEQ_WIN_VFLAGS) -GLineBEnable=1 --Mdir $(SEQ_WIN_DIR)/default -o Vtb

$(SEQ_WIN_DIR)/slim/Vtb: $(SEQ_WIN_SRC)
	mkdir -p $(SEQ_WIN_DIR)/slim
	verilator $(SEQ_WIN_VFLAGS) -GLineBEnable=0 --Mdir $(SEQ_WIN_DIR)/slim -o Vtb

BUILD ?= build

RX_PARSE_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
RX_PARSE_OUT := $(BUILD)/unit-rx_parse
RX_PARSE_SOURCES := $(addprefix $(RX_PARSE_DIR)/,$(shell cat $(RX_PARSE_DIR)/rx_parse.f))
RX_PARSE_SEEDS ?= 1 2 3

# btw_pkg serves every unit, so a build of one unit leaves most of its parameters unused
RX_PARSE_WAIVERS := -Wno-UNUSEDPARAM

.PHONY: unit-rx_parse
unit-rx_parse: $(RX_PARSE_OUT)/tb
	@for seed in $(RX_PARSE_SEEDS); do \
	  echo "rx_parse seed $$seed"; \
	  $(RX_PARSE_OUT)/tb +verilator+seed+$$seed || exit 1; \
	done

$(RX_PARSE_OUT)/tb: $(RX_PARSE_SOURCES) $(RX_PARSE_DIR)/rx_parse.f
	mkdir -p $(RX_PARSE_OUT)
	verilator --binary --timing --assert -Wall $(RX_PARSE_WAIVERS) $(UNIT_BUILD_FLAGS) \
	  -F $(RX_PARSE_DIR)/rx_parse.f --top-module btw_rx_parse_tb \
	  -Mdir $(RX_PARSE_OUT) -o tb

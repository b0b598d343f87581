formal_root := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BUILD ?= build
SBY ?= sby

formal_build = $(abspath $(BUILD))/formal
# longest first, so that make -j starts the window proof before the short ones
formal_proofs := btw_seq_win btw_hedge_q btw_secded btw_pos_undo btw_tx_build btw_tcp_rx_fifo btw_fifo btw_tcp_tx_slots btw_tcp_sndbuf btw_tcp_conn_rr

.PHONY: formal $(formal_proofs:%=formal-%)

formal: $(formal_proofs:%=formal-%)

# every task of a proof must pass, so a failed, undecided or timed-out task
# fails the target, and a bounded task names its depth
$(formal_proofs:%=formal-%): formal-%:
	@mkdir -p $(formal_build)
	cd $(formal_root) && $(SBY) -f --prefix $(formal_build)/$* formal/$*.sby \
		> $(formal_build)/$*.log 2>&1 || true
	@status=0; \
	for task in $$(sed -n '/^\[tasks\]/,/^$$/{/^\[/d;/^$$/d;s/ .*//;p}' $(formal_root)/formal/$*.sby); do \
	  result=$$(cut -d' ' -f1 $(formal_build)/$*_$$task/status 2>/dev/null); \
	  mode=$$(sed -n "s/^\($$task: \)\{0,1\}mode //p" $(formal_root)/formal/$*.sby | tail -1); \
	  depth=$$(sed -n "s/^\($$task: \)\{0,1\}depth //p" $(formal_root)/formal/$*.sby | tail -1); \
	  bound=$$([ "$$mode" = bmc ] && echo " (bounded, depth $$depth)"); \
	  echo "formal $*/$$task: $${result:-NO RESULT}$$bound"; \
	  [ "$$result" = PASS ] || status=1; \
	done; \
	[ $$status = 0 ] || { grep -h "summary\|DONE" $(formal_build)/$*.log; exit 1; }

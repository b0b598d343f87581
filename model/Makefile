BUILD ?= build
RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
THREADS ?= $(shell nproc)

FAULTS = fault_no_e_forward fault_park_twice fault_replay_committed \
  fault_replay_first fault_park_own fault_no_interlock \
  fault_tcp_fast_path_max fault_tcp_no_gap fault_tcp_fin_no_stop \
  fault_tcp_error_keeps_sch fault_tcp_drop_keeps_sch

.PHONY: all feed pipe park park_short tcp counterexamples

all: feed pipe park park_short tcp counterexamples

$(BUILD)/%: %.m
	@mkdir -p $(BUILD)
	$(RUMUR) --deadlock-detection stuck --threads $(THREADS) --output $@.c $<
	$(CC) $(CFLAGS) -o $@ $@.c -lpthread

# every model must finish with no error
feed: $(BUILD)/btw_feed
	$(BUILD)/btw_feed > $(BUILD)/feed.log 2>&1; status=$$?; tail -4 $(BUILD)/feed.log; exit $$status

pipe: $(BUILD)/btw_window_pipe
	$(BUILD)/btw_window_pipe > $(BUILD)/pipe.log 2>&1; status=$$?; tail -4 $(BUILD)/pipe.log; exit $$status

park: $(BUILD)/btw_window_park
	$(BUILD)/btw_window_park > $(BUILD)/park.log 2>&1; status=$$?; tail -4 $(BUILD)/park.log; exit $$status

# the parking model with a verdict-to-record gap of 2, no more than the parked
# copies per line, where the interlock must hold a record at least once
$(BUILD)/park_short.m: btw_window_park.m
	@mkdir -p $(BUILD)
	sed -e 's/^  FRAME_GAP: 9;/  FRAME_GAP: 2;/' -e 's/^  QUEUE: 1;/  QUEUE: 2;/' $< > $@
	echo 'cover "a record waits on the interlock" held(0) | held(1);' >> $@
	[ $$(diff $< $@ | grep -c '^>') -eq 3 ]

$(BUILD)/park_short: $(BUILD)/park_short.m
	$(RUMUR) --deadlock-detection stuck --threads $(THREADS) --output $@.c $<
	$(CC) $(CFLAGS) -o $@ $@.c -lpthread

park_short: $(BUILD)/park_short
	$(BUILD)/park_short > $(BUILD)/park_short.log 2>&1; status=$$?; grep -h 'cover' $(BUILD)/park_short.log; tail -4 $(BUILD)/park_short.log; exit $$status

tcp: $(BUILD)/btw_tcp_send
	$(BUILD)/btw_tcp_send > $(BUILD)/tcp.log 2>&1; status=$$?; tail -4 $(BUILD)/tcp.log; exit $$status

# deliberate faults in copies of the models: each must give a counterexample.
# A copy identical to its model fails the target.
$(BUILD)/fault_no_e_forward.m: btw_window_pipe.m
	@mkdir -p $(BUILD)
	sed 's/FORWARD_E: true;/FORWARD_E: false;/' $< > $@
	! cmp -s $< $@

$(BUILD)/fault_park_twice.m: btw_feed.m
	@mkdir -p $(BUILD)
	sed 's/ | (exists m: line_t do park\[m\]\[n\] endexists) | / | /' $< > $@
	! cmp -s $< $@

$(BUILD)/fault_replay_committed.m: btw_feed.m
	@mkdir -p $(BUILD)
	sed 's/        if park_open\[other(l)\]\[n\] then/        if false then/' $< > $@
	! cmp -s $< $@

# a queued verdict sends its replays ahead of its rollback
$(BUILD)/fault_replay_first.m: btw_window_park.m
	@mkdir -p $(BUILD)
	sed -e 's/load_replay := direct | !head_verdict_left;/load_replay := direct | any_left;/' \
	  -e 's/elsif next_load & head_verdict_left then/elsif next_load \& head_verdict_left \& !any_left then/' $< > $@
	[ $$(diff $< $@ | grep -c '^>') -eq 2 ]

# a record is parked again on a line that already holds a copy of its number
$(BUILD)/fault_park_own.m: btw_window_park.m
	@mkdir -p $(BUILD)
	sed 's/parked_own := frame\[other(l)\].open & park_mask(l, k, false);/parked_own := false;/' $< > $@
	! cmp -s $< $@

# the old rule: no interlock, and the per-line order rests on the same short gap
$(BUILD)/fault_no_interlock.m: btw_window_park.m
	@mkdir -p $(BUILD)
	sed -e 's/^  FRAME_GAP: 9;/  FRAME_GAP: 2;/' -e 's/^  QUEUE: 1;/  QUEUE: 2;/' \
	  -e 's/^  INTERLOCK: true;/  INTERLOCK: false;/' $< > $@
	[ $$(diff $< $@ | grep -c '^>') -eq 3 ]

# the fast path and the deferred data keyed to MAX, with no SCH
$(BUILD)/fault_tcp_fast_path_max.m: btw_tcp_send.m
	@mkdir -p $(BUILD)
	sed 's/^  SCH_KEY: true;/  SCH_KEY: false;/' $< > $@
	! cmp -s $< $@

# the first beat waits only for the message's own room, with no free word
$(BUILD)/fault_tcp_no_gap.m: btw_tcp_send.m
	@mkdir -p $(BUILD)
	sed 's/^  GAP: true;/  GAP: false;/' $< > $@
	! cmp -s $< $@

# CLOSE sends the FIN at NXT once MAX reaches it and never stops the messages
$(BUILD)/fault_tcp_fin_no_stop.m: btw_tcp_send.m
	@mkdir -p $(BUILD)
	sed 's/^  CLOSE_STOPS: true;/  CLOSE_STOPS: false;/' $< > $@
	! cmp -s $< $@

$(BUILD)/fault_tcp_error_keeps_sch.m: btw_tcp_send.m
	@mkdir -p $(BUILD)
	sed 's/^  ERROR_RESTORES: true;/  ERROR_RESTORES: false;/' $< > $@
	! cmp -s $< $@

# a granted message aborted before its frame starts frees the slot only
$(BUILD)/fault_tcp_drop_keeps_sch.m: btw_tcp_send.m
	@mkdir -p $(BUILD)
	sed 's/^  DROP_RESTORES: true;/  DROP_RESTORES: false;/' $< > $@
	! cmp -s $< $@

counterexamples: $(addprefix $(BUILD)/,$(addsuffix .m,$(FAULTS)))
	@for fault in $(FAULTS); do \
	  $(RUMUR) --deadlock-detection stuck --threads $(THREADS) --output $(BUILD)/$$fault.c $(BUILD)/$$fault.m || exit 1; \
	  $(CC) $(CFLAGS) -o $(BUILD)/$$fault $(BUILD)/$$fault.c -lpthread || exit 1; \
	  if $(BUILD)/$$fault > $(BUILD)/$$fault.log 2>&1; then \
	    echo "$$fault: no counterexample"; exit 1; \
	  fi; \
	  grep -A2 'error trace for' $(BUILD)/$$fault.log | sed -n 3p | sed "s/^/$$fault: /"; \
	done

BUILD ?= build
RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
THREADS ?= $(shell nproc)

.PHONY: all feed pipe counterexamples

all: feed pipe counterexamples

$(BUILD)/%: %.m
	@mkdir -p $(BUILD)
	$(RUMUR) --deadlock-detection stuck --threads $(THREADS) --output $@.c $<
	$(CC) $(CFLAGS) -o $@ $@.c -lpthread

# both models must finish with no error
feed: $(BUILD)/btw_feed
	$(BUILD)/btw_feed > $(BUILD)/feed.log 2>&1; status=$$?; tail -4 $(BUILD)/feed.log; exit $$status

pipe: $(BUILD)/btw_window_pipe
	$(BUILD)/btw_window_pipe > $(BUILD)/pipe.log 2>&1; status=$$?; tail -4 $(BUILD)/pipe.log; exit $$status

# deliberate faults in copies of the models: each must give a counterexample
$(BUILD)/fault_no_e_forward.m: btw_window_pipe.m
	@mkdir -p $(BUILD)
	sed 's/FORWARD_E: true;/FORWARD_E: false;/' $< > $@

$(BUILD)/fault_park_twice.m: btw_feed.m
	@mkdir -p $(BUILD)
	sed 's/ | (exists m: line_t do park\[m\]\[n\] endexists) | / | /' $< > $@

$(BUILD)/fault_replay_committed.m: btw_feed.m
	@mkdir -p $(BUILD)
	sed 's/        if park_open\[other(l)\]\[n\] then/        if false then/' $< > $@

counterexamples: $(BUILD)/fault_no_e_forward.m $(BUILD)/fault_park_twice.m $(BUILD)/fault_replay_committed.m
	@for fault in fault_no_e_forward fault_park_twice fault_replay_committed; do \
	  cmp -s $(BUILD)/$$fault.m btw_feed.m && { echo "$$fault: fault not applied"; exit 1; }; \
	  $(RUMUR) --deadlock-detection stuck --threads $(THREADS) --output $(BUILD)/$$fault.c $(BUILD)/$$fault.m || exit 1; \
	  $(CC) $(CFLAGS) -o $(BUILD)/$$fault $(BUILD)/$$fault.c -lpthread || exit 1; \
	  if $(BUILD)/$$fault > $(BUILD)/$$fault.log 2>&1; then \
	    echo "$$fault: no counterexample"; exit 1; \
	  fi; \
	  grep -A2 'error trace for' $(BUILD)/$$fault.log | sed -n 3p | sed "s/^/$$fault: /"; \
	done

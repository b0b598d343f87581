BUILD ?= build
TCP_VENUE_DIR := $(BUILD)/tcp/venue
TCP_VENUE_SRC := dv/tcp/model/test_tcp_venue.c dv/tcp/model/btw_tcp_venue.c

.PHONY: tcp-venue

# venue peer model self-test, against its own stand-in for the committed stream
tcp-venue: $(TCP_VENUE_DIR)/test_tcp_venue
	$(TCP_VENUE_DIR)/test_tcp_venue

$(TCP_VENUE_DIR)/test_tcp_venue: $(TCP_VENUE_SRC) dv/tcp/model/btw_tcp_venue.h dv/tcp/model/btw_tcp_model.h
	@mkdir -p $(@D)
	$(CC) -O2 -Wall -Wextra -o $@ $(TCP_VENUE_SRC)

BUILD ?= build
TCP_MODEL_DIR := $(BUILD)/tcp/model

.PHONY: tcp-model

# reference model self-test
tcp-model: $(TCP_MODEL_DIR)/test_tcp_model
	$(TCP_MODEL_DIR)/test_tcp_model

$(TCP_MODEL_DIR)/test_tcp_model: dv/tcp/model/test_tcp_model.c dv/tcp/model/btw_tcp_model.c dv/tcp/model/btw_tcp_model.h
	@mkdir -p $(@D)
	$(CC) -O2 -Wall -Wextra -o $@ dv/tcp/model/test_tcp_model.c dv/tcp/model/btw_tcp_model.c

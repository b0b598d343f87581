`verilator_config
// the package serves every unit, so some constants are unused in any one of them
lint_off -rule UNUSEDPARAM -file "*rtl/tcp/btw_tcp_pkg.sv"
// the transmit unit's ACK count and its report of a control frame sent are
// kept for checkers and benches, since the receive and connection units
// compare against their own copies
lint_off -rule UNUSEDSIGNAL -file "*rtl/tcp/if/btw_tcp_view_if.sv" -match "*ack_sent*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tcp/if/btw_tcp_ctl_if.sv" -match "*sent*"

`verilator_config
// the package serves every unit, so some constants are unused in any one of them
lint_off -rule UNUSEDPARAM -file "*rtl/tcp/btw_tcp_pkg.sv"

`verilator_config

// the package and the interfaces serve every unit, and this test uses a few
lint_off -rule UNUSEDPARAM -file "*rtl/tcp/btw_tcp_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tcp/if/*.sv"

// testbench processes keep their bookkeeping in blocking assignments
lint_off -rule BLKSEQ -file "*dv/tcp/unit/conn/*.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/tcp/unit/conn/*.sv"

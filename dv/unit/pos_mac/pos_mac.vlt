`verilator_config

// the package and the interfaces serve every unit, and this test uses a few
lint_off -rule UNUSEDPARAM -file "*rtl/btw_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"

// the model class lives in the testbench package
lint_off -rule DECLFILENAME -file "*dv/unit/pos_mac/btw_pos_mac_tb_pkg.sv"

// testbench processes keep their bookkeeping in blocking assignments
lint_off -rule BLKSEQ -file "*dv/unit/pos_mac/*.sv"

// helpers take whole records of which a check reads only some fields
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/pos_mac/*.sv"

// random numbers, cycle counts and constants mix int, longint and field widths on purpose
lint_off -rule WIDTHEXPAND -file "*dv/unit/pos_mac/*.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/pos_mac/*.sv"

// counters start at zero and are kept by the monitor
lint_off -rule PROCASSINIT -file "*dv/unit/pos_mac/*.sv"

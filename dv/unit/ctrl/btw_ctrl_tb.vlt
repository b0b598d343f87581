`verilator_config

// the package and the interfaces serve every unit, and this test uses a few
lint_off -rule UNUSEDPARAM -file "*rtl/btw_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"

// testbench processes keep their bookkeeping in blocking assignments
lint_off -rule BLKSEQ -file "*dv/unit/ctrl/*.sv"

// testbench functions take whole words and records and check only some bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/ctrl/*.sv"

// the register model class lives in the testbench package
lint_off -rule DECLFILENAME -file "*dv/unit/ctrl/btw_ctrl_tb_pkg.sv"

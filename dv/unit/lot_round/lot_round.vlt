`verilator_config

// the package serves every unit, so a test of one unit leaves most of it unused
lint_off -rule UNUSEDPARAM -file "*rtl/btw_pkg.sv"

// the host op fields belong to the controller, which this test leaves out
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/btw_host_if.sv"

// the reference model computes in int and longint and truncates into packed fields on purpose
lint_off -rule WIDTH -file "*dv/unit/lot_round/lot_round_tb.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/lot_round/lot_round_tb.sv"

// the testbench top is named tb for every simulator
lint_off -rule DECLFILENAME -file "*dv/unit/lot_round/lot_round_tb.sv"

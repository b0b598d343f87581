`verilator_config

// the package serves every unit, so a test of one building block leaves most of it unused
lint_off -rule UNUSEDPARAM -file "*rtl/btw_pkg.sv"

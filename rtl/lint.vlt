`verilator_config
// the package and the interfaces serve every unit and both builds, so some
// constants and interface signals are unused in any one build
lint_off -rule UNUSEDPARAM -file "*rtl/btw_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/units/btw_win_pkg.sv"
// the window's checker takes whole structs and reads only some fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/btw_seq_win_chk.sv"

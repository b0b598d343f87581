[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang btw_pkg.sv btw_ord_if.sv btw_dep_if.sv btw_hop_if.sv btw_evt_if.sv btw_tx_layout.sv btw_tx_build.sv btw_tx_build_mutant.sv btw_tx_build_miter.sv --top btw_tx_build_miter
prep -top btw_tx_build_miter

[files]
rtl/btw_pkg.sv
rtl/if/btw_ord_if.sv
rtl/if/btw_dep_if.sv
rtl/if/btw_hop_if.sv
rtl/if/btw_evt_if.sv
rtl/units/btw_tx_layout.sv
rtl/units/btw_tx_build.sv
btw_tx_build_mutant.sv ${MUTANT_SOURCE}
mutants/equiv/btw_tx_build_miter.sv

[tasks]
prove
reach

[options]
timeout 900
prove: mode prove
prove: depth 12
reach: mode cover
reach: depth 30

[engines]
smtbmc yices

[script]
read_slang btw_pkg.sv btw_ord_if.sv btw_dep_if.sv btw_hop_if.sv btw_evt_if.sv btw_tx_layout.sv btw_tx_build.sv btw_tx_build_fv.sv --top btw_tx_build_fv
prep -top btw_tx_build_fv

[files]
rtl/btw_pkg.sv
rtl/if/btw_ord_if.sv
rtl/if/btw_dep_if.sv
rtl/if/btw_hop_if.sv
rtl/if/btw_evt_if.sv
rtl/units/btw_tx_layout.sv
rtl/units/btw_tx_build.sv
formal/btw_tx_build_fv.sv

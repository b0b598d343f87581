[tasks]
prove
reach

[options]
timeout 900
prove: mode prove
reach: mode cover
reach: depth 16

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang btw_tcp_pkg.sv btw_tcp_slot_if.sv btw_ram_1r1w.sv btw_tcp_tx_slots.sv btw_tcp_tx_slots_fv.sv --top btw_tcp_tx_slots_fv --blackboxed-module btw_ram_1r1w
# the payload RAMs play no part in ownership, so they become free outputs
cutpoint -blackbox
prep -top btw_tcp_tx_slots_fv

[files]
rtl/tcp/btw_tcp_pkg.sv
rtl/tcp/if/btw_tcp_slot_if.sv
rtl/common/btw_ram_1r1w.sv
rtl/tcp/units/btw_tcp_tx_slots.sv
formal/btw_tcp_tx_slots_fv.sv

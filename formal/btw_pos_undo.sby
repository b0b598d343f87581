[tasks]
prove
reach

[options]
timeout 900
prove: mode prove
reach: mode cover
prove: depth 14
reach: depth 40

[engines]
prove: smtbmc yices
reach: smtbmc yices

[script]
read_slang btw_pkg.sv btw_ram_1r1w.sv btw_pos_undo.sv btw_pos_undo_fv.sv --top btw_pos_undo_fv
prep -top btw_pos_undo_fv

[files]
rtl/btw_pkg.sv
rtl/common/btw_ram_1r1w.sv
rtl/units/btw_pos_undo.sv
formal/btw_pos_undo_fv.sv

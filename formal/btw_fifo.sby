[tasks]
depth1
depth3
depth4 four
reach four

[options]
timeout 900
~reach: mode prove
reach: mode cover
reach: depth 12

[engines]
~reach: abc pdr
reach: smtbmc yices

[script]
depth1: read_slang btw_fifo.sv btw_fifo_fv.sv --top btw_fifo_fv -G Width=4 -G Depth=1
depth3: read_slang btw_fifo.sv btw_fifo_fv.sv --top btw_fifo_fv -G Width=4 -G Depth=3
four: read_slang btw_fifo.sv btw_fifo_fv.sv --top btw_fifo_fv -G Width=4 -G Depth=4
prep -top btw_fifo_fv

[files]
rtl/common/btw_fifo.sv
formal/btw_fifo_fv.sv

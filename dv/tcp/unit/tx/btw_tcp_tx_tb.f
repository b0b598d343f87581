rtl/tcp/btw_tcp_pkg.sv
rtl/tcp/if/btw_tcp_view_if.sv
rtl/tcp/if/btw_tcp_slot_if.sv
rtl/tcp/if/btw_tcp_ctl_if.sv
rtl/common/btw_fifo.sv
rtl/common/btw_fifo_chk.sv
rtl/common/btw_fifo_bind.sv
rtl/common/btw_ram_1r1w.sv
rtl/tcp/units/btw_tcp_tx_csum.sv
rtl/tcp/units/btw_tcp_tx_slots.sv
rtl/tcp/units/btw_tcp_tx_sched.sv
rtl/tcp/units/btw_tcp_tx_frame.sv
rtl/tcp/units/btw_tcp_tx.sv
rtl/tcp/chk/btw_tcp_tx_chk.sv
rtl/tcp/chk/btw_tcp_tx_bind.sv
dv/tcp/unit/tx/btw_tcp_tx_tb.sv

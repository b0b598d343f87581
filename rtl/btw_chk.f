rtl/chk/btw_ctrl_bind.sv
rtl/chk/btw_ctrl_chk.sv
rtl/common/btw_fifo_bind.sv
rtl/common/btw_fifo_chk.sv
rtl/chk/btw_hedge_q_chk.sv
rtl/chk/btw_lot_round_chk.sv
rtl/chk/btw_opt_tbl_chk.sv
rtl/chk/btw_pos_mac_chk.sv
rtl/chk/btw_rx_parse_chk.sv
rtl/chk/btw_seq_win_chk.sv
rtl/chk/btw_seq_win_prop_chk.sv
rtl/chk/btw_win_early_chk.sv
rtl/chk/btw_tx_build_chk.sv

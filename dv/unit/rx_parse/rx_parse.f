../../../rtl/btw_pkg.sv
../../../rtl/if/btw_rec_if.sv
../../../rtl/units/btw_rx_parse.sv
../../../rtl/chk/btw_rx_parse_chk.sv
btw_rx_parse_tb_pkg.sv
btw_rx_parse_tb.sv

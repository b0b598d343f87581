`verilator_config
// the bench's reference record is a class inside the bench module
lint_off -rule DECLFILENAME -file "*dv/tcp/unit/tx/btw_tcp_tx_tb.sv"

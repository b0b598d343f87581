`verilator_config

// The position search runs only while parameters are elaborated, so the
// simulation never enters it.
coverage_off -file "*rtl/common/btw_secded_enc.sv" -lines 14-27
coverage_off -file "*rtl/common/btw_secded_dec.sv" -lines 14-21

// The four grammar states fill their two bits, and the offsets that decode as
// connection configuration are exactly the twelve that the write case lists,
// so neither default arm can be taken.
coverage_off -file "*rtl/tcp/units/btw_tcp_msg_in.sv" -lines 280
coverage_off -file "*rtl/tcp/units/btw_tcp_ctrl_regs.sv" -lines 206

// An if or case arm that returns from a function is never counted by the
// line coverage, although the arm runs (every outcome and resend kind is seen
// by a cover point). These arms are measured by the cover points instead.
coverage_off -file "*rtl/tcp/units/btw_tcp_msg_in.sv" -lines 143-146
coverage_off -file "*rtl/tcp/units/btw_tcp_sndbuf.sv" -lines 53-55
coverage_off -file "*rtl/tcp/units/btw_tcp_conn_resend.sv" -lines 75-76
coverage_off -file "*rtl/tcp/units/btw_tcp_conn.sv" -lines 123

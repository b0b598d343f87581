`verilator_config

// The position search runs only while parameters are elaborated, so the
// simulation never enters it.
coverage_off -file "*rtl/common/btw_secded_enc.sv" -lines 14-27
coverage_off -file "*rtl/common/btw_secded_dec.sv" -lines 14-21

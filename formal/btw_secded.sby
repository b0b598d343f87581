[tasks]
width10
width11
width32
width55
width64
width72
width112
width163

[options]
timeout 900
mode prove

[engines]
abc pdr

[script]
width10: read_slang btw_pkg.sv btw_secded_enc.sv btw_secded_dec.sv btw_secded_fv.sv --top btw_secded_fv -G DataWidth=10
width11: read_slang btw_pkg.sv btw_secded_enc.sv btw_secded_dec.sv btw_secded_fv.sv --top btw_secded_fv -G DataWidth=11
width32: read_slang btw_pkg.sv btw_secded_enc.sv btw_secded_dec.sv btw_secded_fv.sv --top btw_secded_fv -G DataWidth=32
width55: read_slang btw_pkg.sv btw_secded_enc.sv btw_secded_dec.sv btw_secded_fv.sv --top btw_secded_fv -G DataWidth=55
width64: read_slang btw_pkg.sv btw_secded_enc.sv btw_secded_dec.sv btw_secded_fv.sv --top btw_secded_fv -G DataWidth=64
width72: read_slang btw_pkg.sv btw_secded_enc.sv btw_secded_dec.sv btw_secded_fv.sv --top btw_secded_fv -G DataWidth=72
width112: read_slang btw_pkg.sv btw_secded_enc.sv btw_secded_dec.sv btw_secded_fv.sv --top btw_secded_fv -G DataWidth=112
width163: read_slang btw_pkg.sv btw_secded_enc.sv btw_secded_dec.sv btw_secded_fv.sv --top btw_secded_fv -G DataWidth=163
prep -top btw_secded_fv

[files]
rtl/btw_pkg.sv
rtl/common/btw_secded_enc.sv
rtl/common/btw_secded_dec.sv
formal/btw_secded_fv.sv

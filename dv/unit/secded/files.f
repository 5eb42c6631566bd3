rtl/iw_pkg.sv
rtl/iw_secded_enc.sv
rtl/iw_secded_dec.sv
dv/unit/secded/tb_secded_case.sv
dv/unit/secded/tb_secded.sv

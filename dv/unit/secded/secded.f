rtl/common/sb_secded_pkg.sv
rtl/common/sb_secded_enc.sv
rtl/common/sb_secded_dec.sv
dv/unit/secded/tb_secded.sv

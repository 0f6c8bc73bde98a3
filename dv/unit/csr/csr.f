rtl/common/sb_pkg.sv
rtl/top/sb_csr.sv
dv/unit/csr/tb_csr.sv

rtl/common/sb_pkg.sv
rtl/common/sb_fifo.sv
rtl/top/sb_prefetch.sv
dv/unit/prefetch/tb_prefetch.sv

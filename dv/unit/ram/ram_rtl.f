rtl/common/sb_ram_1rw.sv
rtl/common/sb_ram_1r1w.sv
dv/unit/ram/tb_ram.sv

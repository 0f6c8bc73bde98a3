syn/ram/sb_ram_1rw.sv
syn/ram/sb_ram_1r1w.sv
dv/gate/sb_macro_models.sv
dv/unit/ram/tb_ram.sv

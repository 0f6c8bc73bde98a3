sb_pkg.sv
sb_first_one.sv
sb_rr_pick.sv
sb_fifo.sv
sb_ram_1r1w.sv
sb_pid_pool.sv
sb_line_ram.sv
sb_release.sv
sb_mshr_offer.sv
sb_mshr_table.sv
sb_mshr_fill.sv
sb_mshr_wait.sv
sb_mshr.sv
mshr_formal.sv

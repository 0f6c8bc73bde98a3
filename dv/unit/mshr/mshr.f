rtl/common/sb_pkg.sv
rtl/common/sb_fifo.sv
rtl/common/sb_ram_1r1w.sv
rtl/common/sb_first_one.sv
rtl/common/sb_rr_pick.sv
rtl/cache/sb_pid_pool.sv
rtl/cache/sb_line_ram.sv
rtl/cache/sb_release.sv
rtl/cache/sb_mshr_offer.sv
rtl/cache/sb_mshr_table.sv
rtl/cache/sb_mshr_fill.sv
rtl/cache/sb_mshr_wait.sv
rtl/cache/sb_mshr.sv
rtl/cache/sb_rsp_router.sv
dv/unit/mshr/tb_mshr.sv

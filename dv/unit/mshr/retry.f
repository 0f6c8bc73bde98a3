rtl/common/sb_pkg.sv
rtl/common/sb_ram_1r1w.sv
rtl/common/sb_first_one.sv
rtl/common/sb_rr_pick.sv
rtl/cache/sb_retry_queue.sv

rtl/common/sb_pkg.sv
rtl/common/sb_ram_1r1w.sv
rtl/cache/sb_retry_queue.sv

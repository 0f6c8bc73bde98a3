rtl/common/sb_pkg.sv
rtl/common/sb_ram_1r1w.sv
rtl/common/sb_first_one.sv
rtl/common/sb_rr_pick.sv
rtl/cache/sb_rsp_router.sv
dv/unit/rsp_router/tb_rsp_router.sv

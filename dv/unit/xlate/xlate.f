rtl/common/sb_pkg.sv
rtl/common/sb_first_one.sv
rtl/common/sb_rr_pick.sv
rtl/xlate/sb_xlate_pkg.sv
rtl/xlate/sb_xlate_hold.sv
rtl/xlate/sb_xlate_check.sv
rtl/xlate/sb_xlate_leaf.sv
rtl/xlate/sb_xlate.sv
dv/unit/xlate/tb_xlate.sv

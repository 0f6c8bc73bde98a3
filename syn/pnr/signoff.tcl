# Sign-off figures of the routed unit, one 'name value' per line

set block [ord::get_db_block]
set out [open $::env(REPORTS_DIR)/signoff.rpt w]

# Routed nets
set need 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr need
  set wire [$net getWire]
  if {$wire ne "NULL" && $wire ne ""} {
    incr routed
  }
}
puts $out "nets_to_route $need"
puts $out "nets_routed $routed"
puts $out "design_routed [expr {[design_is_routed] ? 1 : 0}]"

# Worst slack per corner
foreach corner $::env(CORNERS) {
  puts $out "setup_slack_$corner [worst_slack -max -corner $corner]"
  puts $out "hold_slack_$corner [worst_slack -min -corner $corner]"
}

# Cells, macros and area, leaving out fill, taps and end caps
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  if {[string match "FILLER*" [$master getName]] || [string match "TAPCELL*" [$master getName]] || [string match "DECAP*" [$master getName]]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "area_um2 %.1f" $area]
close $out

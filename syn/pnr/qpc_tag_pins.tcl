# Pin region of the QPC tag pipeline's S2 and S3 ports

set block [ord::get_db_block]

# Pins by port
set pins [dict create]
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {![regexp {^(.*)\[[0-9]+\]$} $name -> port]} {
    set port $name
  }
  dict lappend pins $port $name
}
foreach port {lock_lines_i lock_held_i dwq_probe_hold_o bank_rd_o cmd_valid_o cmd_o retry_resolve_keep_o
              credit_ret_valid_o mshr_hit_i pid_i} {
  if {![dict exists $pins $port]} {
    error "qpc_tag_pins.tcl: no port $port"
  }
}

# Middle group
# The lock records, the outstanding manager, the retry queue and the
# write-back buffer meet the S3 resolution, whose outcome leaves on the
# command, retry, credit, write-back and counter outputs, and the lock
# records also reach the bank reads picked at S2. Every path from one of
# these inputs to one of these outputs must fit in the 1,200 ps that the
# two port budgets leave, so they all go together in the middle of the top
# edge. The wide line and mask ports go where the pin placer puts them, and
# so do the install and the B response. Those write the way states, and
# the install also looks its loss up there, so their pins belong beside the
# way states, wherever placement puts them.
set wide {cmd_data_o cmd_mask_o unlock_rel_line_o retry_s5_data_o retry_s5_mask_o wb_vdata_o
          wb_rd_data_i dwq_fwd_data_i}
set middle_pins {}
dict for {port names} $pins {
  if {[regexp {^(lock_|unlock_|mshr_|cmd_|hold_|pid_|retry_|claim_|wb_|credit_|count_|func_hit_|dwq_probe_|dwq_readback_|dwq_evict_|dwq_fwd_|bank_rd_o$|s3_|s5_again_o$|hidden_hit_i$|hide_valid_o$|maint_fail_o$)} $port]
      && $port ni $wide} {
    lappend middle_pins {*}$names
  }
}

# Region
# The group takes 120 um in the middle of the top edge, above the channel
# of the middle bank column.
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set middle [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}]
set_io_pin_constraint -pin_names $middle_pins \
  -region [format "top:%.2f-%.2f" [expr {$middle - 60}] [expr {$middle + 60}]]
puts "qpc_tag_pins.tcl: [llength $middle_pins] pins in the middle of the top edge"

# Line outputs from the banks
# The bank word of S4 is selected, decoded and merged in the channel of
# each macro column, and the line outputs of the read leave from there.
# Each bit of unlock_rel_line_o and wb_vdata_o goes to the bottom edge
# below the column that holds its 64-bit granule, 72 bits with the check
# bits, of which each column holds 256.
set granule_bits 64
set coded_bits 72
set column_bits 256
set index {\\?\[(\d+)\\?\]}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]
      || ![regexp "g_bank${index}\\..*g_column${index}\\." [$inst getName] -> bank column]} {
    continue
  }
  set box [$inst getBBox]
  set left [expr {[$box xMin] / double($dbu)}]
  set right [expr {[$box xMax] / double($dbu)}]
  if {![info exists column_left($column)]} {
    set column_left($column) $left
    set column_right($column) $right
  }
  set column_left($column) [expr {min($column_left($column), $left)}]
  set column_right($column) [expr {max($column_right($column), $right)}]
}
if {[array size column_left] == 0} {
  error "qpc_tag_pins.tcl: no placed bank macro"
}
foreach port {unlock_rel_line_o wb_vdata_o} {
  if {![dict exists $pins $port]} {
    error "qpc_tag_pins.tcl: no port $port"
  }
  foreach name [dict get $pins $port] {
    regexp {\[([0-9]+)\]$} $name -> bit
    set granule [expr {$bit / $granule_bits}]
    set column [expr {($granule * $coded_bits + $coded_bits / 2) / $column_bits}]
    if {![info exists column_left($column)]} {
      error "qpc_tag_pins.tcl: no macro column $column for $name"
    }
    lappend column_pins($column) $name
  }
}
foreach column [lsort -integer [array names column_pins]] {
  set_io_pin_constraint -pin_names $column_pins($column) \
    -region [format "bottom:%.2f-%.2f" $column_left($column) $column_right($column)]
}
puts "qpc_tag_pins.tcl: line outputs below [array size column_pins] bank columns"

# Pin regions of the QPC tag pipeline's S2, S3 and install ports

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
# edge. The wide line and mask ports go where the pin placer puts them.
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

# Install group
# The install looks the loss of its way up in the way states and passes
# the outcome to the write queue in the same cycle, a path between ports
# as well. Placement puts the way states in the left half of the band, so
# the install's narrow ports take 100 um of the top edge above them, left
# of the middle group. The hold outputs in the middle group compare the
# install's set with the S2 set, a short path that can span the distance.
set install_pins {}
dict for {port names} $pins {
  if {[regexp {^(inst_|dwq_inst_)} $port] && $port ni {inst_data_i dwq_inst_data_o}} {
    lappend install_pins {*}$names
  }
}
set_io_pin_constraint -pin_names $install_pins \
  -region [format "top:%.2f-%.2f" [expr {$middle - 290}] [expr {$middle - 190}]]
puts "qpc_tag_pins.tcl: [llength $install_pins] install pins on the top edge, left of the middle"

# Pin region of the QPC tag pipeline's install, probe and S3 command ports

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
foreach port {inst_valid_i inst_line_i inst_way_i dwq_probe_hit_i dwq_probe_hold_o bank_rd_o
              cmd_valid_o cmd_o cmd_line_o mshr_hit_i pid_i} {
  if {![dict exists $pins $port]} {
    error "qpc_tag_pins.tcl: no port $port"
  }
}

# Middle group
# These ports start or end at the S2 and S3 logic, which sits in the band
# around the tag RAM in the middle of the die. Left to the
# pin placer, the install line came in on the bottom edge and the bank reads
# left on the top edge, each 180 um off the middle, and the port path
# between them crossed the upper banks twice. The wide data ports of the
# install and the S3 command go where the placer puts them.
set wide {inst_data_i dwq_inst_data_o cmd_data_o cmd_mask_o}
set middle_pins {}
dict for {port names} $pins {
  if {[regexp {^(inst_|dwq_inst_|dwq_probe_|bank_rd_o$|cmd_|mshr_|pid_|hold_)} $port]
      && $port ni $wide} {
    lappend middle_pins {*}$names
  }
}

# Region
# The group takes 80 um in the middle of the top edge, above the channel of
# the middle bank column.
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set middle [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}]
set_io_pin_constraint -pin_names $middle_pins \
  -region [format "top:%.2f-%.2f" [expr {$middle - 40}] [expr {$middle + 40}]]
puts "qpc_tag_pins.tcl: [llength $middle_pins] pins in the middle of the top edge"

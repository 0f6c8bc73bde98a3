# Pin region of the QPC front end's control ports, on the top edge

set block [ord::get_db_block]

# Port widths
set widths [dict create]
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {[regexp {^(.*)\[([0-9]+)\]$} $name -> bus bit]} {
    if {![dict exists $widths $bus] || [dict get $widths $bus] <= $bit} {
      dict set widths $bus [expr {$bit + 1}]
    }
  } else {
    dict set widths $name 1
  }
}
foreach port {req_i req_valid_i unlock_i unlock_valid_i s1_data_o s1_mask_o} {
  if {![dict exists $widths $port]} {
    error "qpc_front_pins.tcl: no port $port"
  }
}

# Request layout
# A request is op, index, tag, mask and data, from the top bit down, so the
# control fields are the bits above the data and the mask.
set requesters [dict get $widths req_valid_i]
set clients [dict get $widths unlock_valid_i]
set request_bits [expr {[dict get $widths req_i] / $requesters}]
set data_bits [dict get $widths s1_data_o]
set mask_bits [dict get $widths s1_mask_o]
if {$request_bits * $requesters != [dict get $widths req_i]
    || $request_bits * $clients != [dict get $widths unlock_i]
    || $request_bits <= $data_bits + $mask_bits} {
  error "qpc_front_pins.tcl: req_i and unlock_i do not hold whole requests of data, mask and control fields"
}

proc bits {port first last} {
  set names {}
  for {set bit $first} {$bit <= $last} {incr bit} {
    lappend names "$port\[$bit\]"
  }
  return $names
}

# Control group
# Every narrow input and grant output, and the op, index and tag of each
# request. The arbiter's inputs reach the ready and grant outputs in the same
# cycle, and the range check and the mask enable read the index and op of
# the granted request, so these pins are kept together. The S1 outputs leave
# from registers and are placed freely.
set wide {req_i unlock_i replay_data_i replay_mask_i}
set control {}
dict for {port width} $widths {
  if {$port in $wide || [string match s1_* $port]} {
    continue
  }
  if {$width == 1 && ![regexp {\[} $port]} {
    lappend control $port
  } else {
    lappend control {*}[bits $port 0 [expr {$width - 1}]]
  }
}
foreach {port count} [list req_i $requesters unlock_i $clients] {
  for {set slot 0} {$slot < $count} {incr slot} {
    set base [expr {$slot * $request_bits}]
    lappend control {*}[bits $port [expr {$base + $data_bits + $mask_bits}] [expr {$base + $request_bits - 1}]]
  }
}

# Region
# The control group takes 80 um in the middle of the top edge. The mask bits
# of the requests, the replay and the grant were grouped on either side while
# the grant select drove the mask outputs. With the S1 registers in the unit
# that path ends at the mask register. The groups took 300 um of the 328 um
# top edge and left the other pins to the other three edges, and the last
# two runs with them left M6 shorts at the side edges.
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set middle [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}]
proc span {from to} {
  return [format "top:%.2f-%.2f" $from $to]
}
set_io_pin_constraint -pin_names $control -region [span [expr {$middle - 40}] [expr {$middle + 40}]]
puts "qpc_front_pins.tcl: [llength $control] control pins on the top edge"

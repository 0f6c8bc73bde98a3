# Pin regions of the reduced QPC engine, one per line byte around the edge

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
foreach port {req_i req_valid_i unlock_i unlock_valid_i rsp_o rsp_valid_o r_data_i w_data_o} {
  if {![dict exists $widths $port]} {
    error "qpc_pins.tcl: no port $port"
  }
}

# Request and response layout
# A request is func, op, index, tag, mask and data from the top bit down,
# and a response is tag, status and data. Both carry the whole line.
set line_bits 2048
set line_bytes [expr {$line_bits / 8}]
set requesters [dict get $widths req_valid_i]
set clients [dict get $widths unlock_valid_i]
set request_bits [expr {[dict get $widths req_i] / $requesters}]
set response_bits [expr {[dict get $widths rsp_o] / $requesters}]
set beat_bits [dict get $widths r_data_i]
set beats [expr {$line_bits / $beat_bits}]
if {$request_bits * $requesters != [dict get $widths req_i]
    || $request_bits * $clients != [dict get $widths unlock_i]
    || $request_bits <= $line_bits + $line_bytes
    || $response_bits * $requesters != [dict get $widths rsp_o]
    || $response_bits <= $line_bits
    || [dict get $widths w_data_o] != $beat_bits
    || $beats * $beat_bits != $line_bits} {
  error "qpc_pins.tcl: the request, response or AXI ports do not hold whole lines"
}

# Byte groups
# Every data bit of a line is selected, stored and returned in its own slice:
# the grant select takes bit k of every request, and the response router puts
# it out on bit k of every response. So the data bits of byte n of every
# request and response, and mask bit n of every request, share one region.
# Bit i of an AXI beat fills bit i of each of the four beats of the line, so
# it goes with the beat (i mod 4), which spreads the AXI pins evenly.
set groups {}
for {set byte 0} {$byte < $line_bytes} {incr byte} {
  lappend groups {}
}
for {set bit 0} {$bit < $line_bits} {incr bit} {
  set names {}
  foreach {port count width} [list req_i $requesters $request_bits unlock_i $clients $request_bits \
                                   rsp_o $requesters $response_bits] {
    for {set slot 0} {$slot < $count} {incr slot} {
      lappend names "$port\[[expr {$slot * $width + $bit}]\]"
    }
  }
  set byte [expr {$bit / 8}]
  lset groups $byte [concat [lindex $groups $byte] $names]
}
for {set byte 0} {$byte < $line_bytes} {incr byte} {
  set names {}
  foreach {port count} [list req_i $requesters unlock_i $clients] {
    for {set slot 0} {$slot < $count} {incr slot} {
      lappend names "$port\[[expr {$slot * $request_bits + $line_bits + $byte}]\]"
    }
  }
  lset groups $byte [concat [lindex $groups $byte] $names]
}
for {set bit 0} {$bit < $beat_bits} {incr bit} {
  set line_bit [expr {($bit % $beats) * $beat_bits + $bit}]
  set byte [expr {$line_bit / 8}]
  lset groups $byte [concat [lindex $groups $byte] [list "r_data_i\[$bit\]" "w_data_o\[$bit\]"]]
}

# Control group
# Every other pin: the narrow ports, and the func, op, index and tag of each
# request and the tag and status of each response.
set grouped [dict create]
foreach group $groups {
  foreach name $group {
    dict set grouped $name 1
  }
}
set control {}
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {[$bterm getSigType] in {POWER GROUND CLOCK} || $name eq "clk_i"} {
    continue
  }
  if {![dict exists $grouped $name]} {
    lappend control $name
  }
}

# Regions
# The control group takes the middle of the top edge. The byte groups follow
# clockwise from its right end, around the die, back to its left end, so
# byte 0 and byte 255 sit either side of it. Each edge gets a whole number
# of groups, so that no region turns a corner. A group's region is as long
# as the edge share it gets, which leaves every region the same fill.
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set x0 [expr {[$die xMin] / double($dbu)}]
set y0 [expr {[$die yMin] / double($dbu)}]
set x1 [expr {[$die xMax] / double($dbu)}]
set y1 [expr {[$die yMax] / double($dbu)}]
set corner 4.0
set control_length 80.0
set middle [expr {($x0 + $x1) / 2.0}]

# Edge pieces in clockwise order, each as side, start and end along it
set pieces [list \
  [list top [expr {$middle + $control_length / 2}] [expr {$x1 - $corner}]] \
  [list right [expr {$y1 - $corner}] [expr {$y0 + $corner}]] \
  [list bottom [expr {$x1 - $corner}] [expr {$x0 + $corner}]] \
  [list left [expr {$y0 + $corner}] [expr {$y1 - $corner}]] \
  [list top [expr {$x0 + $corner}] [expr {$middle - $control_length / 2}]]]
set total 0.0
foreach piece $pieces {
  set total [expr {$total + abs([lindex $piece 2] - [lindex $piece 1])}]
}

# Groups per piece, by length, with the remainder in the last piece
set counts {}
set given 0
foreach piece [lrange $pieces 0 end-1] {
  set count [expr {round($line_bytes * abs([lindex $piece 2] - [lindex $piece 1]) / $total)}]
  lappend counts $count
  incr given $count
}
lappend counts [expr {$line_bytes - $given}]

set byte 0
foreach piece $pieces count $counts {
  lassign $piece side from to
  set step [expr {($to - $from) / double($count)}]
  for {set slot 0} {$slot < $count} {incr slot} {
    set a [expr {$from + $slot * $step}]
    set b [expr {$a + $step}]
    set low [expr {min($a, $b)}]
    set high [expr {max($a, $b)}]
    set_io_pin_constraint -pin_names [lindex $groups $byte] -region [format "%s:%.3f-%.3f" $side $low $high]
    incr byte
  }
}
set_io_pin_constraint -pin_names $control \
  -region [format "top:%.3f-%.3f" [expr {$middle - $control_length / 2}] [expr {$middle + $control_length / 2}]]

puts "qpc_pins.tcl: $line_bytes byte groups of [llength [lindex $groups 0]] to\
  [llength [lindex $groups end]] pins, [llength $control] control pins, groups per edge piece $counts"

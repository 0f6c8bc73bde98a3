# Macro placement of the reduced QPC engine, sourced by the flow's macro placement step

# The flow sources this file at its top level, so the work is done in procs
# of a namespace and leaves the flow's variables alone
namespace eval qpc_macros {
  variable line_bits 2048
  variable line_bytes 256

  # Pin regions, as qpc_pins.tcl lays them out
  variable pin_corner 4.0
  variable pin_control 80.0

  # Register file ring, from the core edge in um
  variable ring_inset 40.0
  variable file_gap_y 1.08
  variable block_gap_tb 12.0
  variable block_gap_lr 8.0
  variable corner_gap 8.0

  # Array blocks, from the core edge in um
  variable array_inset_x 95.0
  variable array_inset_y 125.0
  variable array_channel 27.0
  variable array_gap_y 3.6

  # Power straps and tracks, as in mtt_mshr_macros.tcl and qpc_tag_macros.tcl.
  # The register files' west edges go halfway between two M5 strap pairs and
  # a quarter of the M5 pitch past a track, so their pins sit between tracks
  # and are reached along M4. The array macros' pin columns go onto a track.
  variable strap_pitch 5.4
  variable strap_offset 0.3
  variable strap_spread 0.192

  proc um {block value} {
    return [expr {double($value) / [$block getDbUnitsPerMicron]}]
  }

  # Byte position on the die edge, clockwise from the right end of the
  # control region, as side and coordinate along that side
  proc edge_point {block byte} {
    variable line_bytes
    variable pin_corner
    variable pin_control
    set die [$block getDieArea]
    set x0 [um $block [$die xMin]]
    set y0 [um $block [$die yMin]]
    set x1 [um $block [$die xMax]]
    set y1 [um $block [$die yMax]]
    set middle [expr {($x0 + $x1) / 2.0}]
    set pieces [list \
      [list top [expr {$middle + $pin_control / 2}] [expr {$x1 - $pin_corner}]] \
      [list right [expr {$y1 - $pin_corner}] [expr {$y0 + $pin_corner}]] \
      [list bottom [expr {$x1 - $pin_corner}] [expr {$x0 + $pin_corner}]] \
      [list left [expr {$y0 + $pin_corner}] [expr {$y1 - $pin_corner}]] \
      [list top [expr {$x0 + $pin_corner}] [expr {$middle - $pin_control / 2}]]]
    set total 0.0
    foreach piece $pieces {
      set total [expr {$total + abs([lindex $piece 2] - [lindex $piece 1])}]
    }
    set counts {}
    set given 0
    foreach piece [lrange $pieces 0 end-1] {
      set count [expr {round($line_bytes * abs([lindex $piece 2] - [lindex $piece 1]) / $total)}]
      lappend counts $count
      incr given $count
    }
    lappend counts [expr {$line_bytes - $given}]
    set first 0.0
    foreach piece $pieces count $counts {
      lassign $piece side from to
      if {$byte < $first + $count || $piece eq [lindex $pieces end]} {
        set along [expr {$from + ($to - $from) * ($byte - $first) / double($count)}]
        return [list $side $along]
      }
      set first [expr {$first + $count}]
    }
  }

  # West edge of a register file near x: between two strap pairs, then a
  # quarter pitch past the nearest M5 track
  proc file_west {block x} {
    variable strap_pitch
    variable strap_offset
    variable strap_spread
    set core_x [um $block [[$block getCoreArea] xMin]]
    set gap [expr {$core_x + $strap_offset + ($strap_spread + $strap_pitch) / 2.0}]
    set x [expr {$gap + $strap_pitch * round(($x - $gap) / $strap_pitch)}]
    set grid [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
    set tracks [$grid getGridX]
    set origin [lindex $tracks 0]
    set pitch [expr {[lindex $tracks 1] - $origin}]
    set quarter [expr {$pitch / 4}]
    set x_dbu [expr {round($x * [$block getDbUnitsPerMicron])}]
    set x_dbu [expr {$origin + $quarter + $pitch * round(double($x_dbu - $origin - $quarter) / $pitch)}]
    return [um $block $x_dbu]
  }

  # Array macro at x with its pin column on an M5 track
  proc array_put {block inst x y orient} {
    set master [$inst getMaster]
    set width [um $block [$master getWidth]]
    set grid [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
    set tracks [$grid getGridX]
    set origin [um $block [lindex $tracks 0]]
    set pitch [expr {[um $block [lindex $tracks 1]] - $origin}]
    set pin [expr {0.012}]
    if {$orient in {MY R180}} {
      set pin [expr {$width - 0.012}]
    }
    set x [expr {round(($x + $pin - $origin) / $pitch) * $pitch + $origin - $pin}]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orient
  }

  # Spread block centres along one side so that no two overlap and all stay
  # within [low, high], keeping their order
  proc spread {wanted length low high} {
    set count [llength $wanted]
    if {$count == 0} {
      return {}
    }
    if {$count * $length > $high - $low} {
      utl::error FLW 12 "qpc_macros: $count blocks of [format %.1f $length] um do not fit\
        in [format %.1f [expr {$high - $low}]] um"
    }
    set order [lsort -real -indices $wanted]
    set sorted {}
    foreach index $order {
      lappend sorted [lindex $wanted $index]
    }
    set limit [expr {$low + $length / 2.0}]
    set placed {}
    foreach centre $sorted {
      set centre [expr {max($centre, $limit)}]
      lappend placed $centre
      set limit [expr {$centre + $length}]
    }
    set limit [expr {$high - $length / 2.0}]
    for {set index [expr {$count - 1}]} {$index >= 0} {incr index -1} {
      set centre [expr {min([lindex $placed $index], $limit)}]
      lset placed $index $centre
      set limit [expr {$centre - $length}]
    }
    set result [lrepeat $count 0]
    foreach index $order centre $placed {
      lset result $index $centre
    }
    return $result
  }

  proc run {} {
    variable line_bits
    variable line_bytes
    variable ring_inset
    variable file_gap_y
    variable block_gap_tb
    variable block_gap_lr
    variable corner_gap
    variable array_inset_x
    variable array_inset_y
    variable array_channel
    variable array_gap_y
    set block [ord::get_db_block]
    set index {\\?\[(\d+)\\?\]}

    # Macros by RAM and column
    set slices [dict create]
    set centre_files {}
    set arrays [dict create]
    foreach inst [$block getInsts] {
      if {![[$inst getMaster] isBlock]} {
        continue
      }
      set name [$inst getName]
      set master [[$inst getMaster] getName]
      if {[regexp "u_array\\.g_bank${index}\\..*g_column${index}\\.g_row${index}\\." $name -> bank column row]
          && $master eq "fakeram7_64x256"} {
        dict set arrays $column $bank $inst
      } elseif {[regexp "(u_rsp_router\\.g_bank${index}\\.u_ram|u_dwq\\.g_rams\\.u_(?:first|second)_ram|u_wb_buffer\\.u_data|u_mshr\\.u_payload_ram|u_retry_queue\\.u_payload_ram)\\.g_macros\\.g_row${index}\\.g_column${index}\\." \
                  $name -> ram bank row column]} {
        if {$row != 0} {
          utl::error FLW 10 "qpc_macros: $name is not in row 0"
        }
        if {46 * $column < $line_bits} {
          dict lappend slices $column $inst
        } else {
          lappend centre_files $inst
        }
      } elseif {[string match "*u_array.u_tag_ram.*" $name]} {
        lappend centre_files $inst
      } else {
        utl::error FLW 11 "qpc_macros: no place for macro $name"
      }
    }

    set core [$block getCoreArea]
    set cx0 [um $block [$core xMin]]
    set cy0 [um $block [$core yMin]]
    set cx1 [um $block [$core xMax]]
    set cy1 [um $block [$core yMax]]
    set file_master [[lindex [dict get $slices 0] 0] getMaster]
    set file_width [um $block [$file_master getWidth]]
    set file_height [um $block [$file_master getHeight]]
    set file_pitch_x [expr {2 * 5.4}]
    set file_pitch_y [expr {$file_height + $file_gap_y}]

    # Register file ring
    # Column c of every 46-bit wide RAM holds line bits 46c to 46c + 45, so
    # its files go to the ring beside the pins of those bits. On the top and
    # bottom a column's files stand two across and four deep, on the left and
    # right four across and two deep, with every pin edge facing west.
    set columns [lsort -integer [dict keys $slices]]
    foreach side {top right bottom left} {
      set wanted($side) {}
      set members($side) {}
    }
    foreach column $columns {
      set bit [expr {46 * $column + 23}]
      lassign [edge_point $block [expr {double($bit) / 8}]] side along
      lappend wanted($side) $along
      lappend members($side) $column
    }
    set across_tb 2
    set across_lr 4
    set deep_tb 4
    set deep_lr 2
    set side_depth [expr {$across_lr * $file_pitch_x}]
    foreach side {top bottom} {
      set length [expr {$across_tb * $file_pitch_x}]
      set centres [spread $wanted($side) [expr {$length + $block_gap_tb}] \
        [expr {$cx0 + $ring_inset + $side_depth + $corner_gap}] [expr {$cx1 - $ring_inset - $side_depth - $corner_gap}]]
      foreach column $members($side) centre $centres {
        set files [lsort -dictionary -command {apply {{a b} {string compare [$a getName] [$b getName]}}} \
          [dict get $slices $column]]
        set left [expr {$centre - $length / 2.0}]
        for {set slot 0} {$slot < [llength $files]} {incr slot} {
          set x [file_west $block [expr {$left + ($slot % $across_tb) * $file_pitch_x + 2.36}]]
          set step [expr {$slot / $across_tb}]
          if {$side eq "top"} {
            set y [expr {$cy1 - $ring_inset - ($step + 1) * $file_pitch_y}]
          } else {
            set y [expr {$cy0 + $ring_inset + $step * $file_pitch_y}]
          }
          place_macro -macro_name [[lindex $files $slot] getName] -location [list $x $y] -orientation R0
        }
      }
    }
    foreach side {left right} {
      set length [expr {$deep_lr * $file_pitch_y + $block_gap_lr}]
      set centres [spread $wanted($side) $length [expr {$cy0 + $ring_inset}] [expr {$cy1 - $ring_inset}]]
      foreach column $members($side) centre $centres {
        set files [lsort -dictionary -command {apply {{a b} {string compare [$a getName] [$b getName]}}} \
          [dict get $slices $column]]
        if {$side eq "left"} {
          set left [expr {$cx0 + $ring_inset}]
        } else {
          set left [expr {$cx1 - $ring_inset - $side_depth}]
        }
        set bottom [expr {$centre - $deep_lr * $file_pitch_y / 2.0}]
        for {set slot 0} {$slot < [llength $files]} {incr slot} {
          set x [file_west $block [expr {$left + ($slot % $across_lr) * $file_pitch_x + 2.36}]]
          set y [expr {$bottom + ($slot / $across_lr) * $file_pitch_y}]
          place_macro -macro_name [[lindex $files $slot] getName] -location [list $x $y] -orientation R0
        }
      }
    }

    # Array blocks
    # Column j of the four banks holds coded bits 256j to 256j + 255, a ninth
    # of the line. The nine blocks stand in a ring of three rows inside the
    # file ring, in the same clockwise order as the line bytes on the edge,
    # from the right of the control region round to its left. The two macros
    # of a row face a channel for their selects and SECDED logic.
    set array_master [[dict get $arrays 0 0] getMaster]
    set array_width [um $block [$array_master getWidth]]
    set array_height [um $block [$array_master getHeight]]
    set block_width [expr {2 * $array_width + $array_channel}]
    set block_height [expr {2 * $array_height + $array_gap_y}]
    set array_columns [lsort -integer [dict keys $arrays]]
    if {[llength $array_columns] != 9} {
      utl::error FLW 14 "qpc_macros: expects nine array columns, found [llength $array_columns]"
    }
    set ax0 [expr {$cx0 + $array_inset_x}]
    set ax1 [expr {$cx1 - $array_inset_x - $block_width}]
    set top_y [expr {$cy1 - $array_inset_y - $block_height}]
    set middle_y [expr {($cy0 + $cy1 - $block_height) / 2.0}]
    set bottom_y [expr {$cy0 + $array_inset_y}]
    set top_step [expr {($ax1 - $ax0) / 3.0}]
    set bottom_step [expr {($ax1 - $ax0) / 2.0}]
    set slots [list \
      [list [expr {$ax0 + 2 * $top_step}] $top_y] \
      [list $ax1 $top_y] \
      [list $ax1 $middle_y] \
      [list $ax1 $bottom_y] \
      [list [expr {$ax0 + $bottom_step}] $bottom_y] \
      [list $ax0 $bottom_y] \
      [list $ax0 $middle_y] \
      [list $ax0 $top_y] \
      [list [expr {$ax0 + $top_step}] $top_y]]
    foreach column $array_columns slot $slots {
      lassign $slot left bottom
      set banks [lsort -integer [dict keys [dict get $arrays $column]]]
      for {set index 0} {$index < [llength $banks]} {incr index} {
        set inst [dict get $arrays $column [lindex $banks $index]]
        set y [expr {$bottom + ($index / 2) * ($array_height + $array_gap_y)}]
        if {$index % 2 == 0} {
          array_put $block $inst $left $y MY
        } else {
          array_put $block $inst [expr {$left + $array_width + $array_channel}] $y R0
        }
      }
    }

    # Centre row
    # The tag RAM and the payload columns that hold only mask bits serve the
    # whole line, so they take one row in the middle of the core.
    set centre_x [expr {($cx0 + $cx1) / 2.0}]
    set centre_y [expr {($cy0 + $cy1) / 2.0}]
    set row_pitch [expr {2 * 5.4}]
    set left [expr {$centre_x - [llength $centre_files] * $row_pitch / 2.0}]
    set slot 0
    foreach inst $centre_files {
      set height [um $block [[$inst getMaster] getHeight]]
      set x [file_west $block [expr {$left + $slot * $row_pitch}]]
      place_macro -macro_name [$inst getName] -location [list $x [expr {$centre_y - $height / 2.0}]] -orientation R0
      incr slot
    }

    set files 0
    dict for {column list} $slices {
      incr files [llength $list]
    }
    utl::info FLW 13 "qpc_macros: $files register files in [llength $columns] line columns,\
      [expr {[llength $array_columns] * 4}] array macros in [llength $array_columns] blocks,\
      [llength $centre_files] files in the centre row"
  }
}

qpc_macros::run

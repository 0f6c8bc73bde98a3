# Macro placement of the QPC tag unit, sourced by the flow's macro placement step

# The flow sources this file at its top level, so the work is done in procs
# of a namespace and leaves the flow's variables alone
namespace eval qpc_tag_macros {
  # Gaps in um
  variable bank_channel 27.0
  variable bank_back 3.7
  variable level_gap 3.6
  # The band holds the pipeline and its way states beside the tag RAM
  variable band 120.0
  variable tag_channel 21.6
  variable tag_pitch 43.2

  # The platform's power grid has a VDD and VSS pair of M5 straps every
  # 5.4 um, centred 0.396 um from the core's left edge. Pin edges are kept
  # halfway between two pairs, because a strap over a pin edge takes away
  # the via from the pin's M4 to M5.
  variable strap_pitch 5.4
  variable strap_center 0.396

  proc um {block value} {
    return [expr {double($value) / [$block getDbUnitsPerMicron]}]
  }

  # Centre of the pin column, from the placed macro's left edge
  proc pin_offset {block master orient} {
    foreach mterm [$master getMTerms] {
      if {[$mterm getSigType] ne "SIGNAL"} {
        continue
      }
      set box [$mterm getBBox]
      if {[$box xMin] != 0} {
        utl::error FLW 4 "qpc_tag_macros: [$master getName] has a pin off its left edge"
      }
      set center [um $block [expr {([$box xMin] + [$box xMax]) / 2.0}]]
      if {$orient in {MY R180}} {
        return [expr {[um $block [$master getWidth]] - $center}]
      }
      return $center
    }
  }

  # The pin column goes onto an M5 track, or halfway between two where
  # between is set. place_macro itself moves the macro vertically so that
  # the M4 pins sit on their tracks.
  proc put {block inst x y orient {between 0}} {
    set tracks [[$block findTrackGrid [[ord::get_db_tech] findLayer M5]] getGridX]
    set origin [um $block [lindex $tracks 0]]
    set pitch [expr {[um $block [lindex $tracks 1]] - $origin}]
    set offset [pin_offset $block [$inst getMaster] $orient]
    set track [expr {round(($x + $offset - $origin) / $pitch) + ($between ? 0.5 : 0.0)}]
    set x [expr {$track * $pitch + $origin - $offset}]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orient
  }

  # Shift that puts a pin edge halfway between straps, at most half a pitch
  proc strap_shift {core_x edge} {
    variable strap_pitch
    variable strap_center
    set phase [expr {fmod($edge - $core_x + $strap_pitch - $strap_center, $strap_pitch)}]
    return [expr {$strap_pitch / 2.0 - $phase}]
  }

  proc run {} {
    variable bank_channel
    variable bank_back
    variable level_gap
    variable band
    variable tag_channel
    variable tag_pitch
    variable strap_pitch
    set block [ord::get_db_block]

    # Macros by bank, row and column. Matching by name keeps added registers
    # out of the way, and a macro that fits neither pattern stops the step.
    set index {\\?\[(\d+)\\?\]}
    set bank_pattern "g_bank${index}\\..*g_column${index}\\..*g_row${index}\\."
    set tag_pattern "u_tag_ram\\..*g_row${index}\\..*g_column${index}\\."
    set banks 0
    set bank_rows 0
    set columns 0
    set tag_rows 0
    set tag_columns 0
    foreach inst [$block getInsts] {
      if {![[$inst getMaster] isBlock]} {
        continue
      }
      set name [$inst getName]
      if {[regexp $bank_pattern $name -> bank column row]} {
        set bank_macro($bank,$row,$column) $inst
        set banks [expr {max($banks, $bank + 1)}]
        set bank_rows [expr {max($bank_rows, $row + 1)}]
        set columns [expr {max($columns, $column + 1)}]
      } elseif {[regexp $tag_pattern $name -> row column]} {
        set tag_macro($row,$column) $inst
        set tag_rows [expr {max($tag_rows, $row + 1)}]
        set tag_columns [expr {max($tag_columns, $column + 1)}]
      } else {
        utl::error FLW 1 "qpc_tag_macros: no place for macro $name"
      }
    }
    if {$bank_rows != 2 || $banks % 2 != 0 || $tag_rows % 2 != 0} {
      utl::error FLW 2 "qpc_tag_macros: expects two macro rows per bank and an even\
        number of banks and of tag RAM rows, found $banks banks of $bank_rows rows\
        and $tag_rows tag RAM rows"
    }
    if {[array size bank_macro] != $banks * $bank_rows * $columns
        || [array size tag_macro] != $tag_rows * $tag_columns} {
      utl::error FLW 3 "qpc_tag_macros: the bank or tag RAM macros do not fill their grid"
    }

    # Core and macro sizes
    set core [$block getCoreArea]
    set core_x [um $block [$core xMin]]
    set core_y [um $block [$core yMin]]
    set core_width [expr {[um $block [$core xMax]] - $core_x}]
    set core_height [expr {[um $block [$core yMax]] - $core_y}]
    set master [$bank_macro(0,0,0) getMaster]
    set bank_width [um $block [$master getWidth]]
    set bank_height [um $block [$master getHeight]]
    set master [$tag_macro(0,0) getMaster]
    set tag_width [um $block [$master getWidth]]
    set tag_height [um $block [$master getHeight]]

    # Bank columns, centred in the core
    set column_pitch [expr {2 * $bank_width + $bank_channel + $bank_back}]
    set block_width [expr {$columns * $column_pitch - $bank_back}]
    set half [expr {$banks / 2}]
    set half_height [expr {$half * $bank_height + ($half - 1) * $level_gap}]
    set block_height [expr {2 * $half_height + $band}]
    if {$block_width > $core_width - $strap_pitch || $block_height > $core_height} {
      utl::error FLW 5 "qpc_tag_macros: the banks take $block_width x $block_height um,\
        the core is $core_width x $core_height um"
    }
    set left [expr {$core_x + ($core_width - $block_width) / 2.0}]
    set left [expr {$left + [strap_shift $core_x [expr {$left + $bank_width}]]}]
    set bottom [expr {$core_y + ($core_height - $block_height) / 2.0}]

    # Data banks. Each column, a 256-bit slice of the coded line, gets a
    # channel that its eight macros face, row 0 of every bank from the left
    # and row 1 from the right, so its row select, SECDED decoders and way
    # select sit between their own macros. The lower banks are flipped, which
    # turns every read port towards the band in the middle.
    for {set bank 0} {$bank < $banks} {incr bank} {
      if {$bank < $half} {
        set y [expr {$bottom + $bank * ($bank_height + $level_gap)}]
        set orients {R180 MX}
      } else {
        set y [expr {$bottom + $half_height + $band
                     + ($bank - $half) * ($bank_height + $level_gap)}]
        set orients {MY R0}
      }
      for {set column 0} {$column < $columns} {incr column} {
        set x [expr {$left + $column * $column_pitch}]
        put $block $bank_macro($bank,0,$column) $x $y [lindex $orients 0]
        put $block $bank_macro($bank,1,$column) [expr {$x + $bank_width + $bank_channel}] \
          $y [lindex $orients 1]
      }
    }

    # Tag RAM in the band, even rows facing odd rows. The register files'
    # pins lie 24 nm from their own M4 supply bars. With an M5 track through
    # the pins, the router's metal there came within 13 nm of the bars and
    # left 230 to 430 faults at each file, while the banks' pins on tracks
    # routed clean. The files' pins therefore go between two tracks.
    set pairs [expr {$tag_columns * $tag_rows / 2}]
    set tag_back [expr {$tag_pitch - 2 * $tag_width - $tag_channel}]
    set tag_block_width [expr {$pairs * $tag_pitch - $tag_back}]
    set tag_left [expr {$core_x + ($core_width - $tag_block_width) / 2.0}]
    set tag_left [expr {$tag_left + [strap_shift $core_x [expr {$tag_left + $tag_width}]]}]
    set tag_y [expr {$bottom + $half_height + ($band - $tag_height) / 2.0}]

    # The tap step cuts the rows MACRO_ROWS_HALO_X from every macro side. A
    # gap behind two macros that is wider than both cuts keeps a sliver of
    # row too short for a tap, so such a gap stops the step.
    set row_halo $::env(MACRO_ROWS_HALO_X)
    foreach gap [list $bank_back $tag_back] {
      if {$gap >= 2 * $row_halo} {
        utl::error FLW 7 "qpc_tag_macros: a [format %.2f $gap] um gap behind two\
          macros keeps a row between the $row_halo um row halos"
      }
    }

    set pair 0
    for {set column 0} {$column < $tag_columns} {incr column} {
      for {set row 0} {$row < $tag_rows} {incr row 2} {
        set x [expr {$tag_left + $pair * $tag_pitch}]
        put $block $tag_macro($row,$column) $x $tag_y MY 1
        put $block $tag_macro([expr {$row + 1}],$column) \
          [expr {$x + $tag_width + $tag_channel}] $tag_y R0 1
        incr pair
      }
    }

    utl::info FLW 6 "qpc_tag_macros: $banks banks of 2 x $columns macros in $columns\
      columns, $tag_rows x $tag_columns tag RAM macros in the band"
  }
}

qpc_tag_macros::run

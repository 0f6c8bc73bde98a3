# Synthesis and timing of one top at the ASAP7 slow corner with gatesyn
# Usage: gatesyn tools/synth.tcl TOP FILELIST SDC OUT_DIR

lassign $argv top filelist sdc out_dir
if {$top eq "" || $out_dir eq ""} {
  error "usage: gatesyn tools/synth.tcl TOP FILELIST SDC OUT_DIR"
}
if {![info exists ::env(FLOW_HOME)]} {
  error "FLOW_HOME is not set"
}
set threads [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 2}]
set memory_limit [expr {[info exists ::env(SYNTH_MEMORY_LIMIT)] ? $::env(SYNTH_MEMORY_LIMIT) : 4096}]
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

# Slow corner cells, RVT as in the flow
# The first library sets the units (ps), so the macros, which are in ns,
# come last.
set cell_libs {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
}
set macros {
  fakeram7_256x256
  fakeram7_64x256
  fakeregfile_32x46
  fakeregfile_64x64
  fakeregfile_128x64
}
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

foreach lib $cell_libs {
  read_liberty -dont_use $dont_use $lib_dir/$lib
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

# Layout estimate
read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}

# Sources
set sources {}
set list_file [open $filelist r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  # gatesyn finds an include beside the file that includes it
  if {[string match "+incdir+*" $line]} {
    continue
  }
  lappend sources $line
}
close $list_file
read_rtl -top $top {*}$sources

# Settings
set_thread_count $threads
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_design_rules -same_polarity
set_reset_inputs rst_ni
set_memory_limit $memory_limit

# Modules kept as blocks with the ports of the text, so that a path report
# names the ports that a path crosses. Such a run is for tracing only, since
# nothing is optimised across the kept borders.
if {[info exists ::env(SYNTH_KEEP)] && $::env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -in_place {*}$::env(SYNTH_KEEP)
}

link_design $top
read_sdc $sdc

# Buffer trees for signals that reach many data pins of registers and
# macros. Without them a net to the pins of some 40 macros is timed from one
# small gate, and the netlist slack then turns on which gate synthesis picked
# for it. The unit runs for layout leave the trees to the layout.
if {[info exists ::env(SYNTH_PIN_TREES)] && $::env(SYNTH_PIN_TREES) ne ""} {
  set_layout_estimate -figures [list pin_trees $::env(SYNTH_PIN_TREES)]
}

synthesize -stages $out_dir/stages

# Reports, all against the constraints as written
report_results > $out_dir/results.rpt
report_wns -as_given > $out_dir/wns.rpt
report_tns -as_given > $out_dir/tns.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/drv.rpt
report_checks -path_count 1000 -as_given > $out_dir/paths.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt

# Worst path through each pin named, one report each
if {[info exists ::env(SYNTH_THROUGH)]} {
  set count 0
  set index [open $out_dir/through.txt w]
  foreach pin $::env(SYNTH_THROUGH) {
    incr count
    puts $index "$count $pin"
    report_checks -through [list $pin] -as_given > $out_dir/through_$count.rpt
  }
  close $index
}

write_netlist $out_dir/$top.v

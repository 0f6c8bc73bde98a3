# Reads the layout constraints on a synthesized unit with laypnr, between two
# marker lines, so that make can fail on any warning that read_sdc printed.
# Usage: laypnr -no_init -exit tools/sdc_check.tcl (TOP, NETLIST, SDC in env)

set platform $::env(FLOW_HOME)/platforms/asap7
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib [glob $platform/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*] {
  read_liberty $lib
}
foreach macro {fakeram7_256x256 fakeram7_64x256 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64} {
  read_lef $platform/lef/$macro.lef
  read_liberty $platform/lib/NLDM/$macro.lib
}
read_verilog $::env(PNR_CHECK_NETLIST)
link_design $::env(PNR_CHECK_TOP)

puts "sdc_check: begin"
if {[catch {read_sdc $::env(PNR_CHECK_SDC)} message]} {
  puts "sdc_check: ERROR $message"
}
puts "sdc_check: end"

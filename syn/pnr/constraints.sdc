# Shadbush-CC layout constraints, one unit at a time (ASAP7 units, ps)

set clock_period 3000

# Clock
create_clock -name core_clock -period $clock_period [get_ports clk_i]

# Reference of the port delays
# Inside sb_top the registers on the other side of a unit's ports hang on the
# same clock tree as the unit's own, so they see the edge about as late as the
# unit's registers do. In a unit laid out alone, delays taken against the
# clock at clk_i would launch and capture a whole insertion delay early (960
# ps in the reduced QPC engine). The port delays are therefore taken against
# the clock at one register's clock pin. Once the tree is built, that gives
# each corner its own insertion delay, and none while the clock is ideal.
#
# The timer counts macros among the registers too, and in the QPC tag unit the
# first clock pin it listed was a RAM macro's, about 400 ps earlier on the tree
# than most registers. We therefore take the first clock pin that does not
# belong to a memory. In every unit whose first pin was already a register's,
# that is the same pin as before.
set reference_pin ""
foreach clock_pin [all_registers -clock_pins] {
  if {![get_property [get_cells -of_objects $clock_pin] is_memory]} {
    set reference_pin $clock_pin
    break
  }
}
if {$reference_pin eq ""} {
  error "constraints.sdc: no register outside the macros to take the port delays from"
}
puts "reference_pin: [get_full_name $reference_pin]"

# Inputs
# The neighbouring registers launch from the reference. The maximum leaves
# them 30% of the period, and the minimum is their fastest clock to Q. rst_ni
# is among them. Inside sb_top it comes from the reset synchronizer, a
# register on the same clock, so a unit's reset pin is timed like its data
# pins and its recovery and removal checks count.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max 900 -clock core_clock -reference_pin $reference_pin $data_inputs
set_input_delay -min 50 -clock core_clock -reference_pin $reference_pin $data_inputs

# Outputs
# The receiving registers get 30% of the period. The negative minimum is
# their 20 ps hold time.
set_output_delay -max 900 -clock core_clock -reference_pin $reference_pin [all_outputs]
set_output_delay -min -20 -clock core_clock -reference_pin $reference_pin [all_outputs]

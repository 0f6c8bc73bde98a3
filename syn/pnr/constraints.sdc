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
set reference_pin [lindex [all_registers -clock_pins] 0]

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

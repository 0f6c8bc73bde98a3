# Shadbush-CC layout constraints, one unit at a time (ASAP7 units, ps)

set clock_period 3000

# Clocks
# Inside sb_top the registers on the other side of a unit's ports hang on the
# same clock tree as the unit's own, so they see the edge about as late as the
# unit's registers do. A unit laid out alone has no such neighbours, and port
# delays taken against core_clock at clk_i would launch and capture a whole
# insertion delay early (960 ps in the reduced QPC engine). The ports are
# therefore timed against io_clock, a virtual clock of the same period. Once
# the tree is built, the layout gives it the arrival of the edge at the unit's
# registers as source latency, the earliest for hold and the latest for setup.
# Before the tree both clocks are ideal and the latency is zero.
create_clock -name core_clock -period $clock_period [get_ports clk_i]
create_clock -name io_clock -period $clock_period

# Inputs
# The neighbouring registers launch on io_clock. The maximum leaves them 30%
# of the period, and the minimum is their fastest clock to Q. rst_ni is among
# them. Inside sb_top it comes from the reset synchronizer, a register on the
# same clock, so a unit's reset pin is timed like its data pins and its
# recovery and removal checks count.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max 900 -clock io_clock $data_inputs
set_input_delay -min 50 -clock io_clock $data_inputs

# Outputs
# The receiving registers get 30% of the period. The negative minimum is
# their 20 ps hold time.
set_output_delay -max 900 -clock io_clock [all_outputs]
set_output_delay -min -20 -clock io_clock [all_outputs]

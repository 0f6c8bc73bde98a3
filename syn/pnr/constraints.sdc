# Shadbush-CC layout constraints, one unit at a time (ASAP7 units, ps)

set clock_period 3000
set clock_port [get_ports clk_i]

# Clock
create_clock -name core_clock -period $clock_period $clock_port

# Inputs
# The neighbouring blocks launch from flops on the same clock. The maximum
# leaves them 30% of the period, and the minimum is their fastest clock to Q.
# rst_ni is among them. Inside sb_top it comes from the reset synchronizer, a
# register on the same clock, so a unit's reset pin is timed like its data
# pins and its recovery and removal checks count.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max 900 -clock core_clock $data_inputs
set_input_delay -min 50 -clock core_clock $data_inputs

# Outputs
# The receiving flops get 30% of the period. The negative minimum is their
# 20 ps hold time.
set_output_delay -max 900 -clock core_clock [all_outputs]
set_output_delay -min -20 -clock core_clock [all_outputs]

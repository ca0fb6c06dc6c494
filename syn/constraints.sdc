# 400 MHz; ASAP7 time unit is the picosecond.
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# PORT DELAYS
# Flit, AXI and APB partners of the slice launch and capture on clk. Each
# side is given 30% of the cycle at most and 5% at least.
set io_max [expr {0.30 * $clock_period}]
set io_min [expr {0.05 * $clock_period}]

# A unit laid out alone by make pnr has inner nets of the slice at its ports
# and keeps the 30% maximum, as make synth-unit does. An input-to-output path
# through the unit then gets 40% of the cycle (a half-and-half split leaves a
# feedthrough no time at all), and a path across two units is timed whole
# only by make synth. A neighbour's register can drive an inner net directly,
# so the minimum is 0 on both sides and the receiving unit holds the whole
# hold margin.
set design_name mhn_slice
if {[info exists ::env(DESIGN_NAME)]} {
  set design_name $::env(DESIGN_NAME)
}
if {$design_name ne "mhn_slice"} {
  set io_min 0
}

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max $io_max $data_inputs
set_input_delay  -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

set_load 2.0 [all_outputs]

# 400 MHz; ASAP7 time unit is the picosecond.
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# PORT DELAYS
# Flit, AXI and APB partners launch and capture on clk. Each side is given
# 30% of the cycle at most and 5% at least.
set io_max [expr {0.30 * $clock_period}]
set io_min [expr {0.05 * $clock_period}]
set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max $io_max $data_inputs
set_input_delay  -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

set_load 2.0 [all_outputs]

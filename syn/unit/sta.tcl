# Static timing of one unit at the slow corner.
set unit $::env(UNIT)
set out_dir $::env(UNIT_OUT)
foreach lib $::env(UNIT_LIBS) {
  read_liberty $lib
}
read_verilog $out_dir/netlist.v
link_design $unit

# CONSTRAINTS
# The unit's inputs come from flops or logic of the neighbouring units and
# its outputs go to logic there, so each side is given 30% of the cycle.
# A unit path that meets this leaves 40% of the cycle for its partner.
set clock_period $::env(UNIT_PERIOD)
set io_fraction 0.30
create_clock -name clk -period $clock_period [get_ports clk]
set io_delay [expr {$io_fraction * $clock_period}]
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk $io_delay $data_inputs
set_output_delay -clock clk $io_delay [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Before placement rst_n has no buffer tree, so its fanout delay says nothing.
set_false_path -from [get_ports rst_n]

# REPORTS
report_worst_slack -max -digits 1 > $out_dir/worst_slack.rpt
report_tns -digits 1 > $out_dir/tns.rpt
report_checks -path_delay max -group_path_count 1000 -endpoint_path_count 1 \
  -format end -digits 1 > $out_dir/worst_endpoints.rpt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -format summary -digits 1 > $out_dir/worst_summary.rpt
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $out_dir/worst_paths.rpt

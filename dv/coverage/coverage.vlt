`verilator_config
// Testbenches, reference model and RAM models carry no coverage points
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/model/*"
coverage_off -file "*dv/ram/*"
coverage_off -file "*dv/tests/*"

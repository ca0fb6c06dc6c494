# Whole-design elaboration check: no latch, loop, undriven or multiply driven net.
yosys read_slang -I rtl -f rtl/mhn_slice.f -f dv/ram/ram_models.f --top mhn_slice
yosys hierarchy -check -top mhn_slice
yosys proc
yosys flatten
yosys opt_clean -purge

# LATCHES
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# LOOPS, UNDRIVEN AND MULTIPLY DRIVEN NETS
yosys check -assert

# Generic cell count of one unit, elaborated and flattened as for make synth-unit.
set unit $::env(UNIT)
yosys read_slang -I rtl -f rtl/mhn_slice.f --top $unit --no-implicit-memories
yosys hierarchy -check -top $unit
yosys synth -top $unit -flatten -noabc -noshare
yosys tee -o $::env(UNIT_OUT)/generic_stat.txt stat

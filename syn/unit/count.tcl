# Generic cell count of one unit with its submodules, before mapping.
set unit $::env(UNIT)
set out_dir $::env(UNIT_OUT)

# The macro cells come in as black boxes so that the RAM wrappers bind to them.
foreach lib $::env(UNIT_LIBS) {
  if {[string match *fakeram* $lib] || [string match *fakeregfile* $lib]} {
    yosys read_liberty -lib -ignore_miss_func $lib
  }
}

yosys read_slang -I rtl -f rtl/mhn_slice.f --top $unit --no-implicit-memories
yosys hierarchy -check -top $unit
yosys synth -top $unit -flatten -noabc -noshare
yosys tee -o $out_dir/stat.txt stat

# Quick synthesis of one unit for timing, mapped by abc to the asap7 cells.
set unit $::env(UNIT)
set out_dir $::env(UNIT_OUT)
set libs $::env(UNIT_LIBS)
set dff_lib $::env(UNIT_DFF_LIB)

# LIBERTY
# The macro cells come in as black boxes so that the RAM wrappers bind to them.
foreach lib $libs {
  yosys read_liberty -lib -ignore_miss_func $lib
}

# ELABORATION
# Without --no-implicit-memories every unpacked array becomes a memory, and
# arrays written per entry in loops give one write port per entry.
set blackbox_args {}
foreach module [expr {[info exists ::env(UNIT_BLACKBOXES)] ? $::env(UNIT_BLACKBOXES) : {}}] {
  lappend blackbox_args --blackboxed-module $module
}
yosys read_slang -I rtl -f rtl/mhn_slice.f --top $unit --no-implicit-memories {*}$blackbox_args
yosys hierarchy -check -top $unit
# The SAT-based share pass ran for over 30 minutes on the snoop engine, so it
# is left out here as in the full flow.
yosys synth -top $unit -flatten -noabc -noshare
# Flops take the names of the registers they drive, so paths read by name.
yosys rename -wire

# MAPPING
# The full flow maps with the same abc script, but it also runs its own
# canonicalization and keeps hierarchy where configured.
set dont_use {}
foreach pattern $::env(UNIT_DONT_USE) {
  lappend dont_use -dont_use $pattern
}
yosys dfflibmap -liberty $dff_lib {*}$dont_use
yosys opt -purge

set liberty_args {}
foreach lib $libs {
  if {![string match *fakeram* $lib] && ![string match *fakeregfile* $lib]} {
    lappend liberty_args -liberty $lib
  }
}
set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell $::env(UNIT_ABC_DRIVER)"
puts $constr "set_load $::env(UNIT_ABC_LOAD)"
close $constr
yosys abc -script $::env(UNIT_ABC_SCRIPT) {*}$liberty_args {*}$dont_use \
  -constr $out_dir/abc.constr -D $::env(UNIT_PERIOD)

# CLEANUP
yosys setundef -zero
yosys splitnets
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys tee -o $out_dir/stat.txt stat {*}$liberty_args
yosys write_verilog -noattr -noexpr -nohex -nodec $out_dir/netlist.v

# Black box instances keep the parameters of their modules, which the timer
# cannot read, so they are dropped.
if {[llength $blackbox_args]} {
  set file [open $out_dir/netlist.v]
  set text [read $file]
  close $file
  foreach module $::env(UNIT_BLACKBOXES) {
    regsub -all "\n(\[ \t\]*)$module #\\((\[ \t\n\]*\\.\[A-Za-z0-9_\]+\\(\[^()\]*\\),?)*\[ \t\n\]*\\) " \
      $text "\n\\1$module " text
  }
  set file [open $out_dir/netlist.v w]
  puts -nonewline $file $text
  close $file
}

# Joins the split netlists and counts the cells of the whole slice.
set liberty_args {}
foreach lib $::env(SYN_LIBS) {
  yosys read_liberty -lib $lib
  lappend liberty_args -liberty $lib
}

# JOIN
# The slice run writes every black box instance with the unit's parameters,
# which the mapped unit no longer has, so they are dropped.
set joined [open $::env(SYN_NETLIST) w]
foreach netlist $::env(SYN_SPLIT_NETLISTS) {
  set file [open $netlist]
  set text [read $file]
  close $file
  foreach unit $::env(SYN_SPLIT_UNITS) {
    regsub -all "\n(\[ \t\]*)$unit #\\((\[ \t\n\]*\\.\[A-Za-z0-9_\]+\\(\[^()\]*\\),?)*\[ \t\n\]*\\) " \
      $text "\n\\1$unit " text
  }
  puts -nonewline $joined $text
}
close $joined

# STATISTICS
yosys read_verilog $::env(SYN_NETLIST)
yosys hierarchy -check -top mhn_slice
yosys tee -o $::env(SYN_STAT) stat {*}$liberty_args

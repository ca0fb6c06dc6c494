# Mutants

The rows of `mutants.tsv` are deliberate test bugs. `draw.sh` drew them once
(three lines per unit, fifteen in control logic and fifteen in the datapath)
and picked each fault from a fixed operator list. `run.sh` applies each one
to a copy of the project under `build/mutants/` and runs the test named in
the row; the product RTL is never changed. A mutant is killed when that test
fails. A build error or a wall-clock time-out is not a kill.

Later draws only add rows. A row leaves the table only when it no longer
builds or its line is gone. `make mutants` runs them.

`results.tsv` holds one partial run, made on an earlier RTL than the one
committed now, with only the first test of each row (the unit testbench,
or one top-level test for the ingress, the atomics ALU and the registers).
It was stopped by hand: 12 killed, 10 survived, and rows M12, M22 to M24
and M27 to M30 not run. The survivors have neither a new
test nor an equivalence proof yet.

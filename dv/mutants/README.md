# Mutants

The rows of `mutants.tsv` are deliberate test bugs. `draw.sh` drew them once
(three lines per unit, fifteen in control logic and fifteen in the datapath)
and picked each fault from a fixed operator list. `run.sh` applies each one
to a copy of the project under `build/mutants/` and runs the test named in
the row; the product RTL is never changed. A mutant is killed when that test
fails. A build error or a wall-clock time-out is not a kill.

Later draws only add rows. A row leaves the table only when it no longer
builds or its line is gone. `make mutants` runs them; the results of the
last run are in `results.tsv`.

# Mutants

The rows of `mutants.tsv` are deliberate test bugs. Each row is one fault
on one RTL line, kept as old text and new text, with the tests that must
catch it. `run.sh` applies each row to its own copy of the project under
`build/mutants/` and runs its tests there, in order; the product RTL is
never changed. `make mutants` runs the whole table, `make ci` runs it after
lint, elab and test, and `MUTANT_UNITS="filter M04"` picks units or rows.

## Drawing

`draw.sh` drew the first thirty rows with `shuf` from a fixed seed, three
lines per unit, fifteen in control logic and fifteen in the datapath, and
picked each fault from a fixed operator list. Later draws only add rows and
never draw a line already in the table. A row leaves the table only when it
no longer builds or its statement is gone. A row whose statement was
renamed or moved follows it with the same operator.

| row | change | reason |
|-----|--------|--------|
| M04 | follows its statement into `mhn_tracker_action.v` | the tracker entry state was split into wait and action modules |
| M13, M17, M22 to M24 | follow renamed statements | the filter, snoop engine and memory interface renamed state |
| M28 | removed | its statement, the error unit's round-robin pick among fault sources, is gone; faults from every source are now merged in one cycle, so there is no arbiter left to mutate |
| M25 | follows its statement, which now also names `slot_skip_reg` | an atomic whose memory read failed skips its operation; the mutated operator is still the first `\|\|` of the poison decision |
| M31 | drawn as M28's replacement (`draw.sh mhn regs:control`) | keeps ten units at three rows and control logic at fifteen |

Two rows were drawn inside reset branches (M05, M17) by the first
`draw.sh`, which filtered only lines naming `rst_n`. They stay in the table;
the script now skips reset branches for later draws.

## Running

A row's tests are a list of groups separated by `;`. `unit-<name>` runs a
unit testbench, `top:<test>,<test>` runs top-level tests with seed 1, and
`eqy[:<file>,...]` proves the mutated module equivalent to the unmutated
one with `equiv.sh` (the files listed are the modules it instantiates).
`proof` proves the row equivalent with the miter that `dv/formal/<id>.proof`
describes (see below). The first test of each row is the one drawn with it and always runs first; the
tests after it are ordered so that the one most likely to kill runs next.

A mutant is killed when a test fails: a check, an assertion or the cycle
watchdog. A build error, a wall-clock time-out, or a test that is listed in
`dv/tests/known_fail.txt` is never taken as a kill, and the row counts as
not run. The unit testbench is built once per copy, and the top-level
simulator only when the row reaches a top-level test. Mutant builds compile
the generated C++ with `-O0` (`MUTANT_OPT`) and without coverage counters,
which halves the top-level build and costs little, because every test on a
row runs for seconds. A row stops at its first kill. Rows run in parallel,
`MUTANT_JOBS` at a time (one per core, and one per 4 GB of memory, by
default). Where ccache is installed the copies share one compiler cache
under `build/mutants/ccache`, because a one-line change alters only a few
of the generated C++ files (three of 141 for M04).

Before any kill counts, an unmutated control copy runs every test of the
selected rows; if the product fails one of them, the run fails.

A survivor fails the run unless `known_survivors.txt` waives it with its
reason. At most two survivors may be waived there. A row listed there as
equivalent by proof does not excuse a survivor, so a proof that stops
holding after an RTL change fails the run. A row that its `proof`
group proves equivalent reads "equivalent" with the way it was proved, and
any other entry reads "not yet killed" and stands in the known-issues list. M15 and M18 write one
place past the end of a vector or array, which Verilog drops; `equiv.sh`
proves both equivalent with eqy (sat strategy on every partition).

## Proofs of reset values

M05 and M17 change the reset value of a register that is loaded together
with its valid bit, `l4_pull_reg` with the L4 valid and `done_fwded_reg`
with `done_valid_reg`. The mutated module shows the other value at its
output until the register is next loaded, so `equiv.sh` cannot match the two
modules, and only the modules that read the register can show that nothing
depends on it. `dv/formal/mutant_proof.py` proves such rows with SymbiYosys.
`make mutant-proofs` runs the proofs alone, and `make mutants`, so also
`make ci`, runs each as the last group of its row.

The script takes the statement from the row of `mutants.tsv` and applies it
to a copy as `run.sh` does, so the proof follows the statement when the file
changes. `dv/formal/<id>.proof` lists the modules that hold every reader of
the register, the ports wired between them as in the slice, the outputs
whose only readers are inside that group, and the registers that may differ
while their valid bit is low. Every other input is free and the same for
both copies.

Each copy is flattened and its flip-flops turned into ports. The harness
holds one register per pair, read by both copies, and asserts that both
copies compute the same next value and the same outputs. A shared register
stands for a pair that starts equal and stays equal by that assertion, so
the proof covers the miter of two whole copies. Only the registers named as
differing are held once per copy, and the harness asserts them equal
whenever their valid bit is set. Registers without reset start from the
same arbitrary value in both copies, reset is asserted in the first cycle,
and it is free after that. sby proves the miter by k-induction with
`smtbmc yices`. The same miter without its exceptions must then fail in the
base case, which shows that the mutation reached the proof.

Two limits remain. The outputs that a `.proof` file calls internal were
found to have no other reader by reading `mhn_slice.v`, `mhn_tracker.v`,
`mhn_snoop_engine.v` and the bound checkers; the script does not check
this. Flip-flops whose next value is the same net are held as one
register, which would make two such flip-flops without reset start equal.
The script prints how many flip-flops `opt_merge -share_all` would merge,
and it merged none in either miter.

## Results

These are the results of deliberate test bugs applied to copies, never to
the product. They come from the whole table in one `make ci` run (`bash
.ci/run` on a clean clone, `make mutants` after lint, elab and test): four
jobs on an eight-core machine, 793 seconds for the table including the
unmutated control copy, which passed every test of every row. The result
was 21 killed, 2 proved equivalent and 7 survived.

| id | unit | result | killed by |
|----|------|--------|-----------|
| M01 | ingress | killed | smoke |
| M02 | ingress | survived |  |
| M03 | ingress | survived |  |
| M04 | tracker | killed | unit-tracker |
| M05 | tracker | survived |  |
| M06 | tracker | killed | unit-tracker |
| M07 | proto | killed | unit-tracker |
| M08 | proto | killed | unit-tracker |
| M09 | proto | killed | read_owned_trusted |
| M10 | stash | killed | unit-tracker |
| M11 | stash | killed | stash |
| M12 | stash | killed | unit-tracker |
| M13 | filter | killed | unit-snoop_filter |
| M14 | filter | killed | unit-snoop_filter |
| M15 | filter | equivalent |  |
| M16 | snoop | killed | unit-snoop_engine |
| M17 | snoop | survived |  |
| M18 | snoop | equivalent |  |
| M19 | buffer | survived |  |
| M20 | buffer | killed | unit-mem_if |
| M21 | buffer | killed | unit-mem_if |
| M22 | memif | killed | unit-mem_if |
| M23 | memif | killed | unit-mem_if |
| M24 | memif | killed | unit-mem_if |
| M25 | atomic | survived |  |
| M26 | atomic | killed | atomics |
| M27 | atomic | survived |  |
| M29 | regs | killed | unit-err_regs |
| M30 | regs | killed | unit-err_regs |
| M31 | regs | killed | unit-err_regs |

Survivors are listed in `known_survivors.txt`. M02 and M27 are waived with
their reasons. We then ran the six other survivors again on their own with
new tests (`MUTANT_JOBS=2 dv/mutants/run.sh M03 M05 M17 M19 M25 M27`, two
jobs, 2,900 seconds, the control copy passing every test of the rows).

| id | result | killed by |
|----|--------|-----------|
| M03 | killed | credit_timer |
| M05 | survived |  |
| M17 | survived |  |
| M19 | killed | unit-mem_if (ALU reads beside a fill) |
| M25 | killed | atomic_poison_dirty |
| M27 | survived, waived |  |

M05 and M17 change the reset value of a register that is read only
together with its valid bit (`l4_pull_reg` with the L4 valid,
`done_fwded_reg` with `done_valid_reg`). No test can see them, and
`equiv.sh` cannot prove them, because the output of the mutated module
shows the reset value in the cycle after reset and only the modules that
read it ignore it. `make mutant-proofs` proves both equivalent (see Proofs
of reset values), and their rows now end in that proof.

We then ran both rows again with their proofs (`MUTANT_JOBS=2
dv/mutants/run.sh M05 M17`, 3,985 seconds, the control copy passing every
test of the rows). The tests of both rows passed on the mutants, and the
proofs decided both rows.

| id | miter | depth | result | proof seconds |
|----|-------|-------|--------|---------------|
| M05 | `mhn_tracker_front`, `mhn_proto_engine` | 3 | equivalent, fails without its exceptions | 521 |
| M17 | `mhn_se_jobs`, `mhn_proto_engine`, `mhn_tracker_wait`, `mhn_tracker_action` | 2 | equivalent, fails without its exceptions | 2,075 |

The proof seconds include building both copies and the run without
exceptions, on an eight-core machine that other jobs loaded to two to three
times its cores. For M27 `equiv.sh`
leaves one of 120 partitions unproved, the register `less_signed_reg`
itself. With that register left unmatched and a depth of 4, the partition
of `new_value`, which then holds it, is left unproved instead.

The retry rules later gave `mhn_tracker_front` the output `trk_pe_plain`,
which is formed from `l4_pull_reg` and which the protocol engine reads only
with `trk_pe_valid`. The M05 miter still compared it as an output, so its
proof failed (`make mutants` on that version reported M05 as a survivor,
and the run passed only because `run.sh` took its equivalent row in
`known_survivors.txt` as an excuse). The miter now lists `trk_pe_plain` as
internal beside `trk_pe_pull`, and `dv/formal/mutant_proof.py M05` proves
it again (44 s, the run without exceptions failing as it must). `run.sh`
now excuses only a waived survivor.

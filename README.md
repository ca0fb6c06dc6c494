# Manresa-HN

Manresa-HN is one home node slice of a 16-cluster server SoC. Eight slices
share the physical address space, and each one is the point of coherence and
ordering for its lines. The slice keeps a 49,152-entry, 12-way inclusive snoop
filter, tracks 128 transactions, accepts one request a cycle and moves 64-byte
lines over 256-bit paths. It talks to requesters over our own four-channel,
credit-flowed message set (REQ, RSP, SNP, DAT), to memory over AXI4 and to
software over APB4. The RTL is Verilog-2005; the testbench is SystemVerilog.

```
        REQ in          RSP in, ack lane   RSP in, snoop lane      DAT in
          |                    |                   |                  |
  +---------------+    +--------------+   +---------------+  +-----------------+
  | req_ingress   |    | ack_lane     |   | snoop_engine  |  | data_buffer     |--> DAT out
  +-------+-------+    +------+-------+   +---+-------+---+  +---+-------+-----+
          | L1                |               |  SNP out         |       |
  +-------v-------------------v---------------v------------------v--+    |
  | tracker  (+ proto_engine, stash_unit)                          |--> RSP out
  +---+----------------+-------------------+-----------------------+    |
      | L1..L4         |                   |                            |
  +---v-----------+ +--v-------------+ +---v----------------------------v--+
  | snoop_filter  | | atomic_alu     | | mem_if                            |--> AXI4
  +---------------+ +----------------+ +-----------------------------------+
  err_regs: APB4, node table, syndrome log with merging, counters, quarantine, irq
```

## Documents

| file | contents |
|---|---|
| doc/interface.rst | everything seen at the ports and registers: the specification |
| doc/microarchitecture.rst | units, lookup pipeline, interfaces between units |
| doc/design_review.rst | faults found in the plan, their fixes and their tests |
| doc/models.rst | the Murphi models and what they cover |
| doc/known_issues.rst | failing tests, missed targets and features not yet built |
| mhn_regs.h | register offsets and fields for software |

## Building and testing

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
rumur for the models and the OpenROAD flow for synthesis. `bash .ci/run` installs what is
missing and runs `make ci`.

| target | what it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on the shipped RTL with the RAM models |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches and the top-level tests, assertions on, on the coverage build; a test with any assertion or model error fails |
| `make coverage` | line and branch coverage of the shipped RTL per module and for the slice (90% each, exclusions with their reasons in dv/coverage/exclusions.txt) and every cover point of dv/sva/mhn_cover_slice.sv, each hit or missed; a missed point fails |
| `make formal` | the SymbiYosys proofs of dv/formal at small sizes, one line each; an undecided or timed-out proof fails |
| `make mutants` | the mutation table of dv/mutants, each deliberate test bug on its own copy |
| `make mutant-proofs` | the sequential equivalence proofs (SymbiYosys) of the mutants recorded as equivalent by proof; `make mutants` runs them too |
| `make model-selftest` | the reference model's self-test: legal and illegal port sequences played into the model, each case judged |
| `make test-tb` | the testbench self-test (agents, memory and interconnect models) |
| `make ci` | lint, elab, test, the two self-tests, coverage (on the counters of those test runs), formal and mutants, with each step's wall time; this is the test command |
| `make model` | the Murphi models (outside CI) |
| `make synth` | the OpenROAD flow on asap7 to synthesis through `make synth-split`, then static timing at the slow corner and `syn/report.sh` (outside CI; needs FLOW_HOME) |
| `make synth-split [SYN_SPLIT_JOBS=n]` | the flow's synthesis of each large unit alone and of the slice with those units as black boxes, joined into one netlist and timed; results in build/syn_split (outside CI; needs FLOW_HOME) |
| `make synth-single` | the flow's synthesis of the whole slice in one run, timed the same way (outside CI; did not finish on this machine) |
| `make synth-split-unit UNIT=<unit>` | one unit's netlist from `make synth-split`, timed alone with the constraints of `make synth-unit` |
| `make synth-unit UNIT=<module> [UNIT_ABC=quick] [UNIT_BLACKBOXES=<modules>]` | one unit through Yosys and OpenSTA at the slow corner, inputs and outputs at 30% of the period (outside CI; needs FLOW_HOME) |
| `make pnr [PNR_UNITS="<units>"]` | the whole OpenROAD flow on asap7, synthesis to routing and extraction, for each unit of PNR_UNITS alone from syn/config.mk and syn/constraints.sdc, then `syn/pnr_sta.tcl` (routed nets, cells, area, setup and hold slack at WC and BC), the summary of `syn/pnr_report.sh`, `make pnr-gate` and `make pnr-gate-top`; the slice of over 1.4 million cells is far past what a layout on this machine can take, so it goes unit by unit (outside CI; needs FLOW_HOME) |
| `make pnr-gate` | the routed request ingress netlist in Icarus from X with the asap7 cell models: every control output known in every cycle after reset, the same handshake counts as its RTL, and unknown outputs without reset |
| `make pnr-gate-top SIM_COVERAGE=0 [PNR_GL_UNIT=<unit> PNR_GL_RTL="<files>"]` | the top-level testbench with a routed unit's netlist (the request ingress by default) in place of the RTL files of PNR_GL_RTL, on the tests of dv/gate/top_tests.txt |
| `make pnr-gate-slice [PNR_SLICE_NETLIST=<file>] [PNR_SLICE_GB=n]` | Icarus compile of the whole slice netlist of `make synth` under a memory limit, with its time and peak memory |

One top-level test runs as `build/sim/obj/mhn_tb_top +TEST=<name> +SEED=<n>`
(dv/tests/run_tests.sh gives the other plusargs and the pass rule). A trace
build, `make sim-build SIM_TRACE=1 SIM_DIR=build/sim_trace`, also takes
`+VCD=<file>` and dumps the whole slice for the whole run (about 15 MB per
thousand cycles of a loaded slice), so a run is best cut short with
`+MAXERR=`. The reference model prints every message at the ports with
`+MHN_REF_TRACE`.

## Features

* REQ, DAT and two RSP inputs (an acknowledgement lane for CompAck and a
  snoop-response lane) and RSP, SNP and DAT outputs, credit-flowed, one
  flit a cycle each. No credit is granted before the filter's init sweep
  ends, and a flit on the wrong RSP lane is logged and dropped.
* TgtID, field, opcode-attribute, size, stash valid-bit, source and address
  checks at the ingress. A rejected request gets one Comp NDERR and no
  tracker. RetryAck and PCrdGrant when trackers run short, at most two
  grants counting, and unused grants reclaimed and logged.
* 128 trackers with an address CAM, a same-line hazard chain served in
  arrival order, a chain cap of four for new requests, release on CompAck
  for every request that expects one, a CompAck taken only once its grant
  has left or while a forwarding snoop is open, per-wait timers judged at the
  ports, and DBIDResps paced so that no more than eight write beats are
  owed on the shared DAT input link.
* A 49,152-entry, 12-way filter in eight banks, each on six 256x256 RAM
  macros, a three-stage lookup pipeline with the same-set rule and write
  queue forwarding, replacement skipping pinned ways, back-invalidation, an
  init sweep, and a release sweep that uses free bank cycles and takes no
  lookup slot.
* Snoops multicast one flit a cycle, every answer checked on arrival against
  the presence and owner recorded at issue, forwarded snoops only to trusted
  owners that are the only other holder when the result is unique, and a
  timeout per snoop judged by the port cycle of the answer. The snoop
  timeout queue and the job table's build and timer records sit on
  128x64 register file macros.
* The read classes, the dataless CMOs including the persist forms and the
  MakeInvalid discard, the copy-backs and evictions, WriteUnique and
  WriteNoSnp, the stash family with DataPull and StashDone, and far
  atomics (store, load, swap, compare) at the home.
* A 128-line data buffer on four 64x256 RAM macros, with read-modify-write
  merges of partial writes and poison per 64 bits, and an AXI4 master with
  64 read and 64 write IDs, one read AR a cycle in the order the reads
  were decided, read cut-through, posted
  writes, forwarding from a whole posted line, writeback collapse of whole
  and partial lines, and a poisoned rewrite after a write error.
* APB4 registers with the node table, timeouts, a 32-entry syndrome log
  whose records merge repeated faults of one class and node with a repeat
  count, per-class and per-node counters that count every fault,
  quarantine with release, and an interrupt.
* One round-robin arbiter module (a masked priority pick) for every
  round-robin choice in the design.

The features not built yet and every known weakness are in
doc/known_issues.rst.

## Measured results

Figures come from `make test` on the committed RTL, with the reference model
and every bound checker on, unless the row names another target. For this
version the rows of `make test`, `make test-top`, `make test-unit`, the
self-tests, `make coverage`, `make formal` and `make mutants` come from one
run of `bash .ci/run` on the committed RTL with an empty HOME, on an
eight-core machine with 23 GB. stride_4k also reports 0.998 lookups a cycle for
CleanShared at a 4 KB stride against 0.996 spread over the banks (from the
previous version's run, not repeated separately).

| figure | target | measured | make target (test) |
|---|---|---|---|
| unloaded REQ-to-ARVALID latency | 6 cycles or less | 5 cycles | make test (lat_unloaded) |
| DAT-out beats a cycle, mixed read and CMO workload, 40-cycle memory | 0.9 or more | 1.000 (the DAT-out link is full) | make test (tput_mixed) |
| worst fault-logging latency, 1% malformed messages | 64 cycles or less | 8 cycles (seed 1, 1.20% of the window's 83,308 input flits malformed, 2,357 faults of seven kinds in the run) and 7 cycles (seed 2, 1.58% of 84,484 flits, 2,699 faults) | make test (flt_mixed_1pct) |
| longest request life, 1% malformed messages | 4,096 cycles or less | 426 cycles (seed 1) and 396 cycles (seed 2), measured at the agents for the models still in the checks; a_tracker_life checks every entry | make test (flt_mixed_1pct) |
| DAT-out beats a cycle to models 0 to 11, 1% malformed messages, against the same models in tput_mixed, both over 40,000 cycles | no more than 10% below | 0.820 (seed 1, 1.20% malformed) and 0.775 (seed 2, 1.58%) against 0.749; seed 101 has only 0.95% malformed and fails the test's 1% check, and seed 102 fails on a reference-model error (doc/known_issues.rst) | make test (flt_mixed_1pct, tput_mixed) |
| worst fault-logging latency, two nodes flooding every input | 64 cycles or less | 64 cycles over 14,014 faults in 363 records | make test (flt_flood) |
| overload run, eight outstanding per model | no deadlock, every request within 4,096 cycles | 1.000 beats, 0.015 retries a cycle, longest request life 385 cycles | make test (tput_overload) |
| entries ahead of a joining entry, chain grown by credited requests | 5 or fewer | 5 | make test (chain_credit) |
| release sweep under a lookup stream that follows its bank | 319,488 cycles or less (the specification's bound with no owned lines) | 9,373 cycles, 0.93 requests a cycle | make test (sweep_follow) |
| write beats a cycle, 72 WriteUniqueFulls from six nodes, paced by the write beats owed | no well-behaved node timed out | 0.187 (144 beats in 769 cycles) at the default and at the minimum WDATA_TIMEOUT, no node timed out or quarantined; an earlier version gave 0.766, and which change lowered it has not been traced (doc/known_issues.rst) | make test (contain_write_burst) |
| top-level tests | all pass | 195 passed, 7 failed, all listed in doc/known_issues.rst (rand_faults_quar_owner seeds 1 and 2, quar_write_data_sweep seeds 1 and 4 and quar_take_threshold on reference-model gaps of a threshold quarantine's landing window, flt_mixed_1pct seeds 101 and 102) | make test-top |
| unit testbenches | all pass | 7 passed, 0 failed | make test-unit |
| reference model and testbench self-tests | all pass | model 159 cases, 0 failed; testbench 7 passed, 0 failed | make model-selftest, make test-tb |
| line and branch coverage of the shipped RTL | 90% or more each | 99.9% of lines (4,909 of 4,914) and 99.0% of branches (1,508 of 1,524) over the unit benches and the 195 passing top-level runs; lowest modules mhn_err_count (83.3% of branches), mhn_err_merge (90.0%), mhn_req_credit (92.9%), mhn_db_copy (94.4%), mhn_tracker_in (95.0%) and mhn_tracker_fault (95.8%); 79 of 80 cover points hit, and the acknowledgement-lane queue-full point excluded as unreachable (dv/coverage/exclusions.txt) | make coverage (in make ci) |
| proofs | every proof decided | 17 passed, 0 failed: eight unbounded proofs (round-robin wait bound, FIFO order, a single owner after a unique grant, hazard chain order and entry life, REQ and protocol credit counts, read ID pool, memory read order, the acknowledgement lane's credit floor) and the data buffer line proof, each with a cover check; the longest was tracker_chain_order at 53.3 s | make formal |
| mutants | every mutant killed, at most two waived | 24 killed, M15 and M18 proved equivalent by eqy, M05 and M17 by their proofs, M02 and M27 survived (both waived); the unmutated control passed every test of the table in 488 s; 1,245 s with 5 jobs in the run of `bash .ci/run` | make mutants |
| CI wall time | half an hour | missed: 2,251 s, with lint 68 s, elab 160 s, sim-build 289 s, test-unit 499 s, model-selftest 35 s and test-tb 61 s side by side, test-top 714 s and formal 71 s side by side once the build was done, coverage 3 s and mutants 1,245 s, on an eight-core machine with 23 GB that also ran two top-level simulations in the run's first minutes; a smaller machine takes longer (doc/known_issues.rst) | bash .ci/run |
| synthesis and timing at 400 MHz | no negative slack | missed: worst setup slack -1,305.7 ps at the slow corner before placement, total negative slack -20,224,166 ps, 28,630 of 161,232 endpoints failing; 1,477,751 cells, 323,812 um^2, 65 macros (fakeram7_256x256 x49, fakeram7_64x256 x6, fakeram7_128x64 x5, fakeregfile_128x64 x5). Every one of the worst 20,000 endpoints starts at the tracker's entry valid bits and runs through the memory write pick, the data buffer's bank order and DAT input show decision and the tracker's write data take into the buffer (see doc/known_issues.rst). The netlist is of an earlier version's RTL, with the quarantine view, write post, check pick and timer age cuts and before the later timing changes, and the whole slice has not been synthesized since. The run took 4,668 s with SYN_SPLIT_JOBS=5 on a machine shared with other builds, with a 13.0 GB peak; the longest unit run was mhn_db_row_bits (70 min). The first whole-slice netlist gave -1,591.0 ps with 90,025 endpoints failing | make synth |
| unit timing at 400 MHz, slow corner | no negative slack | on the previous version, with the flow's own mapping of the split run: met in mhn_tracker_chain (+1270.0 ps, 48,776 cells, 6,536 um^2), mhn_err_merge (+809.4 ps, 51,199 cells, 7,050 um^2) and mhn_tracker_wait (+568.1 ps, 31,891 cells, 4,394 um^2); missed in mhn_se_jobs (-156.1 ps, 207,887 cells, 26,169 um^2, active_reg to send_slot), timed before its send pick was changed and not again after it | make synth-split-unit |
| unit timing at 400 MHz, slow corner, per-unit map | no negative slack | on this version, quick script: met in mhn_tracker_in (+14.3 ps, 64,702 cells, with the write data input's check of the quarantine view, and +32.3 ps, 68,676 cells, with the full script; +78.6 ps quick before that check), mhn_tracker_phase (+270.0 ps, 8,750 cells), mhn_mi_write (+73.5 ps, 63,240 cells, with the request fields of the AXI records), mhn_mi_read (+959.9 ps, 49,733 cells), mhn_tracker_record (+445.4 ps, 254,097 cells), mhn_tracker_action (+825.8 ps, 34,243 cells), mhn_tracker_wait (+521.8 ps, 33,972 cells), mhn_db_row_bits (+213.1 ps, 220,835 cells, with the posted poison and pull fill bits) and mhn_data_buffer with mhn_db_row_bits as a black box (+20.9 ps, 69,026 cells, with the staged parked bit registered; the four port readies at the end of the bank order move by some tens of picoseconds with small netlist changes); with the full script, met in mhn_err_count (+347.4 ps, 25,439 cells); missed in mhn_snoop_engine with its job table (-211.4 ps quick, a SrcID bit of db_din_flit to se_din_write, 215,067 cells, se_din_hold met by 425.2 ps; -274.1 ps before the DAT hold was kept for snoop answers only), mhn_tracker_fault (-48.6 ps quick, valid_reg to fault_index, 31,284 cells, and -111.9 ps before its UNEXP_RSP flag) and mhn_tracker_out (-581.8 ps quick, 254 failing end points, all output ports, valid_reg through the data send pick to trk_ds_line, 39,069 cells). On the previous version: met in mhn_tracker_in (+7.6 ps with the full script, 66,714 cells, and +52.1 ps quick; it missed by 178.5 ps quick before the CompAck and pull differences were formed a cycle ahead) and mhn_data_buffer with mhn_db_row_bits as a black box (+99.2 ps full, 67,066 cells; it missed by 426.7 ps before the registered clears); missed in mhn_snoop_engine with its job table (-69.6 ps quick, a TxnID bit of db_din_flit to se_din_write, 215,149 cells, from -223.3 ps before the one-hot source compares and -258.9 ps before the answer classes); the full script was not run on the snoop engine. Earlier figures, on the RTL before the previous version's restructuring: mhn_se_timer (+611.6 ps), mhn_se_check (+703.1 ps), mhn_db_row_bits (+354.1 ps, quick), mhn_db_banks (+1265.1 ps), mhn_db_fill (+404.1 ps), mhn_db_hold (+505.7 ps), mhn_db_dat_out (+1334.7 ps), mhn_rr_arbiter (128), mhn_tracker_cam, mhn_snoop_filter, mhn_sf_wq, mhn_sf_resolve, mhn_tracker_front (+103.2 ps, before the pinned-way limit) and mhn_tracker_fault (+216.7 ps) | make synth-unit |
| layout at 400 MHz, unit by unit | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | met in the four units laid out with the committed SDC (30% maximum and 0 minimum on unit ports): mhn_ack_lane 4,210 of 4,210 nets routed, 0 violations, setup +883.7 ps (WC) and +956.3 ps (BC), hold +33.4 ps (WC) and +8.9 ps (BC), 4,069 cells, 540.0 um^2; mhn_stash_unit 2,648 of 2,648, 0 violations, setup +300.7 ps and +673.2 ps, hold +0.1 ps and +0.1 ps (a port-to-port wire), 2,617 cells, 352.5 um^2; mhn_proto_engine 7,978 of 7,978, 0 violations, setup +5.8 ps and +513.3 ps, hold +58.9 ps and +21.0 ps, 7,941 cells, 1,118.0 um^2; mhn_req_ingress 14,853 of 14,853, 0 violations, setup +13.7 ps and +552.0 ps, hold +49.8 ps and +16.0 ps, 14,265 cells, 1,752.7 um^2 (laid out again on the RTL with trk_grant_room; the first three were laid out on an earlier RTL, and none of the four has changed since). The tracker, snoop engine and data buffer, which changed in this version, are not laid out. The slice goes unit by unit because its more than 1.4 million cells are far past what a layout here can take (doc/known_issues.rst) | make pnr-unit-mhn_ack_lane, make pnr-unit-mhn_stash_unit, make pnr-unit-mhn_proto_engine, make pnr-unit-mhn_req_ingress, make pnr-report |
| gate-level netlist from X, control outputs after reset | known in every cycle | routed mhn_req_ingress netlist (laid out with the committed SDC, on RTL that this version does not change) in Icarus, run on the previous version: known in all 2,000 cycles after a 16-cycle reset, with the same counts as its RTL (998 flits, 406 requests, 999 responses and 710 faults shown); unknown from the first cycle without reset | make pnr-gate |
| whole slice netlist in Icarus | loads, or its size measured | a make synth netlist of 1,477,751 cells ran out of an 8 GB limit after 77 s in Icarus's compiler | make pnr-gate-slice PNR_SLICE_GB=8 |
| top-level tests on a gate-level netlist | pass | on the previous version's RTL of the other units and its testbench, smoke, read_miss and writebacks passed with the routed mhn_req_ingress netlist in place of its RTL (3 passed, 0 failed, make pnr-gate-top SIM_COVERAGE=0); this version was not run on a gate-level netlist. On an earlier testbench they passed with the routed mhn_ack_lane netlist in place of its RTL (3 passed, 0 failed, make pnr-gate-top SIM_COVERAGE=0 PNR_GL_UNIT=mhn_ack_lane PNR_GL_RTL=rtl/mhn_ack_lane.v) and with the routed mhn_stash_unit and mhn_proto_engine netlists, each in place of its RTL (3 passed, 0 failed each). They passed as well with the mhn_req_ingress netlist of its earlier layout (half the cycle on unit ports) and with its netlist after synthesis. | make pnr-gate-top SIM_COVERAGE=0 |

The Murphi message model and the pipeline model are run by `make model`,
outside CI; doc/models.rst gives their sizes, run times and results.

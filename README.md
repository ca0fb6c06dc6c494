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

The tools are Verilator 5.052, slang, Yosys with read_slang, rumur for the
models and the OpenROAD flow for synthesis. `bash .ci/run` installs what is
missing and runs `make ci`.

| target | what it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on the shipped RTL with the RAM models |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches and the top-level tests, assertions on; a test with any assertion or model error fails |
| `make mutants` | the mutation table of dv/mutants, each deliberate test bug on its own copy |
| `make mutant-proofs` | the sequential equivalence proofs (SymbiYosys) of the mutants recorded as equivalent by proof; `make mutants` runs them too |
| `make ci` | lint, elab, test and mutants; this is the test command |
| `make model` | the Murphi models (outside CI) |
| `make synth` | the OpenROAD flow on asap7 to synthesis, then static timing at the slow corner (outside CI; needs FLOW_HOME) |
| `make synth-unit UNIT=<module> [UNIT_ABC=quick]` | one unit through Yosys and OpenSTA at the slow corner, inputs and outputs at 30% of the period (outside CI; needs FLOW_HOME) |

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
  for every request that expects one, and per-wait timers judged at the
  ports.
* A 49,152-entry, 12-way filter in eight banks, each on six 256x256 RAM
  macros, a three-stage lookup pipeline with the same-set rule and write
  queue forwarding, replacement skipping pinned ways, back-invalidation, an
  init sweep, and a release sweep that uses free bank cycles and takes no
  lookup slot.
* Snoops multicast one flit a cycle, every answer checked on arrival against
  the presence and owner recorded at issue, forwarded snoops only to trusted
  owners that are the only other holder when the result is unique, and a
  timeout per snoop judged by the port cycle of the answer.
* The read classes, the dataless CMOs including the persist forms and the
  MakeInvalid discard, the copy-backs and evictions, WriteUnique and
  WriteNoSnp, the stash family with DataPull and StashDone, and far
  atomics (store, load, swap, compare) at the home.
* A 128-line data buffer on four 64x256 RAM macros, with read-modify-write
  merges of partial writes and poison per 64 bits, and an AXI4 master with
  64 read and 64 write IDs, one read AR a cycle, read cut-through, posted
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

Figures come from one run of `bash .ci/run` (`make test`) on the committed
RTL, with the reference model and every bound checker on. stride_4k also
reports 0.998 lookups a cycle for CleanShared at a 4 KB stride against
0.996 spread over the banks.

| figure | target | measured | test |
|---|---|---|---|
| unloaded REQ-to-ARVALID latency | 6 cycles or less | 5 cycles | lat_unloaded |
| DAT-out beats a cycle, mixed read and CMO workload, 40-cycle memory | 0.9 or more | 1.000 (the DAT-out link is full) | tput_mixed |
| worst fault-logging latency, 1% malformed messages | 64 cycles or less | 8 cycles over 170 injected faults of seven kinds (seed 1 still fails on two missing OWNER_LOST records, see doc/known_issues.rst) | flt_mixed_1pct |
| longest request life, 1% malformed messages | 4,096 cycles or less | 393 cycles | flt_mixed_1pct |
| DAT-out beats to the good models with 1% malformed messages | no more than 10% below tput_mixed | 38,948 beats to models 0 to 11, against 30,004 in tput_mixed (the test checks at least 90%) | flt_mixed_1pct |
| worst fault-logging latency, two nodes flooding every input | 64 cycles or less | 64 cycles over 13,953 faults in 362 records | flt_flood |
| overload run, eight outstanding per model | no deadlock, every request within 4,096 cycles | 1.000 beats, 0.081 retries a cycle, longest request life 597 cycles | tput_overload |
| entries ahead of a joining entry, chain grown by credited requests | 5 or fewer | 5 | chain_credit |
| top-level tests | all pass | 103 passed, 6 failed (all listed in dv/tests/known_fail.txt and doc/known_issues.rst; four of them passed before this version) | make test-top |
| unit testbenches | all pass | 6 passed, 0 failed | make test-unit |
| mutants | every mutant killed, at most two waived | 24 killed, 4 proved equivalent (M05 and M17 by make mutant-proofs), 2 survived (M02 and M27, both waived) in 1,665 s with 4 jobs | make mutants |
| synthesis and timing at 400 MHz | no negative slack | not measured for the whole slice: three attempts, the last with the hierarchy kept and the area mapping script, did not finish (see doc/known_issues.rst) | make synth |
| unit timing at 400 MHz, slow corner | no negative slack | met in mhn_rr_arbiter (128), mhn_tracker_cam, mhn_snoop_filter, mhn_sf_wq, mhn_sf_resolve, mhn_err_regs, mhn_tracker_front (+103.2 ps), mhn_tracker_way_wait (+433.2 ps) and mhn_tracker_fault (+216.7 ps); missed in mhn_err_merge alone (-49.6 ps) and mhn_se_jobs (-6.6 ps, before its last change); mhn_snoop_engine, mhn_tracker_chain and the data buffer not timed | make synth-unit |

The Murphi message model and the pipeline model are run by `make model`,
outside CI; doc/models.rst gives their sizes, run times and results.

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

The tools are Verilator 5.052, slang, Yosys with read_slang, and rumur for
the models. `bash .ci/run` installs what is missing and runs `make ci`.

| target | what it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on the shipped RTL |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches and the top-level tests, assertions on |
| `make ci` | lint, elab and test; this is the test command |
| `make model` | the Murphi models (outside CI) |

## Features

* REQ, RSP and DAT inputs and RSP, SNP and DAT outputs, credit-flowed, one
  flit a cycle each; no credit is granted before the filter's init sweep
  ends.
* Field, opcode-attribute, size, stash valid-bit, source and address checks
  at the ingress; a rejected request gets one Comp NDERR and no tracker.
  RetryAck and PCrdGrant when trackers run short, at most two grants
  counting, unused grants reclaimed and logged.
* 128 trackers with an address CAM, a same-line hazard chain served in
  arrival order, a chain cap of four for new requests, release on CompAck
  for every request that expects one, and per-wait timers.
* A 49,152-entry, 12-way filter in eight banks behind a single-port RAM
  wrapper, a three-stage lookup pipeline with the same-set rule and write
  queue forwarding, not-recently-used replacement skipping pinned ways,
  back-invalidation, and init and release sweeps.
* Snoops multicast one flit a cycle, every answer checked on arrival against
  the presence and owner recorded at issue, forwarded snoops only to trusted
  owners that are the only other holder when the result is unique, and a
  timeout per snoop.
* The read classes, the dataless CMOs including the persist forms and the
  MakeInvalid discard, the copy-backs and evictions, WriteUnique and
  WriteNoSnp, the stash family with DataPull and StashDone, and far
  atomics (store, load, swap, compare) at the home.
* A 128-line data buffer with byte-enable merge and poison per 64 bits, an
  AXI4 master with 64 read and 64 write IDs, read cut-through, posted
  writes, forwarding from a whole posted line, writeback collapse of whole
  lines, and a poisoned rewrite after a write error.
* APB4 registers with the node table, timeouts, a 32-entry syndrome log,
  per-class and per-node counters, quarantine with release, and an
  interrupt.

The features not built yet and every known weakness are in
doc/known_issues.rst.

## Measured results

All figures come from one run of `make test` (the top-level tests run with
the reference model and every bound checker on).

| figure | target | measured | test |
|---|---|---|---|
| unloaded REQ-to-ARVALID latency | 6 cycles or less | 5 cycles | lat_unloaded |
| DAT-out beats a cycle, mixed read and CMO workload, 40-cycle memory | 0.9 or more | 0.760, missed (RSP in busy 0.939 of cycles) | tput_mixed |
| worst fault-logging latency, 1% malformed messages | 64 cycles or less | 7 cycles over 153 records | flt_mixed_1pct |
| longest request life, 1% malformed messages | 4,096 cycles or less | 563 cycles | flt_mixed_1pct |
| DAT-out beats a cycle with 1% malformed messages | no more than 10% below the fault-free run | 0.759 | flt_mixed_1pct |
| top-level tests | all pass | 33 passed, 11 failed (listed in dv/tests/known_fail.txt) | make test-top |
| unit testbenches | all pass | 4 passed, 0 failed | make test-unit |

The Murphi message model and the pipeline model are run by `make model`,
outside CI; doc/models.rst gives their sizes, run times and results.
Mutation testing (`make mutants`) has not had a complete run; see
doc/known_issues.rst.

Known issues
============

This list holds every failing test, missed target, feature not yet built
and weakness we know of. A test named here still runs in ``make test``. The
runner reports its result but does not fail the build on it
(``dv/tests/known_fail.txt``). A test fails when it reports a failure, when
its log holds any assertion or reference-model error, or when it does not
finish.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - item
     - reason
   * - flt_axi_flood
     - A CleanSharedPersist or CleanSharedPersistSep whose line had a posted
       write that got SLVERR answers RespErr OK instead of DERR. The tracker
       does not use the error the memory interface reports with the write's
       B. A read whose forward from a posted line is decided in the cycle of
       that line's error B can also get the written data unpoisoned.
   * - flt_mixed_1pct
     - Fails on reference-model checks (OWNER_LOST and QUARANTINED records,
       lost writes and poison on lines of released nodes); not all of them
       are settled. The test's own checks pass: every injected fault kind is
       logged within 64 cycles and every request retires within 4,096
       cycles.
   * - quar_fwd_timeout
     - The R23 case itself passes. A later ReadShared to the poisoned line
       gets SC where the reference model expects UC. The model skips that
       lookup's OWNER_LOST for the quarantined owner, so the model is
       probably wrong, but this is not settled.
   * - synthesis
     - ``make synth`` ran on the integrated RTL for 90 minutes and was
       stopped in Yosys's memory passes (opt_mem_priority) on a loaded
       machine. We attribute the time to per-entry arrays written in loops,
       which Yosys infers as memories with many write ports. No cell count,
       area or slack is available, and no path has been fixed.
   * - mutants
     - The whole table ran in ``make ci`` (793 seconds, four jobs): 21
       killed, 2 proved equivalent, 7 survived. M03, M05, M17, M19, M25
       and M27 have no killing test yet, and M02 is waived; all are listed
       in dv/mutants/known_survivors.txt, so they do not fail CI.
   * - message model
     - The message model is checked exhaustively at three requesters and
       one line, family by family. At two lines no family finishes within
       five minutes, so the two-line check the requirements ask for is not
       done. Family 8 (WriteUniqueFull) fits only with one written value.
       Livelock is not checked.

Features not yet built
----------------------

* A stash holds its filter way from its first lookup to its end only when
  its line is in the filter. A stash whose line is absent reserves no way,
  and a pulled WriteUnique*Stash may take another invalid way at its second
  lookup.
* A pull and an atomic never take the newest whole posted line. They wait
  for the B and read memory.
* A WriteUniqueFull that discarded an owner's data does not poison the
  chunks the requester left unwritten.
* An AtomicCompare that does not match still posts the unchanged line. The
  ALU already skips its buffer write and would need to report it.
* When a WriteUniquePtl times out after one of its two beats arrived, that
  beat is posted with the owner's data. The specification writes nothing
  from the requester in that case.
* A stashee that is quarantined by the time of its pull lookup does not get
  the Comp NDERR rule of the specification.
* The snoop engine's timeout queue (5,888 bits) is in flops. Two 128x64
  macros by entry parity are planned (doc/microarchitecture.rst, Storage).
* The pipeline model's cases are not yet settled in the specification or
  tested at the top level: an entry joining a chain with six entries ahead
  (the model's hand-worked case; chain_credit measured at most five), a
  back-invalidation taking an entry reserved by a grant, and the longest
  life when every way of a set is pinned.

Weaknesses
----------

* No worst-case duration of the release sweep is derived. A set that has
  waited 31 cycles for a free cycle of its bank holds lookups to that bank,
  which bounds progress. Under a lookup stream that reads one bank in
  nearly every cycle a sweep took 28,594 and 33,982 cycles
  (``make unit-snoop_filter``, seed 1).
* The snoop engine compares only its oldest snoop timer, so a late answer
  to a younger snoop whose deadline passed while the oldest was being
  settled can be taken as in time. A snoop-data beat that met its deadline
  but waited more than 15 cycles in the DAT input queue is taken as late,
  and nothing bounds that wait.
* A CompAck, write data or pull answer that arrives after its node's wait
  expired but before the quarantine shows in QUAR_STATUS is judged by the
  tracker's own view of the timeout; the snoop engine and the data buffer
  see only QUAR_STATUS, so such a flit on their inputs is not logged
  QUARANTINED.
* The reference model tolerates a RetryAck when the atomic operand slots
  are full or every way of a set is pinned, which the specification does
  not allow. That tolerance could hide a design fault.
* A CompAck wait that starts with the owner's SnpRespFwded starts when the
  snoop job completes, a few cycles after the answer was at the port.
* The ALU's buffer write can wait behind fills, DAT input, sends and a
  memory-interface read on one bank; the data buffer's starvation guard
  holds DAT input and sends only every other cycle, so the checker's
  eight-cycle bound is not proven (it fired once on an intermediate build).
* A continuous stream of refused CompAcks takes the tracker's fault port
  every cycle, so entry faults wait behind it (none are lost) and can miss
  the 64-cycle logging bound. A second fault of the same class in one entry
  before it is logged gives one record.
* The error unit writes or counts every fault within 46 cycles of its fault
  port, which leaves a unit 18 cycles from the flit or timer to its port.
  The snoop engine's own test allows itself 40.
* Under a long R stream into partly written buffer rows every beat is
  parked in the fill store, so merges, reads of parked rows and DAT input
  to them wait until the stream pauses.
* A posted write taken over by a newer one keeps its tracker entry until the
  newer write is granted, so a hot line with a slow B holds more entries.
  When collapsed partial writes together cover a chunk that none covers
  alone, memory's earlier poison bit for that chunk is cleared.
* A grant of a posted write cannot share a cycle with a post, because the
  line addresses sit in a single-port macro.
* The atomics ALU runs one operation at a time (about 7 cycles each).
* A new request waits in the ingress register while any replay is pending,
  unless it chains.
* The read path lets a new read pass waiting reads to other lines, which
  the specification allows. tput_mixed now reaches the DAT-out link's limit
  of one flit a cycle, with the memory R channel also full.
* The unit testbenches, including the new error-unit testbench, were
  written by the designers of their units. Only the top-level tests and the
  reference model come from verifiers who did not read the RTL.
* The reference model's retry bound counts entries whose writes are not yet
  on AXI, and it accepts either RespErr for a persist whose posted write's
  B falls between the request and its first message.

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
   * - unknown_src_ack
     - Write data from an unknown SrcID or a quarantined slot is logged
       UNEXP_DAT rather than UNKNOWN_SRC or QUARANTINED.
   * - quar_fwd_timeout
     - Fails on reference-model checks only; the test's own checks pass. A
       later ReadShared of the line gets CompData SC, because the requester
       of the forwarded read still holds the line SC, where the model
       expects UC.
   * - flt_axi_flood
     - A read that arrives after a failed write's B gets the written data
       unpoisoned, and a CleanSharedPersist whose own posted write failed
       answers RespErr OK instead of DERR.
   * - flt_mixed_1pct
     - Fails on reference-model checks only (OWNER_LOST and QUARANTINED
       records, lost writes and poison on lines of released nodes). The
       test's own checks pass: every injected fault kind is logged within
       64 cycles and every request retires within 4,096 cycles.
   * - synthesis
     - ``make synth`` was started on the integrated RTL and had not
       finished when the session ended. Yosys spent over an hour in its
       memory passes, which we attribute to per-entry arrays written in
       loops being inferred as memories with many write ports. No cell
       count, area or slack is available yet, and no path has been fixed.
   * - mutants
     - See ``dv/mutants/README.md`` for the full-table run and its
       survivors.
   * - message model
     - The message model is checked exhaustively at three requesters and
       one line, family by family. At two lines no family finishes within
       five minutes, so the two-line check the requirements ask for is not
       done. Family 8 (WriteUniqueFull) fits only with one written value.
       Livelock is not checked.

Features not yet built
----------------------

* A stash holds a filter way only when its first lookup hits; a stash of a
  line absent from the filter reserves no way, and its pull may need a
  back-invalidation. A pulled WriteUnique*Stash holds the way its line was
  taken out of, but its second lookup may take another invalid way of the
  set.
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

Known issues
============

This list holds every failing test, missed target, feature not yet built and
weakness we know of. A test named here still runs in ``make test``; the
runner reports its result but does not fail the build on it
(``dv/tests/known_fail.txt``).

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - item
     - reason
   * - tput_mixed
     - DAT out reaches 0.760 beats a cycle against the target of 0.9
       (``make test-top``, test tput_mixed). RSP in is busy 0.939 of cycles,
       so the CompAcks and snoop answers of the workload fill that link.
       One measurement has been made; no change has been tried yet.
   * - rand_coh (seeds 1 and 2), rand_reorder, reset_mid_traffic seed 2
     - The reference model flags a RetryAck (RETRY). The model releases an
       atomic's line when it applies the write data, before the Comp the
       specification waits for, and so counts one entry fewer in the chain.
       Not yet confirmed as a model fault.
   * - rand_coh seed 3, rand_conflict, rand_io, reset_mid_traffic seed 1
     - The reference model matches no owed line value to an AXI write
       (MEMORY_WRITE). The cases traced are an AtomicCompare that misses and
       a partial dirty answer that the slice writes at once with its own
       strobes before reading memory. Not yet decided which side is wrong.
   * - rand_faults
     - The reference model expects a pulled line's dirty value after a
       MakeInvalid discarded it with SnpMakeInvalid; the slice returns the
       memory value, as the specification's discard rule gives.
   * - flt_mixed_1pct
     - The reference model sees UNEXP_RSP records it did not predict
       (3 unpredicted records). Not triaged. The test's own checks pass.
   * - mutants
     - ``make mutants`` has not had a complete run. A partial run on an
       earlier RTL, with one test per row, is in dv/mutants/results.tsv.
       Mutants are not run in CI yet because of their time.
   * - message model
     - The message model is checked exhaustively at three requesters and
       one line, family by family. At two lines no family finishes within
       five minutes, so the two-line check the requirements ask for is not
       done. Family 8 (WriteUniqueFull) fits only with one written value.
       Livelock is not checked.

Features not yet built
----------------------

* A stash does not hold a filter way from its first lookup to its end. A
  pulled WriteUnique*Stash allocates a way again at its second lookup.
* A pull never takes the newest whole posted line; it waits for the B and
  reads memory.
* An atomic never takes the newest whole posted line; it waits for the B
  and reads memory.
* Writeback collapse cancels an older posted write only when the newer line
  is whole. A partial newer line does not take the older line's bytes, so a
  run of partial writes to one line queues one AXI write each. The
  worst-case tracker life in the specification assumes the merge.
* No test grows a hazard chain with credited requests to show that grants
  counting until the head keep it at six entries; retry_credit checks only
  the limit of two grants.
* No test reads with a 4 KB stride to measure lookups a cycle across the
  filter banks.
* The pipeline model shows by hand that an entry can join a chain with six
  entries ahead (a woken head with three waiters, a back-invalidation put
  at the head, then two credited requests), one more than the
  specification's derivation allows. The scaled model at four entries
  found no violation; at five entries it did not finish.
* The specification does not say whether a back-invalidation may take an
  entry reserved by a grant. The pipeline model lets it, and the credited
  request then waits in the ingress register.
* With several sets in flight, the write-queue stall must count the
  lookups already in L2 to L4, not only a full queue. The pipeline model
  has one set and cannot show the difference; the RTL rule is not
  checked against it.
* The pipeline model's liveness is "every state can reach all-idle", so
  starvation of one entry by others is not checked. Credited requests are
  checked only in a run longer than five minutes, outside ``make model``.
* The worst-case tracker life does not add up the wait of a request whose
  set has every way pinned. No test measures the longest life under that
  case.
* The release sweep runs only in cycles with no tracker lookup, so a
  continuous lookup stream can hold it off. The specification asks for one
  lookup slot in four.
* Lines handed over by the release sweep are written poisoned but are not
  logged as OWNER_LOST, because the hand-off carries no slot. A lookup of
  such a line while it still waits in the filter's hand-off buffer can read
  memory before the poisoned write.
* A stashee that is quarantined by the time of its pull lookup does not get
  the Comp NDERR rule of the specification.
* A WriteUniqueFull that discarded an owner's data does not poison the
  chunks the requester left unwritten.
* WriteEvictFull data from a writer that was not the owner is written
  rather than logged as DIRTY_CLAIM.
* A poisoned target chunk of an atomic is seen only by the ALU, after the
  CompData of the old line has left, so that CompData carries RespErr OK.
  AtomicStore's Comp is correct.
* An AtomicCompare that does not match still posts the unchanged line.
* When a WriteUniquePtl times out after one of its two beats arrived, that
  beat is posted with the owner's data; the specification writes nothing
  from the requester in that case.
* A forwarded read between an error B and the end of the poisoned rewrite
  could take the unpoisoned posted line.
* The filter bank RAM is 512 x 600 bits; the data buffer uses 32 byte-lane
  RAMs of 64 x 8 per bank.

Weaknesses
----------

* The snoop engine's job table (about 24 kbit) and timeout queue, the
  tracker's entry records (about 14 kbit) and the data buffer's byte-lane
  RAMs (32 instances of 64x8 per bank) are in flops or in small RAMs that
  match no platform macro. The filter bank RAMs (512 x 600 bits) match no
  ASAP7 fakeram shape either. Synthesis mapping is open.
* Timing is not measured. Paths that look long: the L1 decision (checks,
  CAM compare, free pick) into the filter RAM address, the L4 decision into
  the write queue registers, and ``trk_lk_addr`` to ``sf_lk_ready``.
* The 64-cycle logging bound cannot hold when one unit reports faults
  faster than one a cycle for long, because the error unit logs one record
  a cycle. Under floods of AXI errors an ID waiting to log holds that ID.
* SNP_TIMEOUT records carry the snoop opcode and the tracker index rather
  than the request opcode and the requester's TxnID.
* CompAcks and write data from unknown or quarantined sources are logged as
  UNEXP_RSP or UNEXP_DAT rather than UNKNOWN_SRC or QUARANTINED.
* An answer that is both outside its set and carries a disallowed DataPull
  leaves one record (DIRTY_CLAIM), not two.
* Snoop data carries no port arrival cycle, so a data beat that waited in the
  DAT input queue past the snoop deadline can be timed out although it met
  the deadline at the port.
* The REQ TgtID is not checked.
* The credit timeout starts when the grant is handed to the RSP arbiter, a
  few cycles before PCrdGrant is on the port.
* The atomics ALU runs one operation at a time (about 7 cycles each).
* Each tracker entry holds one pending fault class; a second fault before
  the first is logged overwrites it.
* A new request waits in the ingress register while any replay is pending,
  unless it chains.
* A CompAck wait that starts with the owner's SnpRespFwded or
  SnpRespDataFwded starts when the snoop job completes, a few cycles after
  the answer was valid at the port, so such a wait is a few cycles longer
  than COMPACK_TIMEOUT.
* The unit testbenches were written by the designers of their units, from
  the specification. Only the top-level tests and the reference model come
  from verifiers who did not read the RTL.

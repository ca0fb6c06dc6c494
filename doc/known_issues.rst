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
   * - rand_coh seed 1, rand_reorder seed 1
     - The data buffer's bound checkers fail: ``a_ext_progress`` (the
       memory interface's buffer read waits more than 8 cycles for its bank)
       and ``a_release_progress`` (a held first beat waits more than the 16
       simulated cycles for its release). Both came with the hold store for
       a write's first beat. The tests' own checks and the reference model
       pass. Both tests passed before this change.
   * - rand_conflict seed 3
     - A WriteUniquePtlStash (line 21be3a00ab1, REQ at cycle 13235) is
       served without its stash although the set had a way to hold, after a
       SnpUniqueStash that uses the entry's tracker (reference-model STASH
       and TRACKER errors). The same error showed in an intermediate build
       of rand_conflict seed 1 and went away there.
   * - flt_mixed_1pct seed 1
     - Two OWNER_LOST records the reference model predicts for lines of
       quarantined owners (node 37 at cycle 5704, node 3a at 50238) are
       never logged. The test passed on main after the victim fix, before
       the model's OWNER_LOST timing changes and the later RTL merges, and
       the cause is not traced.
   * - flt_mixed_1pct seed 2
     - Line 1cbad698498 is owned by quarantined node 3d, whose release was
       asked at reference-model cycle 2458. A CleanShared (REQ 2441) logs
       OWNER_LOST at CYCLE 2451 and posts the line poisoned, but the owner
       record survives that lookup. A CleanInvalid (REQ 2451) then logs a
       second OWNER_LOST at CYCLE 2656 and posts the line poisoned again.
       The specification says the first lookup that finds the owner clears
       it. By reading, the protocol engine's update for that CleanShared
       clears the owner, and neither the filter write queue nor the sweep
       restores it, so whether the update reaches the bank is still to be
       traced. Seed 1 passes.
   * - contain_timer_edges
     - The write-data and pull timer edges pass. The PULL_TIMEOUT record
       of a late StashOnceSepShared pull carries the stash request's TxnID
       and opcode, as the record rule gives, and the reference model
       predicts another TxnID.
   * - persist_after_atomic
     - An AtomicCompare whose memory read under partial dirty snoop data
       fails posts nothing, so the owner's dirty bytes are lost and a
       CleanSharedPersistSep behind it answers at once (ORDER, then
       LOST_WRITE). The specification posts the snoop bytes as they came,
       with only those bytes strobed. A fix (drop the failed R beats for an
       atomic's line in the fill stage, let the ALU skip the operation and
       post the line) was written but not built or tested, and is not on
       main. The cases without a read error pass.
   * - synthesis
     - ``make synth`` has not produced a netlist in three attempts. Flat
       ABC mapping of about 1.3 million generic gates ran over an hour and
       was stopped. The third attempt kept the hierarchy
       (``SYNTH_HIERARCHICAL=1``) and used the flow's area script
       (``ABC_AREA=1``). ABC took about 90 minutes for the data buffer
       alone, then mapped the modules up to the snoop filter's in about an
       hour, and had spent over 30 minutes on ``mhn_tracker_chain`` when the
       run was stopped, 3 hours 40 minutes after its start. No cell count,
       area or slack exists for the whole slice.
   * - unit timing misses
     - ``make synth-unit UNIT=mhn_err_merge UNIT_ABC=quick``: ``in_lost[8]``
       misses by 49.6 ps (input fan-out 190 ps, record compare 317 ps, rank
       prefix 263 ps, room and lost 280 ps). Registering ``in_lost`` would
       need the error unit to delay the class it reads.
       ``make synth-unit UNIT=mhn_se_jobs UNIT_ABC=quick`` missed by 6.6 ps
       at ``dat_addr`` before the DAT job read was rebuilt, and was not
       timed again after it. ``mhn_snoop_engine`` (stopped after 30
       minutes in resource sharing), ``mhn_tracker_chain`` (stopped in ABC
       after 22 minutes) and the data buffer were not timed.
   * - tracker life with pinned sets
     - The 3,712-cycle worst case assumes no entry of a chain finds every
       way of its set pinned. A request that does waits in the set's queue,
       up to 800 cycles when first and (k + 1) x 800 with k ahead. A chain
       whose entries each meet a pinned set can live 8,512 cycles, so the
       4,096-cycle life is not guaranteed there.
   * - release sweep length
     - The specification gives 20,480 cycles. Derived from the sweep's
       waits, with every lookup reading the bank of the set being swept, a
       set takes up to 45 cycles (78 when it changes), which is 184,320 to
       319,488 cycles for the 4,096 sets. Each owned line adds up to 34
       cycles and its wait for two free tracker entries. ``make
       unit-snoop_filter`` measured 144,388 cycles under lookups that follow
       the sweep's bank, and 28,650, 33,503 and 27,841 cycles (682 owned
       lines) under the other streams. Meeting the figure would take lookup
       slots, which the specification forbids the sweep.
   * - message model
     - The message model is checked exhaustively at three requesters and
       one line, family by family. At two lines no family finishes within
       five minutes. Family 8 (WriteUniqueFull) fits only with one written
       value. Livelock is not checked.

Features not yet built
----------------------

* The snoop engine's timeout queue (5,888 bits) stays in flops. Two
  fakeram7_128x64 macros by entry parity would need a two-entry prefetch and
  a one-entry write skid, which are not built.
* The tracker does not apply the rule that two write beats whose opcode or
  Resp disagree are UNEXP_DAT and cancel the write. It takes both beats, so
  a cancelled first beat followed by a data beat writes the data beat.

Weaknesses
----------

* ``mhn_data_buffer.v`` is 647 lines after its split, most of them port
  lists and instance wiring.
* ``mhn_tracker_chain.v`` writes ``head_next``, ``lookup_pending_next`` and
  ``credit_head_pending_next`` by a variable index in every iteration of its
  loop over released heads, which the style rules forbid.
* Units check quarantine in the cycle they show a flit. A flit that met its
  deadline but waited in the DAT or snoop-response input queue past the
  node's expiry is logged QUARANTINED. A snoop's expiry cycle now reaches
  the other units' quarantine view combinationally from the snoop timer,
  which has not been timed.
* A persist does not count a failing first B that arrives between its REQ
  and its tracker allocation (two cycles, longer while the ingress holds the
  REQ). The specification allows either.
* The snoop engine now holds the DAT input while its head arrived after the
  oldest expired snoop's deadline. That puts the timer head read, two
  subtracts and a compare in front of the data buffer's show decision,
  which has not been timed. The hold also delays write data, and how long
  it gets is not measured. The tracker holds the DAT input the same way in
  the cycle a write-data wait expires, from ``db_din_wait`` through its
  timer compare, also untimed, and no directed test shows a late beat at
  the queue head in that cycle.
* The write-data timer restarts whenever a response is queued while write
  data is still expected. No flow was checked for doing that.
* Atomics hold their line for about 19 cycles after their CompData while
  the ALU runs, so requests behind an atomic meet the chain cap more often.
  The specification now bounds that time by 32 cycles after the last
  CompData beat, and the reference model counts an atomic toward the cap for
  that long. The bound was chosen from the 17 to 20 cycles seen in the
  random tests, not derived. The ALU runs one operation at a time, so with
  many atomics waiting the slice may exceed it.
* The set queue of a pinned set also holds back requests that need no way,
  for example a WriteNoSnp to an absent line of that set.
* A request that found its set pinned is served in arrival order, but its
  wait is derived only as (k + 1) x 800 cycles with k requests ahead.
* The copy unit that fills a line from a posted line takes a bank after
  every other user. Its checker bounds (32 cycles) are simulated, not
  proven. A chunk poisoned for a discarded owner is written whole with
  stale buffer bytes under the poison. Poisoned data is undefined by the
  specification, but those bytes can belong to an unrelated earlier line.
* A pulled WriteUniqueFullStash whose data timed out drops the beat it got,
  so every chunk goes out poisoned. No test covers it.
* A write's first beat waits in the hold store and reaches its bank about
  two cycles after the last beat, and reads of that row wait for it. A line
  holding a beat accepts a last beat at most every other cycle. tput_mixed
  has no writes, so the effect on write throughput is not measured. The
  release progress bound (16 cycles) is simulated, not proven.
* A send or post that reads a copy-filled row in the cycle or two after the
  failing B of its line still gets the old poison.
* Refusing a copy-filled line as a source after a write of its line fails
  also refuses a newer whole write posted after the failure. The read then
  waits for the B and reads memory.
* The tracker's cap check counts an entry in the cycle it releases.
* A tracker entry counts its pending faults of each class in three bits.
  The limit of four faults per class per entry (OWNER_LOST) is worked out
  by hand and checked only in simulation (``a_count_below_max``). No
  top-level test makes two faults of one class in one tracker entry; the
  repeat path is checked by ``make unit-tracker_fault`` and the bound
  checker.
* OWNER_LOST takes its node at log time. A pull's second lookup can
  overwrite the recorded owner, so a still-pending OWNER_LOST would name
  the new owner.
* The victim of a quarantined owner is posted poisoned from the tracker's
  back-invalidation entry. No bound assertion checks that path.
* Faults of one port cycle on the two RSP lanes are checked by different
  units and usually give two records. The specification now says they
  merge only when the first record still waits.
* The error unit writes or counts every fault within 46 cycles of its fault
  port, which leaves a unit 18 cycles from the flit or timer to its port.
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
  unless it chains. A replay now takes one cycle more (the replay pick is
  registered), which the activation overhead O = 32 still covers. The
  pipeline model does not yet have the registered pick.
* The read path lets a new read pass waiting reads to other lines, which
  the specification allows.
* The unit testbenches were written by the designers of their units. The
  top-level tests and the reference model come from verifiers who did not
  read the RTL. Twice a designer edited the reference model to follow a
  rule they had written (the AtomicCompare without a match, and a persist
  rule that was later undone); verifiers kept the first.
* The pipe_* tests only partly reach their worst cases. pipe_chain_worst
  reached five requests and one back-invalidation ahead, not six entries.
  pipe_bi_grant cannot see which entry a back-invalidation took.
  pipe_queue_sets does not observe the write queue.
* A missing OWNER_LOST for a line of a node waiting for release is caught
  only by later poisoned reads and LOST_WRITE, because the model predicts
  it with a window of 16 x 20,480 cycles.
* The reference model's persist check keeps only the newest eight
  acknowledged write versions of a line. After AXI_WR_LOST the
  specification does not say what a read sees.
* ``tb_snoop_filter``'s seed does not fix its stimulus, so its sweep
  figures move with unrelated changes.
* The snoop send pick now leaves a target quarantined in its pick cycle to
  the build stage, which drops the snoop and returns its credit. The
  longest request life in tput_overload rose from 514 to 597 cycles after
  the timing changes, within 4,096; the cause was not traced.
* M05 and M17 are proved equivalent by ``make mutant-proofs`` (k-induction
  of a miter). That the outputs the proofs do not compare have no other
  reader was checked by reading the RTL, not by the script.
* The reference model accepts either TRK_VALID form for DUP_SNPRESP,
  WRONG_LANE, UNKNOWN_SRC and QUARANTINED records and for a CompAck to an
  entry it sees retired, because the specification does not say. It also
  accepts a memory read that fills a line whose newest posted version is a
  lost owner's poisoned line, which the specification neither allows nor
  forbids.
* snp_deadline's queued-answer case does not show that the DAT input queue
  was ever full.
* An intermediate build showed a stash way error in rand_conflict seed 1 (a
  WriteUniquePtlStash served without its stash although the set had a way
  to hold). It went away with later changes, so a timing-dependent fault in
  the filter or stash unit may remain.
* The model's write-error rule for lines taken from a posted line excludes
  atomics. If the slice copied an atomic's old line before the B while the
  model places it after, the model would expect DERR. Not seen.
* Any lookup that writes a filter row drops the presence bits of every
  quarantined slot of that row, not only the owner's. Between a node's
  quarantine and its reset the filter may then no longer cover every line
  that node holds. Found by reading, not by a test.
* ``dv/sim.mk`` defaults ``SIM_BUILD_JOBS`` to 0, so a plain ``make
  sim-build`` compiles on every core.

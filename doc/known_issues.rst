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
   * - synthesis
     - No cell count, area or slack exists for the whole slice.
       ``make synth-single`` (the flow in one run, hierarchy kept) did not
       finish in four attempts, the last stopped by the out-of-memory
       killer after 1 hour 15 minutes, before ABC. ``make synth`` now runs
       the split flow (``make synth-split``). Its first full-size run, with
       ``SYN_SPLIT_JOBS=2`` on a machine shared with other builds (load
       average above 30 for most of it), was stopped after 3 hours 38
       minutes to free the machine. By then 12 of the 13 units and the
       slice with the units as black boxes had netlists, the last unit
       (``mhn_tracker_in``) was still in its coarse passes, and nothing had
       been joined or timed. The ABC map of ``mhn_db_row_bits`` (113,361
       generic cells, one module) took about 2 hours 20 minutes and bounds
       the run. The netlists were of the RTL before this version's write
       data pacing and DAT input age. The cross-unit
       paths (the quarantine view from ``mhn_se_timer`` into the ingress,
       the tracker and the data buffer, the DAT input holds of the snoop
       engine and the tracker, and the filter's L4 quarantine mask) are
       therefore still untimed at slice level.
   * - unit timing misses
     - ``make synth-split-unit UNIT=mhn_se_jobs`` misses by 156.1 ps
       (``active_reg`` through the send arbiter, the unsent-row read and
       its priority encoder to ``send_slot``, an output that the unit
       constraints give 30% of the cycle). The send slot is now taken from
       each job's first unsent target through the one-hot grant, which
       removes the index decode, the row multiplexer and the encoder from
       that path. The unit was mapped again after the change (50 minutes)
       but its netlist was not timed before this version closed.
       ``make synth-unit UNIT=mhn_tracker_in UNIT_ABC=quick`` misses by
       151.8 ps (``er_to_wdata`` to ``trk_din_hold``, through the write
       data deadline adder, the timer compares and the OR of 128 entries).
       The same run gives -10.3 ps from ``ack_rin_wait`` to
       ``late_ack_convert``. Before the DAT input age was registered and the
       CompAck take moved last, the same target gave -178.5 ps
       (``ack_rin_flit`` to ``trk_din_hold``), and -233.5 ps on the RTL
       before this version's tracker restructuring. ``er_to_wdata`` and
       ``db_din_age`` leave flops in the slice, but the unit constraints
       give every input 30% of the cycle. ``make synth-unit
       UNIT=mhn_snoop_engine UNIT_BLACKBOXES=mhn_se_jobs`` misses by 1.5 ps
       (``db_din_flit`` to ``se_din_write``, a path the DAT input age does
       not touch), after +102.6 ps on the RTL before the age and -171.6 ps on the RTL
       before this version's snoop engine restructuring. The quarantine view from the snoop timer, the DAT
       input holds and the filter's L4 quarantine mask cross several units
       and were timed only inside one unit each, never at slice level.
   * - cover point excluded
     - ``make coverage`` in ``make ci`` hits 79 of the 80 cover points. The
       acknowledgement-lane queue-full point is excluded because no
       stimulus at the ports can reach it. The lane drains its head every
       cycle, so a partner that keeps the credit rules always keeps at
       least one credit (``ack_lane_credit_floor`` in ``make formal``, and
       ``a_partner_keeps_credit`` in every test). The derivation is the
       exclusion's reason in ``dv/coverage/exclusions.txt``, and the report
       fails if any run hits the point. A top-level run that fails is left
       out of the coverage counts.
   * - proofs not complete
     - The chain proof covers ``mhn_tracker_chain`` with the L1 chain check
       of ``mhn_tracker_front`` restated in its wrapper, so the front end,
       the lookup pipeline and the time a lookup takes are not proved, and
       the release bound starts once a head's lookup is done. The read ID
       proof of ``mhn_mi_read`` runs at 4 trackers and 2 IDs, where the
       head queue takes every waiting read and the read table path is never
       used. At 16 trackers, which reach the table, neither abc pdr nor a
       bounded check finished within the 240 s limit, so that path has the
       concurrent checker only. The credit proof has two node-table slots.
   * - proof times under load
     - On a machine with a load average above 30, one ``make formal`` run
       hit the 240 s limit on seven of twelve proofs and covers, the three
       older proofs among them, and the next run passed all twelve with
       ``mi_read_ids`` at 170.4 s. The margin to the limit is small on a
       loaded or two-core machine.
   * - chain decode at small sizes
     - The successor decode of ``mhn_tracker_chain`` works only when
       ``MHN_TRK_N`` is a multiple of 16 and at least 32, but the guards of
       ``rtl/mhn_defs.vh`` let it shrink below that. At 16 entries the high
       index part is a reversed, out-of-range select, which Yosys reads as
       bits 4 and 3 with bit 4 undefined, so entries 8 to 15 are never
       handed to. At 4 entries the decode has no rows and no hand-off is
       driven. Yosys gives only warnings for both. A bench or proof that
       builds the chain at such a size checks a broken chain, which is why
       the chain proof runs at 32 entries.
   * - tracker life with pinned sets
     - A request with AllowRetry 1 whose lookup would pin an eleventh way of
       its set is now retried, and a protocol credit grant counts until its
       request releases its line, so the specification derives 3,712 cycles
       for every entry, credited ones included, with no set queue. On this
       version make lint, make elab and the proofs ``tracker_chain_order``
       and ``req_credit_count`` pass. ``tb_tracker`` and every top-level
       test, ``pinned_set_life``, ``retry_credit`` and
       ``stash_way_absent_once`` among them, have no result yet, because
       their builds did not finish on a heavily shared machine. Nor was
       ``pinned_set_life`` run on the RTL before the change, so it is not
       yet shown to fail there.
   * - resource waits in the tracker life
     - Requests with AllowRetry 1 are now retried instead of waiting for a
       victim's entry, an operand slot or a held DBIDResp, and credited
       requests have them reserved, so the specification derives 3,518
       cycles with no release sweep during the life. ``atomic_slot_retry``
       and ``pace_hold_order`` fail on the RTL before the change (DBIDResps
       211 and 587 cycles after their REQ flits, no retries) and meet their
       checks after it. Their last full runs on the new RTL still failed on
       an assertion of the front end (``a_retry_conditions``) that allowed
       only pinned-way retries, as did ``atomic_hold_bound``,
       ``contain_write_burst``, ``tput_overload``, ``rand_conflict`` 1 and
       ``rand_coh`` 1 and 2, each with every check and the reference model
       passing otherwise. ``bi_entry_retry`` did not build its case: all
       five victims found entries, because some fill reads were still on
       the link when the heads came. The assertion now admits every retry
       cause, and the test waits for every fill's REQ flit, but neither
       change has been built or run, so the three new tests stay in
       ``dv/tests/known_fail.txt``. ``tb_tracker`` was not built on this
       version. Nor were the proofs run; ``mhn_sf_owner_proof`` leaves the
       engine's new retry inputs unconnected, as it does
       ``trk_pe_retry_ok``.
   * - CI wall time
     - The requirement aims at half an hour. This version's run of ``bash
       .ci/run`` took 3,053 s (lint 64 s, elab 226 s, sim-build 353 s and
       test-unit 676 s side by side, test-top 558 s, coverage 5 s, formal
       90 s, mutants 2,047 s). The previous version's run took 4,405 s, and
       the one before that failed after 6,714 s when every top-level mutant
       build ran out of its hour. The mutant step now shares one compiler
       cache among its copies, builds every copy with the same grouping of
       the generated C++ (Verilator's ``-j`` also sets the grouping, so
       copies built with different counts never shared a cached file), runs
       the control first and alone with its tests side by side (772 s), and
       runs no more than one top-level build per 6 GB of memory at a time.
       The longest rows are the two mutant proofs (M17 1,272 s, M05 467 s),
       which start first. The step is still the largest part of the run.
   * - message model
     - The message model is checked exhaustively at three requesters and
       one line, family by family. At two lines no family finishes within
       five minutes. Family 8 (WriteUniqueFull) fits only with one written
       value. Livelock is not checked.

Features not yet built
----------------------

None known.

Weaknesses
----------

* ``atomic_error_cases`` checks the outcome at the ports of 15 atomics whose
  operand is poisoned, never arrives or arrives only in a beat with the
  wrong DataID, or whose memory read fails, alone and combined, on lines
  with no owner, a UD owner or a UDP owner. It kills mutant M25 (the ALU's
  poison decision), which survived every earlier test. Its timeout cases
  use AtomicStore SET, whose result equals the old line when the ALU holds
  a cleared operand, so there only the count of AXI writes would show an
  operation performed in error.
* The specification gives no rule for RespErr on a write data beat, so an
  operand beat that carries DERR or NDERR is not tested. Nor does it say
  which RespErr an atomic gets when its operand is poisoned and its memory
  read gets DECERR. ``atomic_error_cases`` expects NDERR, as the reference
  model does. For an operand that times out while the read also fails, the
  specification now gives NDERR, which the slice gave and the model did not
  until its rule was fixed.
* ``sweep_follow_owned`` times each set of the release sweep from the
  sweep's set register, which the testbench top reads inside the filter.
  The check of 45 cycles a set (78 when the set changes) therefore depends
  on that register moving when the sweep moves on. It fails
  (``dv/tests/known_fail.txt``): one set that the sweep does not change took
  47 cycles against the specification's 45. The whole sweep, the 24
  OWNER_LOST records and the poisoned lines meet their checks. Whether the
  two cycles come from the test's reading of the set register or from the
  sweep is not yet traced.
* ``mhn_data_buffer.v`` is past 600 lines after its split, most of them
  port lists and instance wiring.
* ``mhn_tracker_record`` keeps the request record in flops with 14 read
  ports, because most read indices are picked in the cycle they are read.
  The snoop job table keeps its RSP and DAT answer fields and per-target
  bits in flops for the same reason, about 63,000 generic multiplexer cells.
  The whole tracker's generic cell count was not measured (a run stopped at
  its 40-minute limit).
* The snoop job table's build-stage RAM read assumes that no job is issued
  for an index that is still active (``a_issue_idle`` checks it). The timer
  record read meets a write only for a head entry that is already stale,
  which rests on reasoning and simulation, not a proof. The timer record
  RAM's read address comes from next-head logic that includes the RAM read
  data, and that path has not been timed.
* Units check quarantine in the cycle they show a flit. A flit that met its
  deadline but waited in the DAT or snoop-response input queue past the
  node's expiry is logged QUARANTINED. A snoop's expiry cycle now reaches
  the other units' quarantine view combinationally from the snoop timer,
  which has not been timed.
* A stashee can send its CompAck early during a pulled WriteUnique*Stash,
  while the requester's write data is still timed. A CompAck taken in the
  exact cycle the write-data wait expires delays that expiry, and the DAT
  input hold with it, by one cycle. Found by reading, not by a test.
* A persist does not count a failing first B that arrives between its REQ
  and its tracker allocation (two cycles, longer while the ingress holds the
  REQ). The specification allows either.
* The snoop engine now holds the DAT input while its head arrived after the
  oldest expired snoop's deadline. That puts the timer head read, two
  subtracts and a compare in front of the data buffer's show decision,
  which has not been timed. The hold also delays write data, and how long
  it gets is not measured. The tracker holds the DAT input the same way in
  the cycle a write-data wait expires, from the registered ``db_din_age``
  through its deadline adder and timer compares. Both holds were timed only
  inside their own unit, and no directed test shows a late beat at the
  queue head in that cycle.
* The filter now masks its L4 result with the same combinational
  quarantine view as the other units, so that path also reaches the
  protocol engine untimed.
* An atomic's failed R beat is dropped beat by beat. When beat 0 succeeds
  and beat 1 fails, beat 0's memory bytes are still posted with their
  strobes set. The memory model fails both beats together, so no test
  shows this case.
* Atomics hold their line after their CompData while the ALU runs, so
  requests behind an atomic meet the chain cap more often. The
  specification bounds that time by 137 cycles after the last CompData
  beat, from the eight slots served in turn and 16 cycles an operation. The
  bound ends at the ALU's done pulse, and the cycles the tracker takes
  after it to drop the entry from the count are not in it. The six-cycle
  ALU read wait is derived from the bank order and checked in simulation
  (``a_brd_wait``), not proven. That the execution of an AtomicLoad,
  AtomicSwap or AtomicCompare never finds its row still landing is also
  checked in simulation only (``a_exec_row_landed``).
  If it did, the execution would give up its turn and wait a whole round
  again. ``atomic_hold_bound`` and the random tests pass with the ALU
  checkers on. The test was not run on the RTL before the read hold.
* While an ALU read holds its bank, DAT input shows no flit, for up to six
  cycles for each check or operation.
* A request with AllowRetry 1 that hits its line is retried at the
  pinned-way limit like one that takes a new way, because it would pin its
  line's way. The limit counts the pins sent with the lookup in L2, so a pin
  that frees before L4 still counts and can cause a retry one cycle late.
* A grant counts until its credited request releases its line, so at most
  two credited requests are in the tracker and PCrdGrant flits come more
  slowly under overload. The time from a RetryAck to its PCrdGrant has no
  bound, and a source whose requests keep meeting a pinned set can wait
  many entry lives for its credits. The testbench agents now measure a
  resent request's life from its resend, as the specification measures an
  entry's life from its REQ flit. Before, they measured it from the first
  issue, which counted the wait for the credit. With grants counting until
  the release, that measure is the likely cause of the ReadShared reported
  open past 4,096 cycles in ``retry_credit`` and ``pinned_set_life``. This
  was found by reading the agent and the credit unit and has not been
  confirmed by a run. tput_overload was not rerun.
* ``stash_way_absent_once`` now fills the set nine lines and then three,
  with an 8-cycle memory and an 85-cycle stashee answer, so that no fill
  meets the pinned-way limit beside the held way. Twelve fills at once
  would have three of them retried, which the test does not cover.
* The reference model checks a RetryAck given for the pinned-way limit
  against an upper bound of the pins (every other line of the set with an
  outstanding transaction or a release in the last 16 cycles). It accepts
  such a RetryAck for a request that would have pinned no way, and it does
  not check that a request at the limit was retried.
* That a credited lookup always finds a way, and that requests with
  AllowRetry 1 pin at most ten ways of a set, rest on the derivation and on
  the assertions ``a_credited_finds_way`` and ``a_plain_pins_within_limit``
  in simulation. Neither has a proof. The assertion checks the set of every
  lookup in L2, not every set in every cycle.
* The pipeline model (``dv/murphi/mhn_pipe.m``) still counts a grant until
  its request is head and makes a lookup that finds every way pinned again.
  It was not updated for the pinned-way limit.
* ``tb_tracker`` test 15e drives a filter model that refuses every way while
  no way is pinned in the tracker, which the slice cannot show. It checks
  that such a lookup is made again.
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
  has no writes, so the effect on write throughput is not measured.
* The data buffer's derived bounds (a held beat released within 14 cycles,
  a memory-interface buffer read served within 20) assume that an entry has
  at most one memory read in flight, that ``trk_pu_lines`` pulses at most
  once while a release waits, and that ALU writes are at least eight cycles
  apart. The last was read from the ALU, the first two were not checked in
  the tracker. A buffer read of a row with a parked fill waits for that
  row's merge, which the bank order does not bound, so ``a_ext_progress``
  assumes no parked fill and could fire under a long R stream.
* ``a_release_before_read`` does not cover the cycle in which a write's
  last beat is shown. A buffer read of the held row in exactly that cycle
  would miss the held beat. Found by reading, not by a test.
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
* The error unit writes or counts every fault within 47 cycles of its fault
  port, which leaves a unit 17 cycles from the flit or timer to its port.
  Only the top-level tests check that margin unit by unit.
* ``mhn_err_count`` still adds nine sources for each of its 58 counters and
  compares 288 node IDs a cycle (32,680 generic cells).
* Under a long R stream into partly written buffer rows every beat is
  parked in the fill store, so merges, reads of parked rows and DAT input
  to them wait until the stream pauses.
* A posted write taken over by a newer one keeps its tracker entry until the
  newer write is granted, so a hot line with a slow B holds more entries.
  When collapsed partial writes together cover a chunk that none covers
  alone, memory's earlier poison bit for that chunk is cleared.
* A grant of a posted write cannot share a cycle with a post, because the
  line addresses sit in a single-port macro.
* The atomics ALU runs one check or operation at a time (8 cycles an
  operation without refusals), so the atomic bound grows with the eight
  slots. A pipeline would gain little while ALU writes must stay eight
  cycles apart for the data buffer's bounds.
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
  it with a window of 16 times the sweep bound of 319,488 cycles.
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
* Write data pacing bounds only write beats. Snoop answers with data share
  the DAT input link and are not limited, so a burst of them can still push
  write data, or other snoop answers, past their deadlines. The guarantee
  for write data also assumes a requester response of 4 cycles and an
  interconnect that serves the slice's DAT input in arrival order.
* The tracker life bound assumes that a DBIDResp held by write data pacing
  leaves within O. That is not derived. With every write ahead of it
  answering just before its deadline, four writes pass per W + 1 cycles, so
  a DBIDResp behind many such writes can wait hundreds of cycles.
* The pacing budget is fixed at 8 beats, the figure for the smallest
  WDATA_TIMEOUT. With a larger timeout it still holds DBIDResps back, and
  with a slower interconnect (a longer round trip) it limits a write stream
  below one beat a cycle.
* The mutant runner caps its jobs at one per 4 GB of memory and its
  simultaneous top-level builds at one per 6 GB, because eight simultaneous
  simulator builds ran the machine out of memory and a compiler killed that
  way counts as a build error, not a kill.
* The reference model takes an owner snoop that a lookup may have planned
  before the owner's quarantine, and that never leaves the slice, as that
  lookup finding the quarantined owner (one OWNER_LOST, owner cleared). The
  specification does not say whether a snoop queued before a quarantine is
  sent or dropped. A slice that dropped it after an earlier lookup would
  keep the owner, and the model would flag a second OWNER_LOST and
  poisoned write.
* The reference model accepts either TRK_VALID form for DUP_SNPRESP,
  WRONG_LANE, UNKNOWN_SRC and QUARANTINED records and for a CompAck to an
  entry it sees retired, because the specification does not say. It also
  accepts a memory read that fills a line whose newest posted version is a
  lost owner's poisoned line, which the specification neither allows nor
  forbids.
* Write data pacing holds DBIDResp and CompDBIDResp while more than eight
  write beats would be owed. ``contain_write_burst`` (72 WriteUniqueFulls
  from six nodes) moves 144 write beats in 188 cycles (0.766 beats a
  cycle) at the default and at the minimum WDATA_TIMEOUT with no node
  blamed. The test was not run on the RTL before pacing, so it is not shown
  to fail there. Snoop data is not paced, and how long a held DBIDResp
  waits is not part of the tracker-life derivation.
* The stash way error that came and went in rand_conflict seeds 1 and 3
  was a reference-model fault (a back-invalidation's snoop group bound to
  the stash that followed it in the chain). ``stash_behind_backinv`` pins
  that order.
* The model's write-error rule for lines taken from a posted line excludes
  atomics. If the slice copied an atomic's old line before the B while the
  model places it after, the model would expect DERR. Not seen.
* The five ``beat_op_*`` tests, ``contain_beat_opcode``,
  ``quar_presence`` and the filter-cover check pass with the rest of the
  top-level list. No top-level test has two wrong beats and one right beat
  interleaved.
* The opcode check adds two 128-to-1 selects by the beat's TxnID to the
  tracker's take of a DAT input beat, beside the ones it already had. That
  path, which already missed timing in ``mhn_tracker_in`` alone, has not been
  timed again.
* The filter-cover check in the testbench top runs only at lookups, on the
  line looked up, and skips a node model that left the coherence checks
  (a node expected to be quarantined), because the slice may drop that
  node's answers before its quarantine. A line that no lookup reads is not
  checked between lookups.
* ``dv/sim.mk`` defaults ``SIM_BUILD_JOBS`` to 0, so a plain ``make
  sim-build`` compiles on every core.
* Reading the tracker-life rule with the pinned-way limit case by case
  found nine cases in which the 3,712-cycle bound or the duty never to hang
  does not follow from the specification (design review rows R26 to R34):
  the definition of a pin, waits for a back-invalidation entry, waits for
  an atomic operand slot, DBIDResps held by write data pacing, lookups held
  by a release sweep, the credits of a quarantined node, grants that expire
  unused, grants starved by new requests, and the saturating owed count.
  The waits for a back-invalidation entry, an operand slot and a held
  DBIDResp (R27 to R29) are now bounded, and the derivation gives 3,518
  cycles. The others have no fix yet.
* A release sweep holds lookups (R30): those of the set being swept for up
  to 78 cycles, and every lookup of the slice while a swept line that has
  waited 31 cycles waits for two free entries, which free only as earlier
  poisoned writes get their B. No entries are kept for the sweep, so the
  tracker-life bound is derived only for lives during which no sweep runs.
* Three rules now retry requests with AllowRetry 1 that were not retried
  before: an atomic at six claimed operand slots, a write, copy-back or
  atomic behind four held DBIDResps, and a lookup whose victim finds no
  entry outside the credited reserve. Under bursts of atomics or of slow
  writers this moves waiting from the tracker to the wait for a grant,
  which has no bound (R33), and it caps the atomics in flight with AllowRetry
  1 at six. The throughput of such bursts was not measured.

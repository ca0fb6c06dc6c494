Design review
=============

Before design work the plan was worked through with concrete cases:
operations meeting on the same state, full queues, errors and resets in mid
operation, and recomputed budgets. Each row is a fault that such a case
showed, with its severity, the fix now in the specification, and the test or
run that covers it. Rows R16 to R21 came from a second pass over the fixed
plan. Rows R22 to R25 came from a review of the split RSP input after the
first build missed the throughput target. The last column names the test or run that covers the row; a row
marked "not yet" has no test, and is listed in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - B and C share X. B's MakeUnique gets Comp and releases the line. D's
       ReadUnique then sends SnpUniqueFwd to B, which overtakes the Comp on
       SNP. B forwards and goes I, then takes Comp UC and writes: two
       writers.
     - high
     - Every request with ExpCompAck releases the line only on its CompAck.
     - race_unique_snp_fast; case makeunique_race (``make test``)
   * - R2
     - A holds X in UD and B sends ReadPreferUnique. Whether A passes UD or
       keeps SC, any owner written at L4 before the answer is wrong, and a
       write at completion would bypass the same-set rule.
     - high
     - One filter write per transaction, at L4. Each snoop's answer set
       keeps the L4 record a superset that names the owner. ReadPreferUnique
       is decided at L4. Any other answer is DIRTY_CLAIM.
     - message model (``make model``); rand_coh, whose requester models answer at random from the allowed set
   * - R3
     - C's ReadShared to X hits B's entry at L1 in the cycle B's CompAck
       retires it. C is linked behind a freed entry and never woken.
     - high
     - A release and a link in the same cycle make the new entry active at
       once.
     - pipeline model (``make model``); race_compack_sweep; unit-tracker release and link swept over five offsets
   * - R4
     - D's WriteUniquePtl to X posts 8 valid bytes. B's ReadShared takes the
       posted line and gets 56 invalid bytes.
     - high
     - Only the newest posted line, and only when whole, is used as data.
       Otherwise the read waits for every posted write's B and reads memory.
       Every line given to a requester or stashee is whole.
     - posted_partial_read; stash and rand_* tests for WriteUniquePtlStash
   * - R5
     - CleanSharedPersist posts P1 and owes its response on P1's B. A
       WriteUniqueFull posted before P1's AW collapses P1 and cancels the
       obligation.
     - medium
     - A write that owes a response on its B is never cancelled by
       collapse.
     - persist_collapse; unit-mem_if collapse test
   * - R6
     - Untrusted Q owns X. G's ReadShared sends SnpSharedFwd to Q, which
       times out, and G gets memory data. Q's late CompData then completes
       G's next transaction that reused the TxnID.
     - high
     - Forwarding snoops go only to trusted owners. Untrusted owners get
       non-forwarding snoops and the slice sends the data.
     - read_owned_untrusted checks the non-forwarding snoop; late_owner (the late answer is dropped and logged, and the requester's next transaction with the same TxnID is checked by the reference model)
   * - R7
     - A reset in mid-traffic clears the slice's credit counters while the
       interconnect still counts its credits as held. Grants after the init
       sweep add to the stale ones.
     - high
     - The link partners and the AXI slave share rst_n. No input credit is
       granted before the init sweep ends. The outcome of a mid-traffic
       reset is specified.
     - reset_mid_traffic (two seeds)
   * - R8
     - Eight slow or silent accelerators each take ReadUnique X ahead of G,
       and each wait runs to its timeout. G retires after about 4,500
       cycles.
     - high
     - Chain cap of four for new requests, at most two credit grants
       counting, clamped per-wait timeouts, and a derivation giving at most
       3,712 cycles.
     - silent_chain (silent requesters at the longest timeouts the registers allow; the last retirement is measured against 4,096 cycles)
   * - R9
     - Quarantined Q owned X dirty. After Q's release, H reads the old memory
       value as good data.
     - high
     - The first lookup that finds a quarantined owner posts the line
       poisoned and clears the owner. The release sweep does the same for
       every line the node still owns. Untrusted nodes never get UC on a
       shared read.
     - quarantine_owner
   * - R10
     - WriteBackFull posts and gets BRESP SLVERR. A later ReadShared returns
       the old data with no error.
     - medium
     - The line is written again with every poison bit set, before any newer
       write. A failure of that rewrite is logged as AXI_WR_LOST.
     - axi_errors; unit-mem_if write error and second failure
   * - R11
     - With one eviction per read the lookup pipeline needed 1.45 slots a
       cycle, and DAT out fell to 0.62 beats a cycle.
     - high
     - Back-invalidations take no lookup slot. The throughput workload (60%
       reads, 40% CMOs, filter full) is fixed in the specification.
     - tput_mixed
   * - R12
     - The case of R8, computed at 560 cycles for each chain member.
     - high
     - As R8.
     - silent_chain
   * - R13
     - With every CMO finding holders and every read sending CompAck, RSP in
       needed 1.0 to 1.55 flits a cycle.
     - high
     - Partly accepted. The links stay one flit a cycle, and the channels
       are budgeted at the fixed workload (RSP in about 0.6, SNP out about
       0.45). A channel above 0.9 is reported as the limit.
     - tput_mixed
   * - R14
     - Page-strided traffic put every lookup on one of four filter banks and
       halved the lookup rate.
     - medium
     - Eight banks, selected by an XOR fold of the set index.
     - stride_4k reports lookups a cycle across the banks
   * - R15
     - A's contradicted dirty claim at cycle 15 was logged only after B's
       snoop timeout at cycle 512.
     - medium
     - Every snoop answer is checked on arrival against the presence and
       owner recorded at issue, and logged at once.
     - flt_mixed_1pct; unit-snoop_engine fault latency run
   * - R16
     - Trusted A holds X in UD. B's ReadClean sends SnpCleanFwd, A gives B
       clean data, goes SC and sends its dirty data to the slice over a
       congested DAT link. B's CompAck arrives first and frees the entry, A's
       data is dropped as unexpected, and memory stays stale.
     - high
     - The line is released only when the CompAck (if expected), every snoop
       answer with its data, and any resulting memory write are in. A
       CompAck may arrive before the owner's data.
     - unit-tracker (forwarded ReadShared with CompAck before the owner's data)
   * - R17
     - A owns X in SD and C holds SC. B's ReadUnique sends SnpUniqueFwd to A
       and an invalidating snoop to C. A gives B unique data at once, and B
       writes while C still reads its old copy.
     - high
     - A forwarding snoop that leaves R unique is sent only when the owner is
       the only holder besides R. Otherwise non-forwarding snoops are sent
       and CompData follows every answer.
     - read_owned_trusted; the reference model checks every forwarding snoop
   * - R18
     - B holds X in UD and A's StashOnceUnique targets S. One L4 write cannot
       suit both outcomes: naming S loses B's dirty data when S declines,
       and keeping B misses S when it pulls. A declined WriteUniqueFullStash
       left S as owner, so S's later quarantine poisoned good data.
     - high
     - L4 records the declined state. A DataPull sends the entry through the
       lookup pipeline again to record S before any data goes to S.
     - corner_stash_decline; stash; case stash_pull
   * - R19
     - A's WriteBackFull to X is posted with no AW yet. B's
       CleanSharedPersist finds no owner and no dirty data and answers at
       once. The posted write then fails, or power is lost, and data
       reported persistent is gone.
     - high
     - A persist response waits for the B of every older posted write to the
       line and reports their errors. From the persist's lookup on, those
       writes cannot be collapsed away.
     - persist_collapse; unit-tracker persist tests
   * - R20
     - X has a chain of four. Two credited requests join it, their grants
       stop counting, two more are granted and join: eight entries, and
       about 5,400 cycles for the last.
     - high
     - A grant counts against the limit of two until its credited request
       releases its line, so at most five entries are ahead of any entry
       that joins a chain.
     - retry_credit checks the grant limit; chain_credit grows a chain with credited requests while the head waits
   * - R21
     - DAT-out credits stop for eight cycles and eight R beats go to buffer
       lines. R then delivers a beat every cycle, cut-through always wins,
       and the buffered beats never leave.
     - high
     - A buffered beat that has waited four cycles with a DAT-out credit
       takes DAT out, and the R beat of that cycle goes to its own buffer
       line.
     - unit-mem_if, assertion a_buffered_progress under mixed streams
   * - R22
     - The first build carried CompAcks and snoop answers on one RSP input
       link. It measured 0.939 flits a cycle there, with DAT out held to
       0.760 beats a cycle. At the target the two classes need about 0.41
       and 0.70 flits a cycle.
     - high
     - RSP input has an acknowledgement lane and a snoop-response lane, each
       credit-flowed with its own queue, steered by opcode. A flit on the
       wrong lane is WRONG_LANE and dropped.
     - wrong_lane; unit-snoop_engine lane checks; tput_mixed reports the
       load of each lane
   * - R23
     - Trusted O owns X with one fault to go. R's ReadShared sends
       SnpSharedFwd to O, which forwards to R and then sends a duplicate
       CompAck on the light acknowledgement lane ahead of its SnpRespFwded.
       The quarantine closed the snoop as "I, no data", and the slice sent R
       CompData for a TxnID R had already reused.
     - high
     - A forwarding snoop to a node that becomes quarantined stays open
       until its answer or its timeout. On a timeout after R's CompAck the
       slice sends R nothing and only poisons the line.
     - quar_fwd_race; quar_fwd_timeout; unit-snoop_engine quarantine cases
   * - R24
     - With 128 requests kept outstanding against 124 request entries,
       about every new request was retried, and a release sweep that took
       one lookup slot in four added more. The lookup slot and retries,
       not the links, limited the rate.
     - high
     - The throughput workload keeps at most 96 requests outstanding. An
       overload run is reported on its own. The release sweep uses free
       filter-bank cycles and takes no lookup slot.
     - tput_mixed (prints requests, retries, lookups, replays, redone
       lookups, back-invalidations and every link); tput_overload;
       flt_mixed_1pct runs a release sweep in its window; unit-snoop_filter
       sweep under a lookup every cycle
   * - R25
     - Two faulty nodes flood both RSP lanes with answers to no
       transaction. Each unit's fault queue filled in about eight cycles,
       and a record was then late, dropped, or stalled its input.
     - medium
     - A fault of the same class and node as a waiting record merges into
       it with a repeat count. Counters count every fault, and logging never
       stalls an input. A tracker entry keeps a count per fault class, so
       repeated faults of one entry reach the log with their REPEAT.
     - flt_flood; flt_axi_flood; contain_entry_repeat; unit-err_regs flood
       of all eight fault ports; unit-tracker_fault

Tracker life with the pinned-way limit
--------------------------------------

The specification was changed so that a request with AllowRetry 1 whose
lookup would pin an eleventh way of its set gets RetryAck, a protocol credit
grant counts until its request releases its line, an entry's life is
measured from its own REQ flit, and the wait from a RetryAck to its
PCrdGrant has no bound. We worked the cases below through the text of the
interface and microarchitecture specifications (Pinned ways, Credits,
Timeouts and tracker life, and the rules they refer to). No RTL was read
and nothing was simulated. Rows R26 to R34 are the cases in which the
3,712-cycle bound, or the duty never to hang, does not follow from the
stated rules. The fixes are suggestions and are not yet made. The figures
use the register maxima and the symbols of the derivation (S = 96, W = 64,
M = 64, O = 32, H\ :sub:`max` = 384, 384 cycles spare).

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R26
     - Ten ways of set s are pinned by requests with AllowRetry 1, and lines
       Y and Z sit unpinned in the other two. A ReadShared to Y is retried
       at its lookup, and a request to Z from a quarantined node gets Comp
       NDERR at its own. Each is then a chain head that has finished its
       lookup, so by the definition under Pinned ways both ways are pinned
       until those entries release. A credited ReadShared to an absent line
       of s that looks up in that window finds all twelve ways pinned, and
       the text gives no outcome for it. The microarchitecture says a
       retried entry holds no way, so the two documents disagree.
     - low
     - Define a pin as taken by a lookup that leaves its line in the
       filter or holds a stash way, and say that an entry that ends at L4
       with RetryAck or Comp NDERR holds none. Say "at most two credited
       requests that have not released their line", because a released
       credited entry can stay in the tracker as posted.

       Done in the text only. The RTL already followed the rule: an entry
       that ends at L4 with RetryAck or Comp NDERR clears its recorded way
       (``mhn_tracker_chain``), and only a head with a recorded way pins it
       (``mhn_tracker_front``). Pinned ways now defines a pin by the lookup
       that makes it and counts credited requests that have not released
       their line.
     - the RTL was read; no new test, because nothing changed in it
   * - R27
     - Only credited entries are counted as waiting for an entry for a
       back-invalidation, but no rule keeps a request with AllowRetry 1
       from that wait. With only the four kept entries free, five chain
       heads (WriteUniqueFull) post and stay in the tracker until their B.
       Their successors, ReadShareds with AllowRetry 1, miss in full sets.
       Four take the kept entries for their victims and the fifth waits.
       The 256-cycle bound of a wait also assumes the waiter gets the next
       entry that frees, and no order is given among redone lookups, a
       credited request at the ingress and new back-invalidations. When each
       of the six activations of E's chain waits once (the line is absent
       after each back-invalidation ahead), the total is 3,712 - 512 + 6 x
       256 = 4,736 cycles. A credited E has two waits of its own (ingress
       and victim), and the other credited entry ahead has two more, which E
       carries because the ingress holds its register while it waits:
       3,712 - 512 + 4 x 256 = 4,224 cycles.
     - high
     - A grant also reserves an entry for its request's back-invalidation,
       and no other back-invalidation takes an entry reserved for a grant.
       A lookup with AllowRetry 1 that finds no free entry for its victim's
       back-invalidation is retried at L4 by the pinned-way path. No
       request then waits for an entry, and the row of credited waits
       leaves the total (3,200 cycles).

       Made. The RTL had the waits as stated: a lookup without a free entry
       was redone (``pe_redo``), and a credited request waited at the
       ingress while four or fewer entries were free. A grant now reserves
       the entry of its request's back-invalidation until that lookup is
       done, no other back-invalidation or sweep line takes a reserved
       entry, a credited request is accepted whenever two entries are free,
       and a lookup with AllowRetry 1 that finds no entry for its victim is
       retried (``mhn_tracker_reserve``). The row of credited waits has left
       the derivation. The reserve of R33 (one entry for the next grant) and
       this one are now a single reserve: two entries for each grant, two
       for the next grant while a slot is owed, and one for each credited
       request before its lookup. Requests with AllowRetry 1, their
       back-invalidations and sweep lines stay outside it, and the entries
       owed to grants are asserted free in every cycle
       (``a_reserve_kept``).
     - bi_entry_retry; ``a_reserve_kept`` and ``a_retry_at_limit`` in
       every test
   * - R28
     - An atomic waits after L4 for one of eight operand slots, and that
       wait is in no H. A slot is held from before the DBIDResp until the
       operation ends, up to max(W, S, D) + M + O + 137 = 361 cycles. When
       24 atomics to distinct lines arrive together, the last eight wait two
       slot lives (722 cycles), and such an atomic as E ends at about 4,411
       cycles (3,712 - 384 + 722 + 361). The order in which waiting atomics
       get slots is not stated, so the wait has no bound at all. The atomic
       row of the flow table (224 cycles) also leaves out the 137-cycle
       tail, though 361 is still below H\ :sub:`max`.
     - high
     - Keep two operand slots for credited atomics. An atomic with
       AllowRetry 1 that finds no other slot free at L4 is retried by the
       pinned-way path, before any snoop is sent. Give the atomic row as
       361 cycles.

       Made. In the RTL the slot pick was round robin over the waiting
       entries, so the order was fixed, but the wait was as stated. An
       atomic now claims a slot at L4, one with AllowRetry 1 is retried at
       six claims, and credited ones take the other two, so a waiting
       atomic always finds a slot (Q = 8 cycles in the derivation). The
       atomic row carries the 137-cycle tail.
     - atomic_slot_retry
   * - R29
     - The worst case assumes that a DBIDResp held by write data pacing
       leaves within O. Node N sends every write's data 60 cycles after its
       DBIDResp, inside WDATA_TIMEOUT, and is never blamed. With 40 of N's
       WriteNoSnpFulls to distinct lines in the tracker, the 8-beat budget
       lets four writes owe beats at a time, so DBIDResps leave four per 61
       cycles. A WriteUniqueFull G from another node that reaches L4 behind
       them waits about 610 cycles for its DBIDResp even if held ones leave
       oldest first, which the text does not say. G's H is then about 738
       cycles. G as E ends at about 4,066 cycles, and one more such write
       among the entries ahead of E takes the total to about 4,420.
     - high
     - Send held DBIDResps oldest first, and retry a write or atomic with
       AllowRetry 1 at L4 when four DBIDResps are already held. A hold then
       lasts at most two rounds of W + 2 (about 132 cycles), which goes into
       the write, copy-back, atomic and stash rows. The atomic row becomes
       about 429 cycles, and H\ :sub:`max` with it.

       Made. The RTL held DBIDResps in the round-robin response pick, so a
       newer one with room could pass an older one. Responses that open a
       write data wait now leave through an order queue in the pacing
       unit, and a write, copy-back or atomic with AllowRetry 1 is retried
       at L4 while four wait (an atomic between its slot claim and its slot
       counts as one). The hold R = 2 x (W + 2) = 132 is a term of the
       write, copy-back, atomic and stash rows, and the atomic row is 437
       cycles with the slot wait.
     - pace_hold_order
   * - R30
     - A release sweep makes lookups wait: a lookup of the set being swept
       for up to 78 cycles, and every lookup of the slice while a swept line
       that has waited 31 cycles waits for two free tracker entries, which
       free only as earlier poisoned writes get their B. Neither wait is in
       O, and the text now says that the only wait at a lookup is for a
       back-invalidation entry. With the tracker full and the released node
       owning lines in the sets swept during E's life, each of the six
       activations of E's chain can be held about 97 cycles (a B within 2M,
       less the 31), and 6 x 97 = 582 is more than the 384 cycles spare.
     - medium
     - Keep two entries for the sweep's poisoned writes, so that a swept
       line is handed over within 34 cycles. Add the sweep to the worst
       case: 34 cycles for each of the six activations and 78 for each pass
       of the sweep over the line's set, at most two in one life (360
       cycles).

       Made in part, with a different fix. Reading the RTL showed worse
       than the row: ``mhn_sf_handoff`` held every lookup once a swept
       line had waited 31 cycles, also when it waited for entries. With the
       tracker holding only entries that wait for their lookups and
       credited entries, the entries could never free, and the slice
       would hang (found by reading, not shown by a run).
       The hand-off now counts and holds only while two entries outside the
       credited reserve are free (``trk_pz_room``), so a held lookup waits
       at most for L4 to drain, and a line short of entries holds nothing.
       While a line waits, back-invalidations of requests with AllowRetry 1
       leave its entries free. The derivation now has the sweep as terms:
       78 cycles once for the chain's set and K = 36 for each of the six
       lookups, 3,812 cycles in all. It still assumes that the released
       node owns no line in the chain's set or the set before it, since the
       hand-off of such a line waits for entries, a wait that is not derived
       (see the known issues). No entries are kept for the sweep. R35
       has since removed the assumption.
     - sweep_entry_room (a sweep of 40 owned lines while slow reads fill
       the tracker and retried reads come back credited) and the other
       sweep tests, with ``a_sweep_room_taken`` in every test; no test
       measures a life in a set whose lines wait for a hand-off
   * - R31
     - Nothing clears a slot's owed count or unused credits when its node is
       quarantined, and nothing keeps the grant pick from choosing a
       quarantined slot. Node Q, owed 200 credits, is quarantined. Each
       grant to Q holds one of the two grant counts and an entry for
       CREDIT_TIMEOUT (up to 1,024 cycles) and logs CREDIT_UNUSED. After its
       release the reset node gets grants for requests it no longer has and
       lets them expire, and each CREDIT_UNUSED adds to NODE_FAULTS, so a
       well-behaved node is quarantined again at QUAR_THRESHOLD. A slot given
       a new NID inherits the old node's credits the same way.
     - medium
     - At quarantine, clear the slot's owed count and unused credits, free
       their reservations and end their grant counts. The grant pick skips
       quarantined slots.

       Done. The RTL already cleared the owed count of a quarantined or
       invalid slot and kept it out of the pick, so only the unused credits
       were open. ``mhn_req_credit`` now ends a waiting credit of such a
       slot in the next cycle with no fault, which frees its reservation and
       its count, and it reads the quarantine view, so a timeout acts at
       once. A grant still on its way ends when its flit reaches the port.
       A slot is given a new NID only while invalid or quarantined, so it
       starts with no credit.
     - quar_credit_clear; ``req_credit_count``
   * - R32
     - A node that never sends its credited request holds one of the two
       grant counts for CREDIT_TIMEOUT with each grant. CREDIT_UNUSED leads
       to quarantine only through QUAR_THRESHOLD, which the fault workload
       sets to 0 (off), and the node's owed count stays, so it gets a grant
       in every round-robin round. Two such nodes hold both counts for up to
       1,024 cycles of every round, and every other retried request waits
       behind them. No entry's life grows, but the wait for a grant does.
     - medium
     - Treat an expired grant like the other timeouts, so the slot is
       quarantined at once and, with R31, its credits are cleared.

       Done. An expired grant sets its slot in ``ing_timed_out``, which
       joins the quarantine view in the next cycle, and the error unit
       counts CREDIT_UNUSED as a timeout, so QUAR_STATUS follows.
     - credit_unused_quar; credit_timer; unit-err_regs
   * - R33
     - A grant needs a free entry beyond the reserves, a new request with
       AllowRetry 1 needs the same entry, and no rule gives the grant
       priority. A few accelerators with many TxnIDs keep the four-slot REQ
       queue full, so every entry that frees can be taken by the flit at its
       head before the grant pick sees it, and no PCrdGrant is ever sent.
       Every retried request then waits forever while newer requests of the
       same sources complete. The pinned-way limit adds retries while the tracker
       still has free entries, so this is no longer confined to a full
       tracker.
     - high
     - While any slot is owed a credit, admit a request with AllowRetry 1
       only when an entry remains free for the next grant. Then state the
       grant bound. With round robin over 32 slots and two counts, each held
       for at most CREDIT_TIMEOUT and one entry life, a slot is granted
       within 16 x (1,024 + 4,096) = 81,920 cycles at the register maxima.

       Done. While any slot is owed a credit the ingress reserves one entry
       more, so the tracker admits a request with AllowRetry 1 only while an
       entry stays free for the next grant. The bound in the interface
       specification (Wait for a grant) also counts the wait for that
       entry, which a back-invalidation can take, and the pick latency:
       32 x (max(O + CREDIT_TIMEOUT, S + O + T) + 4,096 + 2), 164,928 cycles
       at the register maxima, and k times that for a slot owed k credits.
     - credit_queue_full on the 40-cycle and the 200-cycle memory (see
       the known issues); every top-level test checks each
       PCrdGrant against the bound; ``req_credit_count``
   * - R34
     - A slot's owed count saturates at 255, and a RetryAck beyond that owes
       a credit that is never granted. TxnID has 12 bits, so a source can
       have more than 255 requests retried at once, for example an
       accelerator streaming into a set held at the pinned-way limit. The
       request behind the lost credit never gets a PCrdGrant and never
       completes, and the requester cannot tell which one it is.
     - medium
     - Make the owed count wide enough for every TxnID of a slot (13 bits),
       or reject with Comp NDERR and log a fault when the count is full.

       Done with the wider count: 13 bits, saturating at 8,191. A source
       with more requests retried at once still loses the credits beyond
       that with no record (see the known issues).
     - credit_owed_wide

   * - R35
     - Found by reading the RTL after R30, not by a run. A node that owns
       all 12 lines of set s is released while the tracker is full of slow
       reads. The sweep loads the 12 lines, and each waits for two free
       entries outside the credited reserve. An entry that frees can be
       taken first by a grant, which needs only 4 + G free entries and adds
       two owed ones, so the lines wait until entry lives end. With room,
       every line that is taken starts the 31-cycle count again, so the
       last line still waits 12 x 35 = 420 cycles under a lookup stream. A
       ReadShared E to that line waits at its lookup for all of it, and 420
       cycles alone are more than the 284 cycles spare. A grant during the
       sweep can also wait as long as the node has owned lines, because
       every poisoned write may take an entry the grant needs.
     - high
     - Keep, while a sweep runs, an entry for each line of a set beyond the
       owed entries and the next grant, and read a set only when the sweep
       holds no entry and the keep is free. Count the sweep's entries as
       free for everyone else, so grants, requests with AllowRetry 1 and
       their back-invalidations see only the other entries. Count the
       hand-off's 31 cycles per set, so one hold takes all lines.

       Made. ``mhn_tracker_reserve`` counts the sweep's entries and keeps
       ``credit_owed`` + 17 while ``sf_rel_busy`` is set. Requests with
       AllowRetry 1, their back-invalidations and grants
       (``trk_grant_room``) stay above it, and the filter reads a set only
       with ``trk_pz_batch_room``. ``mhn_sf_handoff`` counts from the load
       and holds every lookup until the set's last line is taken. A line is
       then taken within 47 cycles of its load, a lookup of such a
       line waits at most 45 + 47 = 92 cycles, and a hold of every lookup
       lasts at most 16 cycles (K = 60). The life bound is 3,970 cycles
       with no assumption about the released node. A grant sees the sweep's
       entries as free, so the grant bound holds during a sweep. The cost
       is fewer admitted requests during a sweep, a longer sweep (each set
       with owned lines waits for their B responses before the next read),
       and M = 70 as the largest memory bound for the life bound while a
       sweep runs.
     - ``a_sweep_keep``, ``a_sweep_line_room`` and
       ``a_handoff_set_bound`` in every test, with sweep_entry_room and the
       other sweep tests; the tracker unit bench checks
       ``trk_pz_batch_room`` around a poisoned write; no test yet measures
       a life in a set whose lines wait for a hand-off, or a grant during a
       sweep

With the fixes of R27 to R30 the total would be, by our estimate, 5 x 429 +
6 x 128 + 429 + 128 + 360 = 3,830 cycles, inside 4,096. It must be derived
again once the rows are rewritten.

With R27 to R29 made, the interface specification derives the bound again
with every wait as a term (Timeouts and tracker life): 5 x 437 + 6 x 128 +
437 + 128 = 3,518 cycles with no release sweep during the life, and 3,812
with the sweep's holds of R30 (78 + 6 x 36 cycles). With R35 it is 3,970
cycles (92 + 6 x 60 for the sweep), with no assumption about the released
node.

These cases follow from the stated rules:

* Every way pinned. Twelve pins need ten from requests with AllowRetry 1
  and one from each credited request, so no third credited request is
  left to look the set up. Any other lookup that would pin a way is retried
  and releases within O. This holds once pins are defined as in R26.
* Eleven pinned. A request with AllowRetry 1 is retried, and a credited one
  takes the twelfth way. The argument that requests with AllowRetry 1 hold at
  most ten pins is sound, because pins are added one at a time at L4 and
  the count taken in L2 is never too low.
* Pins released while requests wait. No request waits for a way now. A pin
  that frees between L2 and L4 can cause a needless retry, which costs a
  grant but adds nothing to any entry's life.
* Chains at the cap. With grants counting until release, at most four
  entries that passed the cap and one other credited request are ahead of
  a credited entry, and at most three ahead of one with AllowRetry 1, with
  back-invalidations on top as counted.
* Back-invalidations ahead. At most one enters for each lookup ahead that
  puts the line back in the filter, plus one, so six. A retried or redone
  lookup puts nothing back. Their waits for an entry are R27.
* Credited requests in pinned sets. A credited lookup always finds a way.
  Its waits for entries are R27.
* Quarantine of a node that holds pins. Every wait on the node ends at once
  except a forwarding snoop, which ends within S, and a stash to it counts
  as declined, so its pins free within the H already counted. Its credits
  are R31, and the release sweep is R30.
* Atomics after their CompData. The 137-cycle tail keeps an atomic below
  H\ :sub:`max`, so the bound holds. The row and the slot wait are R28.
* Stash way reservation. A stash holds one pin, and the second lookup of a
  pull adds none and is never retried. Since the home may ignore a stash
  hint (the reference's Cache Stashing chapter, section 10.1), a stash at
  the limit could instead complete as if its target were unusable. That
  would save the requester a retry and a wait for a grant. It is a
  suggestion, not a fault.

Wait for a protocol credit
~~~~~~~~~~~~~~~~~~~~~~~~~~

The requirements ask that every tracker retires within 4,096 cycles, and
that whatever arrives the slice never hangs. Measuring each entry from its
own REQ flit meets the first literally, because a retried request holds no
entry while it waits for its grant. It does not meet the second. A wait
with no bound includes a request that never completes, and R33 shows that
the rules allow exactly that.

A user of this block expects every RetryAck to be followed by its
PCrdGrant, and expects the specification to give a worst case for that
wait, so that a requester's own timeout can be set above it. Without a
figure, a requester whose timer fires first will blame the home. The
requirements leave QoS classes with a starvation bound to later work, so a
tight figure per class is not owed yet, but forward progress and a stated
worst case are. We therefore do not accept the sentence as written. With
R31 to R34 fixed the specification can give a grant bound. The fault and
overload tests should then report, beside each entry's life, the time from
a request's first REQ flit to its completion, since that is the time a
requester sees.

Rows R26 and R31 to R34 have since been fixed as each row says. The
interface specification now gives the grant bound and its derivation
(Wait for a grant) in place of the sentence above, and the testbench agents
check every PCrdGrant of every top-level test against it. The bound held
only while no release sweep ran (R30) until R35 kept the sweep's entries
apart from the ones a grant needs. The tests report the longest wait
from a RetryAck to its PCrdGrant, but not yet the time from a request's
first REQ flit to its completion.

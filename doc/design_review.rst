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

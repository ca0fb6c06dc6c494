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
     - ``make synth`` gives a netlist of the whole slice at full size:
       1,477,751 cells, 323,812 um\ :sup:`2` and 65 macros (49
       ``fakeram7_256x256``, 6 ``fakeram7_64x256``, 5 ``fakeram7_128x64``
       and 5 ``fakeregfile_128x64``). The run took 4,668 s with
       ``SYN_SPLIT_JOBS=5`` on a machine shared with other builds (load
       average up to 22), and the join peaked at 13.0 GB. The longest unit
       run was ``mhn_db_row_bits`` (70 minutes, 40 of them in ABC), then
       ``mhn_se_jobs`` and the slice run (33 minutes each) and
       ``mhn_tracker_in`` and ``mhn_tracker_record`` (25 minutes each).
       The netlist is of the RTL with the four timing cuts below, before
       the later changes of this version: the tracker's write data hold
       from flops and its narrowed record reads, the data buffer's bank
       order from registered clears and held requests, the snoop engine's
       answer classes and expiry read a cycle ahead, and the memory read
       table on two-port register files (which moves two
       ``fakeram7_128x64`` to ``fakeregfile_128x64``). The whole slice has
       not been synthesized with those changes. The largest units are
       ``mhn_tracker_record`` (321,146 cells, from 520,319 in the first
       run), ``mhn_db_row_bits`` (200,021), ``mhn_se_jobs`` (198,642) and
       ``mhn_snoop_filter`` (73,018). The first netlist of the whole slice,
       on the RTL before the record's reads a stage ahead, had 1,659,005
       cells and 341,060 um\ :sup:`2` (3,991 s).
   * - timing at 400 MHz
     - Static timing of that netlist at the slow corner before placement
       (``make synth``) gives a worst setup slack of -1,305.7 ps, a total
       negative slack of -20,224,166 ps and 28,630 of 161,232 endpoints
       failing. The first netlist gave -1,591.0 ps with 90,025 of 157,218
       failing, nearly every bad path starting at the snoop timer's
       combinational quarantine view. The cuts of this version removed
       those groups and the next two: the quarantine view is built from
       flops only (a snoop expiry reaches the other units a cycle later),
       the memory interface registers the tracker's write post before its
       collapse, the posted-write check picks its entry and reads its
       record a cycle ahead, and the snoop timer keeps its head's age in a
       flop. Every one of the worst 20,000 endpoints now starts at the
       tracker's entry valid bits and runs through the memory write
       arbiter of ``mhn_tracker_out``, the buffer line mark
       (``trk_pu_lines``) into the data buffer's fill merge and bank order,
       the DAT input's show decision (``db_din_valid``) and the tracker's
       write data take, back into the row bits (-1,305.7 ps), the banks
       (-847.4 ps), the tracker's reply (-623.3 ps), the hold store
       (-608.0 ps), the fault counts (-603.6 ps), the ALU (-560.4 ps), the
       write waits (-526.5 ps) and the snoop engine's fault queues and job
       table (-494.9 ps to -475.2 ps). The data buffer change of this
       version takes the line mark and the line clear off the front of the
       bank order, which cuts the first part of that path (see unit timing
       misses). The show decision into the tracker's take and back into
       the row bits stays in one cycle. It was not timed on its own and
       is expected to miss by a few hundred picoseconds. These are the
       results of two whole-slice runs with fixes between them, and the
       remaining misses are listed here rather than fixed.
   * - unit timing misses
     - Before this version's tracker input changes, ``make synth-unit
       UNIT=mhn_tracker_in`` missed by 172.4 ps (``db_din_head`` to
       ``trk_din_hold``) and by 41.5 ps (``ack_rin_flit`` to
       ``late_ack_convert``), and ``make synth-unit UNIT=mhn_tracker_in
       UNIT_ABC=quick`` missed by 136.3 ps on the hold and met
       ``late_ack_convert`` with 3.2 ps. The hold was the write data
       deadline adder, its fanout to 128 timer compares and the OR of 128
       entries. The write data expiry is now compared a cycle ahead, so the
       hold is a select and an OR of flops, and the late CompAck and its
       conversion are selected as per-entry bits. With the CompAck deadline
       still formed as timeout plus lane wait for every entry, ``make
       synth-unit UNIT=mhn_tracker_in UNIT_ABC=quick`` missed by 239.2 ps
       (``ack_rin_wait`` to ``late_ack_convert``), by 121.2 ps on
       ``trk_din_hold`` and by up to 174.4 ps on the 128 ``timer_expired``
       outputs, all through the lane wait's adder and its fanout to 128
       compares (132 failing end points, 50,885 cells). With each entry
       forming its timer less its timeout before the lane wait is known,
       ``make synth-unit UNIT=mhn_tracker_in UNIT_ABC=quick`` missed by
       178.5 ps (``er_to_compack`` to ``late_ack_convert``), by 16.9 ps
       on ``trk_din_hold`` and by up to 41.8 ps on 11 ``timer_expired``
       outputs, all from the timeout registers through the per-entry
       subtract (13 failing end points, 55,843 cells), and the CompAck
       take met with 41.5 ps. Each entry now registers that difference for
       the next cycle, as the write data flags are formed (see the CompAck
       timeout item below), so only the compare of its low bits with the
       lane wait follows the flops. ``make synth-unit UNIT=mhn_tracker_in
       UNIT_ABC=quick`` then meets, with 52.1 ps on ``late_ack_convert``
       (from ``ack_rin_wait``), 152.4 ps on ``trk_din_hold`` and at least
       205.5 ps on every ``timer_expired`` output (no failing end point,
       63,159 cells). With the full script, ``make synth-unit
       UNIT=mhn_tracker_in`` meets with 7.6 ps on ``late_ack_convert``
       (from ``ack_rin_wait``) and 104.3 ps on ``trk_din_hold`` (no
       failing end point, 66,714 cells).
       With the CompAck phase flag the quick script met with 39.0 ps on
       the same ``late_ack_convert`` path and 233.6 ps on the CompAck take
       (63,400 cells). With the phase judged at the CompAck's port cycle
       in ``mhn_tracker_phase`` it first missed by 7.0 ps, from
       ``pull_reg`` through the entry's quarantined-wait end into
       ``late_ack_convert``. That term is now selected on its own, and
       ``make synth-unit UNIT=mhn_tracker_in UNIT_ABC=quick`` meets with
       78.6 ps on ``late_ack_convert`` (from ``ack_rin_wait``), 125.5 ps on
       ``trk_din_hold`` and 321.9 ps on the CompAck take (64,094 cells).
       With the write data input's check of the quarantine view it meets
       with 14.3 ps on the same ``late_ack_convert`` path, 126.6 ps on
       ``write_data_write`` and 130.6 ps on ``trk_din_hold`` (64,702
       cells). The new source compare is not on the ``late_ack_convert``
       path, and why that slack fell has not been traced.
       ``make synth-unit UNIT=mhn_tracker_phase UNIT_ABC=quick`` meets with
       270.0 ps (``er_node_nid`` to ``forward_answer_fwded``) and 317.4 ps
       on ``compack_in_phase`` (8,750 cells), and ``make synth-unit
       UNIT=mhn_tracker_wait UNIT_ABC=quick`` with 521.8 ps (33,972 cells).
       The take now crosses two units (the lane's wait and TxnID into
       ``mhn_tracker_phase``, its ``compack_in_phase`` into
       ``mhn_tracker_in`` and on to ``trk_din_hold``), and that chain has
       not been timed as one path. The full script was not run.
       ``make synth-unit UNIT=mhn_tracker_fault UNIT_ABC=quick`` misses by
       48.6 ps (``valid_reg`` to ``fault_index``, the fault pick's encoded
       grant, 31,284 cells). The RTL before the unit's UNEXP_RSP flag missed
       by 111.9 ps on the same path (30,747 cells), so the miss is older
       and was not fixed.
       Earlier trials, before the hold came from flops, are kept for
       reference. Forming each entry's expiry as the sign of one sum of
       timer, timeout and age gave -166.9 ps (full script) and -102.3 ps
       (quick) for about 10,000 more cells. Reading every CompAck field
       through AND-OR selects of the decoded TxnID brought the late CompAck
       path to +29.8 ps but took the hold to -253.4 ps.
       ``make synth-unit UNIT=mhn_snoop_engine UNIT_ABC=quick``, which
       includes the job table, missed by 258.9 ps (``db_din_flit`` to
       ``se_din_write``, the only failing end point) on the RTL before the
       answer classes. Read from the RTL, the path ran from the flit's
       TxnID through the job table's 128-to-1 reads of the answer record
       and the target row, the stash and owner compares with the source
       slot, the opcode select, the class decode and the answer sets of
       ``mhn_se_check`` into ``se_din_write``. The job now keeps one-hot
       answer classes decoded at issue, and ``mhn_se_check`` judges the
       flit's kind, Resp and FwdState against the candidate classes while
       the record is read, so only the slot compares, a class pick and the
       take conditions follow the read. The snoop timer's expiry decision
       (head compare, job read at the head's index, sequence subtract)
       reached the job table at -798.2 ps and the fault queues at -796.0 ps
       and -819.7 ps in the first whole-slice netlist. It now starts from
       flops, because the head's job is read a cycle ahead. In the
       whole-slice netlist (``make synth``) of the RTL before these two
       changes (with the quarantine view from flops and the timer head's
       age in a flop), the
       worst snoop engine endpoints start at the tracker's chain and enter
       the engine with the data buffer's DAT show decision: -494.9 ps into
       the fault queue, -477.8 ps into the job table and -475.2 ps into the
       second fault queue. That report gives each endpoint only its worst
       path, so how much of the timer's own expiry paths still failed there
       is not known. On this version ``make synth-unit
       UNIT=mhn_snoop_engine UNIT_ABC=quick`` misses by 223.3 ps
       (``db_din_flit[19]``, a SrcID bit, to ``se_din_write``, the only
       failing end point, 211,637 cells). The worst path is now the DAT
       source lookup: the NID compares and the first-match pick give the
       encoded slot at about 1,450 ps, and the compares of that slot with
       the job's owner and stash slot and the per-target bit selects follow.
       The job table's record read was no longer on it, and ``se_din_take``
       met with 21.6 ps. Those compares and selects now take the one-hot
       source, as the quarantine checks do, and the record's owner and
       stash slots are decoded while the lookup runs. ``make synth-unit
       UNIT=mhn_snoop_engine UNIT_ABC=quick`` then still misses by 69.6 ps
       (``db_din_flit[22]``, a TxnID bit, to ``se_din_write``, the only
       failing end point, 215,149 cells). The path now starts with the
       buffer tree that fans the TxnID out to the job table's reads (about
       560 ps), then reads the first beat's header and compares it with the
       second beat. A trial that compared every entry's first beat with the
       shown beat ahead of the select took that compare off the path, but
       the path then went through the fanout of the first beat's accept
       and missed by 108.4 ps (214,525 cells), so it was not kept. On the
       version before the DAT hold was kept for snoop answers only, the
       same target missed by 274.1 ps (``db_din_flit[22]`` to
       ``se_din_write``, 212,370 cells), and on this version it misses by
       211.4 ps (``db_din_flit[11]``, a SrcID bit, to ``se_din_write``, the
       only failing end point, 215,067 cells), with ``se_din_hold`` met by
       425.2 ps (430.9 ps before). The hold's opcode term is not on the
       worst path, which ends in about 200 ps of buffers under a net that
       drives 231 per-row gates, so the quick map of this path moves by
       some tens of picoseconds with small netlist changes. The 69.6 ps
       figure predates the forwarding-expiry register and the completion
       hold, and the step to 274.1 ps has not been traced. Yosys also warns of
       conflicting drivers on the loop integers ``idx1`` and ``idx2`` of
       ``mhn_se_jobs``, which several always blocks share. The full script
       was not run on the snoop engine. In the netlist of the
       223.3 ps figure every path
       from the snoop timer meets with at least 900.8 ps (into the head's
       prefetched job bits) and every path from those bits with at least
       1,212.1 ps, timed with OpenSTA on the unit's netlist under the
       constraints of ``syn/unit/sta.tcl``. The new read at the next head's
       index hangs on the timer's pop decision, as the timer record RAM's
       address does. ``make synth-unit UNIT=mhn_se_jobs UNIT_ABC=quick``
       was not run on this version.
       Before these changes ``make synth-unit UNIT=mhn_se_jobs
       UNIT_ABC=quick`` met with 54.0 ps, and the send slot path that missed
       by 156.1 ps in ``make synth-split-unit UNIT=mhn_se_jobs`` before the
       one-hot send pick was no longer among its ten worst. The job table
       was not timed with the full script.
       In the previous version ``make synth-unit UNIT=mhn_data_buffer
       UNIT_BLACKBOXES=mhn_db_row_bits`` missed by 426.7 ps
       (``trk_clear_trk`` to ``db_brd_ready``), through the line clear's
       kill of the release and the fill stage in front of the bank order.
       With the line clear, the line mark and the held requests' rows taken
       off the front of the bank order, ``make synth-unit
       UNIT=mhn_data_buffer UNIT_BLACKBOXES=mhn_db_row_bits`` meets 2.5 ns
       with 99.2 ps to spare (67,066 cells, no failing end point). Its
       worst paths run from the fill path's parked and waiting bits to
       ``db_at_bwr_ready``, ``db_at_brd_ready`` (100.5 ps) and
       ``db_brd_ready`` (137.4 ps). With ``UNIT_ABC=quick`` the same RTL
       met with 78.5 ps (65,624 cells). On this version ``make synth-unit
       UNIT=mhn_data_buffer UNIT_BLACKBOXES=mhn_db_row_bits UNIT_ABC=quick``
       meets with 20.9 ps (69,026 cells, ``mi_brd_line`` to
       ``db_at_bwr_ready``) once the staged fill's parked bit is
       registered. RTL that differed from it in a few ports or gates gave
       -51.6 to +6.2 ps on the same readies, so their margin is not much
       larger than the spread of the quick mapping. The full script was
       not run again.
       ``make synth-unit UNIT=mhn_tracker_out UNIT_ABC=quick`` misses by
       581.8 ps with 254 failing end points, all of them output ports
       (39,069 cells). The worst path runs from ``valid_reg`` through the
       data send pick to ``trk_ds_line``. Each output pick forms its
       requests from the entry state in the same cycle, its 128-entry grant
       is ready at about 1,870 ps, after the 1,750 ps at which the unit's
       outputs are required, and the 128-to-1 selects of the entry fields
       follow it. Every path into a flop of the unit meets, with at least
       169.6 ps. Timed again on that netlist with the inputs that come from
       flops of the other tracker units arriving at the clock edge (an
       OpenSTA query, not a make target), 22 end points still fail, by up
       to 516.3 ps (``response_paced`` to ``response_retry``), and the data
       send, memory write and snoop outputs meet. A cut would register each
       pick's grant, as the check pick does, and select the entry fields
       from that grant in the next cycle. The paths
       across units are timed only in the whole-slice netlist (see timing
       at 400 MHz).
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
     - The chain proof takes the tracker CAM and the front end's acceptance,
       allocation, L1 chain check, victim placement, replay pick and lookup
       pipeline with the chain, but the entry record is stood in for by two
       line addresses kept in the wrapper, and the filter's answer, the
       entry work and the engines are free. So the time a lookup takes is
       not proved, and the release bound starts once a head's lookup is
       done. Only 4 of 32 entries take allocations, so a back entry in the
       upper entries (where the front end puts it) and the successor decode
       rows above the first are not exercised. The read ID proof of
       ``mhn_mi_read`` runs at 16 trackers and 2 IDs, where reads reach the
       read table, and at the full 128 trackers and 64 IDs the concurrent
       checker alone applies. Its induction step takes about 20 s with
       bitwuzla and had not finished after a minute with yices. The data
       buffer proof covers the fill path and the beat hold of
       ``mhn_db_fill`` and ``mhn_db_hold`` at 16 lines. The banks, the row
       valid and poison bits, the copy unit, the DAT input queue and the DAT
       output are not proved, and the stored data is left free. The credit
       proof has two node-table slots.
   * - proof times under load
     - On a machine with a load average above 30, one ``make formal`` run
       hit the 240 s limit on seven of twelve proofs and covers, the three
       older proofs among them, and the next run passed all twelve with
       ``mi_read_ids`` at 170.4 s. With the proofs of this version, one
       ``make formal`` run at a load average of 18.4 passed all sixteen in
       137 s, the longest being ``tracker_chain_order`` at 113.0 s (it
       takes the front end with the chain) and ``sf_owner_single`` at
       59.0 s. The margin to the limit is small on a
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
   * - tracker life
     - The specification derives 3,518 cycles for every entry, credited
       ones included, and 3,970 with the holds of a release sweep, from the
       waits of Timeouts and tracker life. Requests with AllowRetry 1 are
       retried instead of waiting for a victim's entry, an operand slot or
       a held DBIDResp (design review rows R27 to R29), and credited ones
       have them reserved. While a sweep runs the tracker keeps an entry for
       every line of a set, so a line waits for its hand-off at most 47
       cycles after its load and a hold of every lookup ends within
       16 cycles (R30, R35). The figures that follow are from the RTL
       before R35.
       ``pinned_set_life`` (longest life 419 cycles, 81 RetryAcks),
       ``life_pinned_chain`` (654), ``atomic_slot_retry`` (18 of 24
       atomics retried, DBIDResp within 11 cycles), ``pace_hold_order`` (33
       of 41 writes retried, DBIDResp within 115 cycles), ``tput_overload``
       (561), ``chain_credit``, ``atomic_hold_bound``, ``atomics``,
       ``contain_write_burst``, ``retry_credit`` and the sweep tests passed
       on the version that brought the retries. On its merged RTL the
       whole top-level list gave 145 passed and 3 failed (``bi_entry_retry``,
       ``credit_queue_full`` seed 2 and ``quar_expiry_view``), and ``make
       unit-tracker`` and ``make formal`` (17 proofs and covers) passed. On
       this version all three pass, and the whole list gives 150 passed
       and 0 failed (``bash .ci/run``). On the branch before the
       merge ``cover_operand_slots`` failed
       because it expected nine atomics with AllowRetry 1 to take slots
       without a retry. It now expects the three beyond six claims to be
       retried, and it and ``life_wdata_pacing`` with its new check passed
       when run again after that change. ``life_owner_chain`` failed
       because the reference model stopped counting an atomic's operand
       slot claim once the atomic retired at the ports, while the slice
       holds the claim until the operation ends, up to 137 cycles after the
       last CompData. With the model counting such claims it passed, as did
       ``atomic_slot_retry``, ``atomic_hold_bound``, ``atomics``,
       ``cover_operand_slots``, ``pace_hold_order``, ``life_wdata_pacing``,
       ``rand_coh`` (seeds 1 and 2), ``rand_conflict`` (seeds 1 to 3) and
       ``smoke``, with ``a_claims_held`` checking the claim count against
       the atomics that hold a claim. ``make unit-tracker`` passes (471 checks): test 26 now
       offers the operand slot at once, since the slice never lets an
       atomic wait for one, and tests 13c to 13e and 22 send their write
       data once the DBIDResp is out, which the order queue delays by a
       cycle. ``make unit-snoop_filter``, ``make lint``, ``make elab`` and
       the chain, filter owner and credit proofs with their covers (``make
       formal``, six runs) pass. ``pinned_set_life`` was not run on the RTL
       before the pinned-way limit, so it is not shown to fail there.
   * - ``life_wdata_pacing``
     - Six nodes keep the tracker full of WriteUniqueFulls whose last beat
       comes one cycle before WDATA_TIMEOUT. Before held DBIDResps left
       oldest first, in the 40,000-cycle round at WDATA_TIMEOUT 64 a write
       waited 3,017 cycles for its DBIDResp, 1,458 writes got theirs after
       a later write, and the longest life was 3,130 cycles. On this
       version, with 608 of 2,516 late writes retried, the longest wait
       from REQ to DBIDResp was 122 cycles (118 for the prompt node), no
       write got its DBIDResp after a later one, and the longest life was
       237 cycles. At WDATA_TIMEOUT 16 the longest wait was 60 cycles and
       the longest life 545. The test now checks every wait against the
       hold bound 2 x (W + 2) plus 48 cycles of pipeline and O.
   * - CI wall time
     - The requirement aims at half an hour, and this version misses it.
       Its run of ``bash .ci/run`` took 2,251 s on an eight-core machine
       with 23 GB (lint 68 s, elab 160 s, sim-build 289 s and test-unit
       499 s side by side, test-top 714 s with formal 71 s beside it,
       coverage 3 s, mutants 1,245 s). Two top-level simulations ran on
       the same machine in its first minutes. The mutant step, whose control runs
       every test of the table before the mutants, is the largest part.
       The steps run side by side as far as the cores allow, so a machine
       with fewer cores takes longer, which has not been measured.
   * - credit_queue_full
     - The life derivation gives its 3,712 cycles for a memory service
       bound M of 64 cycles and adds at most 24 cycles for every cycle of M
       above that, so the 4,096-cycle life holds up to M = 80 and no bound
       is given beyond. M takes in the waits for one of the 64 read IDs and
       for the R channel. The test therefore runs its stream on the 40-cycle
       bench memory, and ``+MEMLAT=200`` gives the earlier form, which the
       top-level list runs as seed 2. Seed 1 on the 40-cycle memory passes
       (90,487 requests, 1,798 PCrdGrants, the longest 59,194 cycles after
       its RetryAck against a bound of 148,544, top-level run through
       ``dv/tests/run_tests.sh``). Seed 2 on
       the 200-cycle memory now passes as well (56,929 requests, 1,276
       PCrdGrants, the longest wait 88,374 cycles, the longest life 773
       cycles). It used to fail because the test drained for a fixed 40,000
       cycles, and 29 ReadNoSnps were still open at the end.
       None of them was held by the slice. Two were credited resends, and
       the other 27 had been sent in the last 10,000 cycles of the stream
       and waited at their nodes for a PCrdGrant. A node checks every
       request that is not waiting for a credit against the 4,096-cycle
       life, and it reported none, and ``a_tracker_life`` held.
       The slice grants at most two credits at a time, and each counts
       until its credited request releases its line (see Credits in the
       specification), so in a drained slice grants come no faster than two
       per life of a credited read, and n waiting requests may take up to n
       grant turns (see Wait for a grant). The test now waits for the
       credit waits before the rest of the drain, for up to one grant turn
       per waiting request, and fails when no PCrdGrant comes for one grant
       turn (4,642 cycles at CREDIT_TIMEOUT 512) while a request waits.
       Seed 2 ends its stream with 391 requests waiting (52 of one node)
       and grants them all in 42,900 cycles, with at most 388 cycles
       between grants. Seed 1 grants its 391 in 11,488 cycles, with at
       most 118 between grants (top-level runs through
       ``dv/tests/run_tests.sh``).
       In the last run of the earlier form (``make test`` on the version
       before this one, seed 1) ReadNoSnp entries passed 4,096 cycles from
       cycle 10,060 until the run stopped at its error limit at cycle
       82,047, and the reference model reported the same entries. Their REQ
       flits came about 6,540 cycles apart (5,956, 12,584, 19,104 and so
       on) and about 2,056 requests apart in the model's count (requests
       2,182, 4,246, 6,294, 8,358), and from the fifth period on two
       requests sent two cycles apart were caught each time. The first of a
       pair lived 4,271 to 5,247 cycles and the second about 600 cycles
       longer, and both grew by about 200 cycles a period. The stream moved
       0.314 reads a cycle, which is 64 read IDs every 204 cycles, so the
       2,048 lines were read once a period, and the period alone cannot
       tell reuse of the lines from a count of about 2,048 requests. The
       model counted 442 retried requests among 26,095. Whether such an
       entry waits for a read ID, for its read to be issued, for R beats
       past their latency or behind another entry of its line is not known.
       The test now prints, for every entry that reaches 4,097 cycles, the
       AXI reads of its line, the memory's view of them and the other
       requests open to the line, and ``+POOL_LINES`` changes the number of
       lines, which tells the two readings of the period apart.
   * - ``rand_faults_quar_owner``
     - The test runs the traffic and faults of ``rand_faults`` and
       quarantines caching slot 3 four times in mid-traffic, by one fault at
       QUAR_THRESHOLD 1, while it owns lines. The log service of
       ``flt_mixed_1pct`` resets the node and releases it. Slot 3 injects no
       malformed message of its own. Both seeds fail with reference-model
       errors. In both, a flit of slot 3 or a lookup meets the quarantine
       within the log window of the fault that causes it, where the slice
       may act on either side of the landing, and the model allows only one.
       At seed 1 (cycle 22133) a ReadOnceCleanInvalid of I/O node 100 has
       sent SnpCleanInvalid to slot 3, the owner. Slot 3's SnpResp is valid
       at the port one cycle before the quarantine takes effect, and the
       slice logs it as QUARANTINED, counts the snoop as lost and posts the
       line poisoned with OWNER_LOST (Quarantine). The model takes the
       answer and owes no poisoned line. At seed 2 (cycle 34211) a
       StashOnceSepUnique that arrived before slot 3's quarantine sends its
       stash snoop to slot 3. Its Comp and the snoop leave three and four
       cycles after the fault, so its lookup may have come before the
       landing, when slot 3 was a usable target. The model plans it as a
       request with no usable target. Both are gaps of the model, not yet
       mended.

       The earlier stops at seed 1 (cycle 22068) and seed 2 (cycle 12343)
       were gaps of the model as well, and are mended. At seed 1
       the threshold quarantine took effect five cycles after its fault. Of
       slot 3's two WriteNoSnpFull beats, the slice took the first and
       refused the second (QUARANTINED), ended the wait as a write data
       timeout with NDERR and wrote nothing, as the Quarantine section
       gives. At seed 2 the AtomicStore's lookup found slot 3 as a
       quarantined owner, posted the line with every chunk poisoned
       (OWNER_LOST) and answered Comp DERR, since its target chunk was
       poisoned (Poison).
   * - ``flt_mixed_1pct`` seed 101
     - The check that at least 1% of the window's flits are malformed
       fails at seed 101 with 0.95% (782 malformed messages of 82,716
       flits). Seeds 1, 2 and 102 give 1.20%, 1.58% and 1.12%. At seed
       101 three release sweeps end inside the window, against one or two
       at the other seeds, and a faulty model waiting for its release sends
       nothing malformed. The 7% chance per message of the Fault workload
       section therefore leaves no margin over the 1% the test demands.
       The slice and the reference model are not at fault here. A higher
       chance, or a window count that leaves out the quarantined models,
       needs a change of the specification's workload, which has not been
       made.
   * - ``flt_mixed_1pct`` seed 102
     - A SnpCleanInvalid of a back-invalidation (TxnID 0x7A) is valid at
       ``m_snp`` for slot 12 (NID 0x34) in cycle 40615. An earlier
       SnpCleanInvalid to slot 12, valid in cycle 40516, went unanswered.
       At SNP_TIMEOUT 96 it was due in cycle 40613, where an answer at the
       RSP input head held it back, so its expiry cycle E was 40614, and
       slot 12 was in the snoop engine's quarantine view in cycle 40615
       (read from the engine's timer signals in a build with a print
       added). The engine picks a target from those that were not
       quarantined in the cycle before the pick, drops it in the build
       stage when it was quarantined in the pick cycle, and shows the flit
       two cycles after the pick. The snoop picked in cycle E - 1 therefore
       went out in E + 1, after the quarantine took effect, and a pick in
       E would go out in E + 2. The reference model takes the quarantine
       as landed in cycle 40613, finds no holder of the line left for a
       back-invalidation and reports the snoop as UNCLASSIFIED. The
       Quarantine section says that a quarantined node is never snooped and
       that a snoop left by an earlier lookup is dropped unsent, but gives
       no cycle after which the SNP output must stop. Read literally, the
       slice is wrong. The specification must give that cycle before the
       slice or the model is changed.
   * - ``quar_write_data_sweep``
     - The test places R's two write beats on exact port cycles around
       R's quarantine for nine write kinds. The quarantine comes from R's
       own snoop timeout at SNP_TIMEOUT 24, a fault at QUAR_THRESHOLD 1, a
       write data timeout of an earlier write or a CompAck timeout. A round
       passes when the write completes with every beat taken, or is
       cancelled with a beat logged as QUARANTINED, as the Timeouts rules
       give for its beat cycles. The test's own checks pass in every round
       at all four seeds. Seeds 1 and 4 fail on reference-model errors in
       the threshold rounds of WriteBackFull and WriteUniqueFull. The model
       does not hold a copy-back whose beats come in the landing window of
       its requester's threshold quarantine (see the weakness below), so it
       reports the slice's refused outcome, a poisoned post with
       OWNER_LOST, as unowed, and an AXI read for it as one no request
       needs. Seeds 2 and 3 pass.
   * - ``quar_take_threshold``
     - The flits of ``quar_take_atomic`` and ``quar_take_snoop`` are placed
       around a threshold fault of their node at QUAR_THRESHOLD 1, whose
       landing the ports do not show, so each verdict is taken from the log.
       The test's own checks pass in every round. The operand from six
       cycles after the fault on, and the owner's SnpRespData from four
       cycles after a fault on the acknowledgement lane, are logged
       QUARANTINED with the refusal outcome (NDERR and nothing written, or
       the line written poisoned with OWNER_LOST). The reference model
       rejects those outcomes, because in the landing window it takes a DAT
       beat as received and allows only the QUARANTINED record in place of
       the beat's own faults. This is the model gap named for
       ``rand_faults_quar_owner`` and is not mended.
   * - message model
     - The message model is checked exhaustively at three requesters and
       one line, family by family. At two lines no family finishes within
       five minutes. Family 8 (WriteUniqueFull) fits only with one written
       value. Livelock is not checked.
   * - layout of the slice
     - The slice is not laid out whole. Its netlist from ``make synth`` has
       over 1.4 million cells and 65 RAM macros, far past what a layout
       on this machine can take, so ``make pnr`` lays out units without
       RAM macros one at a time. The four units of ``PNR_UNITS`` have been
       laid out with the committed SDC, and each has every net routed, no
       router DRC violation and no negative slack (``make pnr-report``).
       ``mhn_atomic_alu`` is left out for machine time, and the units with
       RAM macros, the tracker and ``mhn_err_regs`` are too large. The
       tracker, the data buffer, the memory interface and the error unit
       have changed since their last synthesis, and none of them is laid
       out.

       .. list-table::
          :header-rows: 1

          * - unit
            - nets routed
            - DRC
            - setup WC, BC
            - hold WC, BC
            - cells
            - area
          * - ``mhn_ack_lane``
            - 4,210 of 4,210
            - 0
            - +883.7, +956.3 ps
            - +33.4, +8.9 ps
            - 4,069
            - 540.0 um\ :sup:`2`
          * - ``mhn_stash_unit``
            - 2,648 of 2,648
            - 0
            - +300.7, +673.2 ps
            - +0.1, +0.1 ps
            - 2,617
            - 352.5 um\ :sup:`2`
          * - ``mhn_proto_engine``
            - 7,978 of 7,978
            - 0
            - +5.8, +513.3 ps
            - +58.9, +21.0 ps
            - 7,941
            - 1,118.0 um\ :sup:`2`
          * - ``mhn_req_ingress``
            - 14,853 of 14,853
            - 0
            - +13.7, +552.0 ps
            - +49.8, +16.0 ps
            - 14,265
            - 1,752.7 um\ :sup:`2`

       Each row is from ``make pnr-unit-<unit>``. The protocol engine
       and the ingress have only 5.8 ps and 13.7 ps of setup margin at WC,
       each on a path straight through the unit (``se_done_trk`` to
       ``pe_cmp_grant``, ``er_node_valid`` to ``ing_req``), so a small
       change to either could miss. The stash unit's hold slack is
       that of a port-to-port wire (``se_done_pull`` to
       ``st_cmp_fu_cond``), which the zero minimum on both sides leaves at
       the wire's own delay.
   * - gate-level slice netlist
     - The reset check from X runs on the routed ingress netlist, not on
       the slice, and the top-level tests run on one routed unit at a
       time. ``make pnr-gate-slice PNR_SLICE_GB=8`` ran out of memory
       after 77 s in Icarus's compiler on a slice netlist of 1,477,751
       cells, and a larger limit was not tried on the shared machine.
   * - port budget of a unit
     - A laid-out unit meets 30% of the cycle at its inputs and outputs,
       which leaves 40% for a path straight through it. Two neighbouring
       units that each meet that budget can still miss together, because
       a path that leaves one and enters the other may take 70% in each.
       Only ``make synth`` times such a path whole, and it misses (see
       timing at 400 MHz).
   * - BC arcs of some cells
     - At BC, OpenSTA warns 28 times (STA-1111) when it times each unit
       layout that an arc of an XOR, XNOR or half-adder cell in the fast
       asap7 Liberty has no match in the slow one. The BC slack of paths
       through those cells rests on how OpenSTA pairs the two libraries,
       which we have not checked further.

Features not yet built
----------------------

None known.

Weaknesses
----------

* Memory reads now take the AR in the order the tracker issues them. Before,
  a new read took a free place in the head queue ahead of the reads waiting
  in the read table. With the tracker full and a 200-cycle memory, new reads
  came in the rhythm of the freeing read IDs, so a table read could wait
  more than 3,000 cycles. ``read_stream_order`` (eight I/O nodes, lines never
  used twice, 200-cycle memory) measured a longest wait of 3,358 cycles from
  REQ flit to AR on the RTL before the change, with 179 reads past its bound
  of 404, and 204 cycles after it (``make test``). The order bounds the wait
  for a read ID by h + 64 cycles, where h is the longest time the memory
  holds an ID, and a read's M by about 2h + 64 (see Timeouts and tracker
  life). The life derivation still assumes M = 64, which a memory as slow
  as 200 cycles does not meet under a full read queue.
  ``credit_queue_full`` (200-cycle memory, eight I/O nodes keeping the
  tracker full, CREDIT_TIMEOUT 512) stopped at its error limit at cycle
  82,047 before the change. Its first entry past 4,096 cycles was a
  ReadNoSnp that waited behind an earlier ReadNoSnp of its line, whose read
  sat in the read table for 3,208 cycles, and then had its own read sit
  there for 3,240 cycles. The period of about 6,500 cycles was the reuse
  of the test's 2,048 lines. After the change it passes, with a longest
  life of 785 cycles and 1,263 PCrdGrants, the longest 90,432 cycles after
  its RetryAck against a bound of 148,544 (``make test``).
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
* ``rand_faults`` seed 1 failed once the timing cuts shifted its cycles. An
  AtomicSwap whose lookup found the line's owner quarantined (by a credit
  timeout some 160 cycles earlier) read the line for the OWNER_LOST write
  into its own buffer line, and then read it again after that write's B.
  The second read found every byte valid and filled nothing, so memory's
  poison was dropped and the atomic got its old line unpoisoned with OK.
  The quarantine view and the owner-lost decision were right. The fill of a
  read made for a poisoned write now sets every poison bit, and the test
  passes. The cuts did not change the fill path, so they only moved this
  seed onto it. ``a_lost_owner_line_poisoned`` checks the atomic case, and
  it fails on this seed without the fix. We found no
  directed test of an atomic, a copy-filled read or a beat sent from the
  line behind a lost owner, so those cases are exercised only by the random
  runs.
* ``flt_axi_flood`` seed 1 failed once the write post and check stages
  were added. A ReadPreferUnique whose owner answered with SnpRespDataPtl
  filled the rest of its line from a memory read that got DECERR, and the
  slice sent both CompData beats with NDERR, where the reference model
  expected OK for a read that holds snoop data. The specification did not
  say which RespErr such a merged line carries. It now gives the failed
  read's RespErr on both beats (DERR, or NDERR after DECERR), which is what
  the slice sends, and the model follows it. Neither side's rule for this
  case changed with the stages: the slice sets the entry's RespErr from the
  read's done pulse in ``mhn_tracker_reply``, which the stages do not
  touch, and the model's rule was the one it had before. The stages shift
  the cycles of the random run, so that some read meets a failed memory
  read under partial snoop data. With the model's rule fixed the test
  passes with every other model check on (memory order and data among
  them), so no ordering was lost in that run. How the stages moved that
  read onto a failed memory read was not traced. ``ptl_merge_read_err`` tests the case directly with SLVERR and
  DECERR.
* ``sweep_follow_owned`` times each set of the release sweep from the
  sweep's set register and hold, which the testbench top reads inside the
  filter, less the cycles in which no set is held (the hand-off, which
  ``a_handoff_set_bound`` bounds, and the wait for the tracker's kept
  entries). Under its stream the longest set the sweep does not
  change took 37 cycles at seed 1 and the longest changed set 5 cycles, so
  the checks against 45 and 78 cycles would not see a sweep one cycle
  slower a set. The test also checks that the quickest sets
  take the two cycles (three when changed) of a set that nothing holds up.
  A copy of the RTL whose sweep spends one more cycle on every set before
  it moves on fails only those two checks (3 and 4 cycles), with its longest
  unchanged set at 27 cycles. No top-level test drives a set to its
  45-cycle bound, so a sweep slower only in its worst case would pass.
* ``mhn_data_buffer.v`` is past 600 lines after its split, most of them
  port lists and instance wiring.
* The tracker compares every write data timer with the deadlines of the
  next cycle a cycle ahead, using the WDATA_TIMEOUT of the cycle before. In
  the cycle after a register write changes it, no write data wait expires
  and the DAT input is held, so such an expiry comes one cycle later than
  the new value gives, which the specification allows (s + T + 1 or
  later). The tests write WDATA_TIMEOUT only while no write waits, so that
  cycle has not been seen with a running wait. The three flags cost 384
  flops and 384 compares of 13 bits.
* Every tracker entry also registers its timer less its CompAck or pull
  timeout for the next cycle, kept as its sign, whether it is 8 or more,
  and the three low bits that meet the lane wait. In the cycle after a
  register write changes COMPACK_TIMEOUT or PULL_TIMEOUT, or after the
  entry's pull flag changes, no CompAck or pull wait expires and no
  CompAck is refused as late, so an expiry on a lowered value comes one
  cycle later than the value gives (see Timeouts in the interface
  specification). The unit bench raises COMPACK_TIMEOUT in the cycle the
  old value would expire and lowers it below a running timer (test 10c),
  and the tracker checkers compare every entry's expiry with the timer
  compare of its own cycle. A copy of the RTL that uses the stale
  difference in that cycle fails both checks of the raised case. The
  unit bench never writes PULL_TIMEOUT during a wait, and whether a
  top-level test writes either register while a wait runs was not
  checked. The difference and the pull flag it was formed with cost 768
  flops.
* ``mhn_tracker_record`` keeps the request record in flops with 9
  combinational read ports, because their indices are picked in the cycle
  they are read or are the TxnIDs of flits at the inputs. Each gives only
  the fields its user takes. The replay and L3 words are read a cycle ahead
  into registers. ``make synth-generic UNIT=mhn_tracker_record`` gives
  162,757 generic cells before these two changes and 125,975 after
  them. The unit was not mapped or timed after them.
  The snoop job table keeps its RSP and DAT answer fields and per-target
  bits in flops for the same reason, about 63,000 generic multiplexer cells.
  The whole tracker's generic cell count was not measured (a run stopped at
  its 40-minute limit).
* The snoop job table's build-stage RAM read assumes that no job is issued
  for an index that is still active (``a_issue_idle`` checks it). The timer
  record read meets a write only for a head entry that is already stale,
  which rests on reasoning and simulation, not a proof. The timer record
  RAM's read address comes from next-head logic that includes the RAM read
  data. That path was timed only inside the snoop engine (``make synth-unit
  UNIT=mhn_snoop_engine UNIT_ABC=quick``), where every RAM pin has at least
  312.7 ps of slack.
* The answer classes, the candidate check, the expiry read a cycle ahead
  and the split of the job table and the snoop engine were simulated only
  with a first form of ``a_head_active_read``, which compared the head's
  prefetched active bit alone. Of 38 top-level runs (smoke, lat_unloaded,
  tput_mixed, the snp, quar, stash, flt_ and contain_ tests, rand_coh 1
  and 2, rand_reorder 1, rand_conflict 1 to 3), 15 passed and 23 failed,
  every failure on that assertion alone: a job done in the cycle before
  keeps its prefetched active bit while its waiting bits are clear. The
  snoop engine unit bench (``make unit-snoop_engine``) stopped on the same
  assertion at 87 ns. The assertion now compares the active and waiting
  bits together. With that form, the merged RTL of this version passed
  the snoop engine unit bench and every top-level test except the three
  listed as known failures. ``make lint``, ``make elab``, the M17 proof of ``make
  mutant-proofs`` and a one-off Yosys SAT comparison of the new class
  decode and check with the opcode-based check they replace (equal over
  all inputs) passed.
* The snoop timer reads the job of its next head a cycle ahead
  (``mhn_se_expiry``) and corrects it with the changes of that cycle: a new
  job for the index, an RSP answer, the last DAT beat, a timeout and a
  quarantine. That this list is complete rests on reading the job state
  update and on the bound checker, which compares the result with a direct
  read of the head's job in every cycle of every simulation
  (``a_head_current_read`` and three others), not on a proof.
* Units check quarantine in the cycle they show a flit. A flit that met its
  deadline but waited in the DAT or snoop-response input queue past the
  node's expiry cycle is logged QUARANTINED. A snoop can also expire a few
  cycles after its deadline (while answers that met their deadlines are
  taken, or older expired snoops are settled one a cycle), and a flit of
  the node that reaches an input before that is taken. The quarantine view
  is now registered, so a flit shown in the expiry cycle itself is taken
  too. The reference model cannot see every cause of a late snoop expiry.
  It takes the expiry as certain in the cycle after the deadline when the
  snoop-response and DAT input slots were all free (every credit back with
  the partner), every fault it knew of was past its log window and no
  snoop to another node expired in the same cycle. It then expects every
  flit of the node valid at a port in that cycle to be logged QUARANTINED,
  and its self-test (``make model-selftest``) plays such a cycle both ways.
  Otherwise it still ends the node's waits in that cycle and follows the
  refused outcome for them, with one exception. When a DAT flit was valid
  at the deadline, it is at the DAT head in the cycle after and holds the
  expiry back, and the slice shows write data at the head in its expiry
  cycle, so the model takes the node's write data valid in the cycle after
  the deadline and ends its write data waits a cycle later. A flit of that cycle that would have answered
  one of them is then owed its QUARANTINED record where taking it would
  have ended the wait otherwise (write data other than a non-owner's
  copy-back, and an owner's snoop answer other than to MakeUnique or
  MakeInvalid). For any other flit of that cycle either record stands. A
  slice that holds such an expiry back and takes a flit that changes the
  outcome is therefore flagged, although the timeout rules allow it. In
  both cases the model refuses every later flit, although a held-back
  expiry may come more than one cycle late, so the model can flag a flit
  two or more cycles after the deadline that the slice was right to take.
  ``flt_mixed_1pct`` seed 2 has a CompAck in the cycle after the deadline,
  which the slice took because its snoop expired a cycle later than the
  earliest, and the test failed before the model took the either-way rule.
* The reference model takes a write data, CompAck, pull or credit expiry
  as certain in the cycle after the deadline, whatever the input that could
  end the wait holds. The timeout rules let a flit valid by the deadline at
  the head of that input hold the expiry back, and the specification does
  not say whether a flit valid at the deadline, which the input shows in
  the next cycle, still holds it in that cycle. When it does, a flit of
  the node valid in the cycle after the deadline is taken by the slice and
  refused by the model. The model also takes every flit valid before the
  expiry cycle it predicts, while the rules refuse one that waits in an
  input queue past the expiry. The self-test cases of waits at the
  quarantine cycle keep the inputs quiet at the deadline, so they do not
  pin either reading.
* The specification bounds a threshold quarantine only by its QUARANTINE
  record and QUAR_STATUS, within 64 cycles of the fault. It does not say
  from which cycle the inputs refuse the node's flits, nor when its waits
  end. The reference model takes every flit of the node in those 64 cycles
  and ends its waits in the cycle after them, and it accepts a QUARANTINED
  record for a flit it took. It therefore accepts a refused record beside
  the taken outcome, and flags a slice whose quarantine ends a wait earlier
  (see ``rand_faults_quar_owner``).
* The timeout rules keep a write data, CompAck or pull wait from expiring
  in the first cycle that a new value of its timeout holds. The reference
  model applies this only when the write changes the value, because the
  specification speaks of a new value, and a slice that holds the expiry
  back after any write of the register would be flagged.
* The reference model writes nothing of a write whose first beat was taken
  and whose second was refused as its node's quarantine landed, as if R had
  sent WriteDataCancel, and a WriteUniqueFull that discarded an owner's
  data then poisons every chunk. The specification does not say whether
  the taken beat counts as written for the chunks that R did not write.
* When a lookup made before an owner's quarantine has its owner snoop
  dropped unsent, the specification posts the line poisoned "as for any
  pending snoop". It does not say whether the exception for MakeUnique and
  MakeInvalid, which discard the owner's data, applies there too. The
  reference model posts the line poisoned with OWNER_LOST for them as well.
* A stashee can send its CompAck early during a pulled WriteUnique*Stash,
  while the requester's write data is still timed. A CompAck taken in the
  exact cycle the write-data wait expires delays that expiry, and the DAT
  input hold with it, by one cycle. Found by reading, not by a test.
* A persist does not count a failing first B that arrives between its REQ
  and its tracker allocation (two cycles, longer while the ingress holds the
  REQ). The specification allows either.
* The snoop engine holds the DAT input while its head arrived after the
  oldest expired snoop's deadline. The hold starts from flops (the timer
  head's age and the registered ``db_din_age``) and runs through one
  subtract and a compare into the data buffer's show decision. In the
  first whole-slice netlist, with the head read and two subtracts in front
  of the compare, the worst path through the hold went on through the
  tracker's DAT take into the data buffer's row bits and missed by
  135.9 ps. The timer now keeps the head's age in a flop, which removes
  one subtract, and the path has not been timed at slice level since.
  ``se_din_hold`` met its unit budget with 454.6 ps to spare before that
  change (``make synth-unit UNIT=mhn_snoop_engine
  UNIT_BLACKBOXES=mhn_se_jobs``). The hold also delays write data, and how
  long it gets is not measured. The tracker holds the DAT input the same
  way in the cycle a write-data wait expires, from flags compared a cycle
  ahead, and meets its unit budget (see unit timing misses). No directed
  test shows a late beat at the queue head in that cycle.
* The filter masks its L4 result with the quarantine view, now built from
  flops only, on its way to the protocol engine. That path is not among the
  worst 20,000 endpoints of the first whole-slice netlist (all below
  -786 ps, ``make synth``), and its own slack there was not read.
* A read check that loses its check cycle to an L4 memory read now keeps
  its stage and goes first in the next cycle, and the L4 read of that cycle
  is queued for a check of its own. An entry that keeps wanting its check is
  decided within 256 cycles (see the posted-write check in the
  microarchitecture), which ``a_check_wait_bound`` asserts in every
  top-level and unit test. The life derivation of the specification does
  not count this wait. Its O of 32 cycles covers output arbitration, but a
  read that needs a check can wait for up to 127 other checks, and the
  cycles that an L4 read spends queued for its check after yielding are not
  counted either. The longest wait seen is short. With ``+CHECK_WAIT``,
  which prints the held checks and the longest wait of a run, seed 1 of
  ``rand_coh``, ``rand_conflict`` and ``rand_reorder`` held 453, 327 and
  181 checks, and no entry waited more than 7 cycles (top-level runs
  through ``dv/tests/run_tests.sh``). The unit bench holds no check.
* The snoop timer's own decision (the head compare, the job-table read of
  the head's job and the settle conditions) still runs in one cycle into
  the job table and the fault queues inside the snoop engine. The first
  whole-slice netlist gives about -800 ps there (``make synth``). The
  quarantine view no longer carries it to other units.
* The first R beat of every atomic's read now waits in the fill store until
  the last beat, and then for a parked-row merge, so the atomic's check and
  an AtomicStore's operation wait for that merge. Under a long R stream into
  partly written rows the merge waits until the stream pauses (see above).
  The added latency was not measured. ``atomic_beat_error`` checks one
  failed beat in each position. The reference model accepts a posted line
  that strobes more bytes than it owes, so only the WSTRB checks of that
  test and ``atomic_error_cases`` show memory bytes posted after a failed
  read.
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
  line's way. The limit counts the pins sent with the lookup in L2, two
  cycles before L4, so a request can be retried for a pin that frees in
  those two cycles. The specification states this count.
* A grant counts until its credited request releases its line, so at most
  two credited requests are in the tracker and PCrdGrant flits come more
  slowly under overload. The grant bound (interface specification, Wait for
  a grant) is 164,928 cycles for a slot's next credit at the register
  maxima, and k times that for the k-th credit a slot is owed, so a source
  whose requests keep meeting a pinned set can still wait many entry lives
  for its credits. The testbench agents now measure a
  resent request's life from its resend, as the specification measures an
  entry's life from its REQ flit. Before, they measured it from the first
  issue, which counted the wait for the credit. With grants counting until
  the release, that measure is the likely cause of the ReadShared reported
  open past 4,096 cycles in ``retry_credit`` and ``pinned_set_life``. This
  was found by reading the agent and the credit unit. With the credit fixes
  of R31 to R34, ``retry_credit``, ``pinned_set_life`` and ``tput_overload``
  pass (``tput_overload`` in ``make test`` gives 1.000 DAT-out beats and
  0.015 retries a cycle and a longest life of 521 cycles), but no run
  isolated the agent's measure as the cause.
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
* The data buffer's derived bounds (a held beat released within 11 cycles,
  a memory-interface buffer read served within 17) assume that an entry has
  at most one memory read in flight and that ALU writes are at least eight
  cycles apart. The second was read from the ALU, the first was not checked
  in the tracker. A buffer read of a row with a parked fill waits for that
  row's merge, which the bank order does not bound, so ``a_ext_progress``
  assumes no parked fill and could fire under a long R stream.
* The bank order of the data buffer still starts from the valid bits of
  the fill stage's row (``fs_old``, through ``fill_use`` and
  ``fill_to_bank``), a read of 256 rows in ``mhn_db_row_bits``. The unit
  timing run with the row bits as a black box does not time that read, so
  in the slice it lies in front of the whole bank order untimed.
* The bank order change (line clears and line marks taken at the edge or
  in the row bits, hold rows from flops, bounds of 11 and 17 cycles) passed
  lint, elaboration and ``make formal``. On the merged RTL ``make
  unit-data_buffer`` first stopped on ``a_landing_follows``, which expected
  a landing row after every release start, also when the line was cleared
  in that cycle, where the RTL drops the release with the line. The
  assertion now exempts a release started in its line's clear cycle, and
  the bench and every top-level test except the three known failures
  pass.
* The DAT input's show decision (``db_din_valid``) ends the bank order and
  goes to the tracker, whose take (``trk_din_take`` and
  ``trk_din_first_beat``) comes back in the same cycle to form the DAT
  write of the row bits. No unit run times this round trip, which in the
  slice follows the whole bank order.
* A fill or release that goes in the cycle of its line's clear still takes
  its bank, and such a release also its merge write in the next cycle. The
  new owner's users then wait for that cycle. The bounds count such a fill
  or release as a live one.
* ``mhn_db_row_bits`` is mapped as one flattened netlist by ``make synth``.
  Its rows could be split into eight modules of 32 rows, but the unit run
  flattens them, so ABC would map the same logic. The split was not timed,
  and the rows stay in one module. A shorter mapping needs the split flow
  to map one row group as a unit of its own and use it eight times, which
  the flow does not allow (a listed unit is instantiated exactly once).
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
  leaves within O. That is not derived and does not hold. With every write
  ahead of it answering just before its deadline, about four writes pass
  per W + 1 cycles, so a write behind a tracker full of such writes waits
  thousands of cycles (``life_wdata_pacing`` in the failing tests above).
  The specification states no order for held DBIDResps, and the slice
  lets later writes pass a held one, so the wait of one write is not bound
  by the number of writes ahead of it.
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
  from six nodes) now moves 144 write beats in 769 cycles (0.187 beats a
  cycle) at the default and at the minimum WDATA_TIMEOUT with no node
  blamed (``make test`` in ``bash .ci/run``). When pacing was first built
  it moved them in 188 cycles (0.766 beats a cycle), and the version before
  this one already gave 769 cycles. Which later change slowed the burst
  (the retry of writes that would queue behind four held DBIDResps is the
  likely one) has not been traced, and no throughput is specified for such
  a burst. The test was not run on the RTL before pacing, so it is not
  shown to fail there. Snoop data is not paced, and how long a held DBIDResp
  waits is not part of the tracker-life derivation.
* A node that never spends its credits holds one of the two grants that
  count against the limit until its first grant expires, and the expiry
  quarantines it, which ends its other credits and what it is still owed.
  ``life_credit_hog`` (CREDIT_TIMEOUT 1,024) now expects that: one
  CREDIT_UNUSED and one QUARANTINE record within 64 cycles of the expiry,
  QUAR_STATUS showing the node 64 cycles after it, no grant to the node
  after it, and one Comp NDERR with one QUARANTINED fault for every REQ of
  the node from the expiry on. For the other nodes it checks that every
  RetryAck is followed by the grant owed to it within k x G and that their
  entries retire within 3,712 cycles. This form passes (``make test``,
  seed 1): the node had 10 requests, 4 RetryAcks and one grant, which
  expired at cycle 3,549, and its 5 later requests were refused with 5
  QUARANTINED records; another node waited at most 17,754 cycles from a
  RetryAck to its PCrdGrant against a bound of 164,928, and the other
  nodes' 579 entries retired within 834 cycles. In the last run of the
  earlier form, which expected every grant of the node
  to expire without a quarantine (``make test`` on the version before this
  one, seed 1), the
  node had 10 requests, 4 RetryAcks and 1 grant, its last five ReadOnces
  got Comp NDERR, and NODE_FAULTS was 6. Those were the test's only errors,
  the reference model had none, another node waited up to 2,625 cycles
  from a RetryAck to its PCrdGrant, and the other nodes' entries retired
  within 833 cycles.
* The life derivation takes M = 64 cycles for every memory access, counted
  from the cycle the access may start, so M takes in the waits for a read
  ID and for the R channel, and those grow with the read load of the other
  nodes. The R channel brings one line every two cycles, so with the 64
  read IDs in use a read can wait 126 cycles for the beats ahead of it on a
  memory of no latency. The 4,096-cycle life, promised whatever the other
  nodes do, therefore rests on an assumption that the other nodes' reads
  can break. ``credit_queue_full`` reports the deepest queue of reads
  waiting for the R channel.
* The specification gives the expiry cycle of a wait as *s* + T + 1 or
  later and names what delays it (a flit at the head of the input queue
  that could end the wait, expired snoops settled one a cycle, room in the
  snoop engine for the fault record). It states that a snoop wait that
  none of these holds back expires at *s* + T + 1, but it says nothing of
  the kind for the write data, CompAck, pull and credit waits. The
  reference model takes those at *s* + T + 1 with no either-way rule.
  ``quar_expiry_view`` checks the snoop rule in a quiet slice: the node's
  flits valid at the expiry cycle and the next are logged QUARANTINED on
  every input, and those valid one cycle earlier are taken. Before the
  model had the rule it took the CompAck and write data of the expiry
  cycle as UNEXP_RSP and UNEXP_DAT, predicted no fault for the REQ, and
  could not match the one QUARANTINED record that the slice merges from
  the four flits.
* The chains of ``life_owner_chain`` (eight nodes' ReadUniques and two
  nodes' AtomicLoads on one line, owners answering five cycles before
  SNP_TIMEOUT without data, CompAcks five cycles before COMPACK_TIMEOUT,
  operands one cycle before WDATA_TIMEOUT) and of ``life_pinned_chain`` (a
  set held by pulled StashOnceSepUniques and slow ReadUniques, with a
  thirteenth line's chain at the cap and four more lines asking for ways)
  retired within 915 and 2,148 cycles (``make test``). Neither reached the
  worst case the specification derives, and the pinned-set test did not
  find the set queue's (k + 1) x 800 cycles.
* The ``life_*`` tests measure an entry's life at the ports from its REQ
  flit to its last flit, a forwarding snoop's answer and a write's B
  response. They take an atomic's B as the first B of its line whose data
  reached memory after the atomic's last flit. On a line with several
  atomics that can be the B of the write before it, so an atomic's life
  can be read up to one memory access short. Flits between an owner and
  the requester never reach the slice's ports and are not counted.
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
  does not follow from the specification (design review rows R26 to R34).
  R26 (the definition of a pin) and R31 to R34 (the credits of a quarantined
  node, grants that expire unused, grants starved by new requests, and the
  saturating owed count) are fixed, each with a test. R27 to R29 (waits for
  a back-invalidation entry, waits for an atomic operand slot and DBIDResps
  held by write data pacing) are fixed by retrying requests with AllowRetry
  1 and reserving for credited ones. R30 (lookups held by a release sweep)
  was fixed in part, and R35 completes it, as the next items say.
* While a release sweep runs, the tracker keeps 17 entries beyond the owed
  ones free of requests with AllowRetry 1, their back-invalidations and
  grants, and the sweep reads a set only when it holds no entry (R35). The
  life bound then needs no assumption about the released node, and the
  grant bound holds during a sweep. The costs are that more requests with
  AllowRetry 1 are retried during a sweep, that each set with owned lines
  delays the next read until the poisoned writes have their B responses,
  and that the first set waits until the kept entries are free. The life
  bound while a sweep runs holds up to M = 70, not 78 as before, because a
  hold of every lookup for a set's lines now lasts up to 16 cycles.
  ``a_sweep_keep``, ``a_sweep_line_room`` and ``a_handoff_set_bound`` check
  the keep and the 47-cycle hand-off in every test that runs a sweep.
* ``sweep_set_life`` measures lives in sets whose lines wait for a
  hand-off: node 1 owns every way of four sets, and 22 nodes read and write
  lines of those sets and the sets after them, at most eight requests open
  each, while it is released. It checks every entry against the 4,096
  cycles of Timeouts and tracker life and prints how many passed the
  derived figure. On the RTL before R35, at seeds 1 to 3, the tracker held
  108 to 113 entries on average while the sweep was on an owned set or the
  set after it, 214 to 239 entries of those sets were open then (0 to 2 of
  them credited), and 146 to 155 requests were retried and sent again with
  a credit. The longest life was 857 to 1,052 cycles, and the sweep took
  8,557 to 8,582 cycles (``make test``). The sweep left each owned set,
  with its twelve hand-offs, within 36 cycles, so the hand-offs did not
  wait long for entries, and no test drives one to a long wait. With R35,
  seed 1 gives a longest life of 858 cycles over 5,504 entries, 155
  requests retried and sent again with a credit, 104 entries in use on
  average while the sweep was on an owned set, 390 entries of those sets
  open then (5 credited) and a sweep of 9,202 cycles (the runner of ``make
  test``, without coverage counters). The test still prints its count
  against 3,812, the derived figure before R35, where the specification now
  gives 3,970, and checks only the 4,096 cycles.
* Before this version the hand-off held every lookup once a swept line had
  waited 31 cycles, also for entries, so a tracker holding only entries
  that wait for their lookups and credited entries could never free one,
  and the slice would hang. This was found by reading the RTL and was not
  shown by a run.
  ``sweep_entry_room`` runs a sweep that is short of entries under
  credited traffic, but it was not run on the RTL before the change, so it
  is not shown to fail there.
* ``sweep_grant_wait`` releases node 1 with twelve owned lines in each of
  16 sets under the load of ``sweep_set_life``, which keeps RetryAcks
  outstanding for every load node from 8,000 cycles before the release. It
  checks that every RetryAck is followed by a PCrdGrant to its node and
  that no node is granted more than it is owed, and prints the waits from
  RetryAck to grant at the ports. On the RTL before R35, at seeds 1 to 3,
  the sweep took 8,798 to 8,804 cycles, the tracker held 115 to 117 entries
  on average while the sweep was on an owned set, and the longest wait of a
  RetryAck still owed in such a window was 14,480 to 15,162 cycles (6 or 7
  owed), against 6,885 to 7,599 cycles (3 owed) before the release (``make
  test``). Both are far inside k x G, which is 891,264 cycles for 6 owed.
  The waits are long before the release too, because the two grants in
  flight are each held until a credited read behind a chain of slow snoops
  releases its line, so these runs do not show how much of a wait the sweep
  adds. The test does not check the waits against k x G. With R35, seed 1
  gives a sweep of 11,748 cycles, 110 entries in use on average on the
  owned sets, and a longest wait of 14,995 cycles (7 owed) for RetryAcks
  owed while the sweep was on an owned set, 5,686 cycles (5 owed) for those
  granted during the sweep and 7,070 cycles (3 owed) before the release,
  each inside k x G, which the specification now promises during a sweep
  too.
* A source with more than 8,191 requests retried at once loses the credits
  beyond that count, and no fault is logged for it. A source that keeps one
  TxnID per retried request has at most 4,096. ``credit_owed_wide`` retries
  300 requests of one source, not 8,192.
* An expired grant now quarantines its node at once, and a credited
  request counts as arrived only when it is valid at the REQ port. A
  well-behaved requester whose resend waits in a congested interconnect for
  longer than CREDIT_TIMEOUT is therefore quarantined. A run of
  ``credit_queue_full`` with CREDIT_TIMEOUT at 16 showed it: eight nodes
  kept the REQ link full, a resend waited behind the other nodes' requests,
  the grants of slots 16 and 17 expired in cycles 756 and 759, and both
  nodes were quarantined and their requests rejected. The test now keeps the
  reset value (512). Nothing in the slice holds grants back while the REQ
  link is loaded, as write data pacing does for write data.
* The credited reserve is up to ten entries (two for each of two grants or
  their requests, two for the next grant, and the lookups of credited
  requests), and requests with AllowRetry 1 are admitted only with four
  more free. While credits flow an overloaded slice therefore retries more
  often than before, when it kept one entry for each grant and one for the
  next.
* Three rules retry requests with AllowRetry 1 that were not retried
  before: an atomic at six claimed operand slots, a write, copy-back or
  atomic behind four held DBIDResps, and a lookup whose victim finds no
  entry outside the credited reserve. Under bursts of atomics or of slow
  writers this moves waiting from the tracker to the wait for a grant, and
  it caps the atomics in flight with AllowRetry 1 at six. The throughput of
  such bursts was not measured.
* The credit pick and the owed counters now read the quarantine view,
  which comes from the snoop timers through ``quarantine_view_now``, where
  they read QUAR_STATUS before. The path from the snoop timers into the
  registered pick has not been synthesized or timed.
* ``measure_lives`` in the life tests still checks the 3,712 cycles of an
  earlier derivation. Timeouts and tracker life now derives 3,518 cycles
  while no sweep runs and 3,970 with one, so for a test without a sweep
  the check is looser than the derivation by 194 cycles. The 4,096-cycle
  check beside it is unchanged.
* An earlier form of ``sweep_grant_wait``, with four lines of each set
  after an owned set read and a 3,000-cycle warm-up, failed once (seed 2)
  on a reference-model RETRY error during the sweep: a ReadOnce was
  retried with no older request to its line while the model counted at
  most 97 entries in use. The retry check of the model allows 24 entries
  it cannot see, and the poisoned writes of the sweep take entries that
  the ports do not show until their AW, so the model is the likely side
  to be wrong, but this was not traced. The committed form did not show it
  at seeds 1 to 3. The model has since learnt the Credits rule that admits
  a request with AllowRetry 1 during a sweep only while F > C + 21, which
  it ignored before and which may have been the cause. The earlier form
  was not run again.
* With the kept entries of R35 merged, ``flt_mixed_1pct`` seed 1 failed on
  two reference-model errors: an OWNER_LOST record it did not predict and a
  second memory read for one ReadShared. The slice was right. A node
  quarantined in the cycle after a lookup's L4 keeps its owner record (its
  snoop is dropped before it is sent and the line is posted poisoned), so
  a later lookup finds it again as the quarantined owner, logs OWNER_LOST,
  posts the line poisoned again and reads it back, as the specification
  gives. The model cleared the owner at the first loss and took the later
  poisoned write for the node's release sweep. It now keeps such a record
  as unsure, so the second OWNER_LOST and the second poisoned write are
  accepted but not required, and a slice that left them out would not be
  caught. In a rare case the model could also take a victim's or the
  sweep's poisoned write for the loss of the request that waits on the
  line. The new self-test case of the kept record has no release in it.
* Since the check pick holds a read check that lost its cycle, the check
  arbiter's advance depends on that cycle's L4 read decision. In the
  netlist of ``make synth-unit UNIT=mhn_tracker_out UNIT_ABC=quick`` that
  path meets, with 580.8 ps from ``l4_trk_reg`` and 930.8 ps from
  ``l4_go`` into the arbiter's mask, but the L4 inputs arrive there at 30%
  of the period and the path across units has not been timed.
* A write request whose owner's data is lost posts the poisoned line from
  its own buffer line. When R's data is already there, the poisoned write
  carries R's bytes under every poison bit, just ahead of R's own write, and
  memory ends with R's write over it. R's Comp and the release of the line
  wait for the poisoned write's B. ``lost_owner_nosnp``,
  ``lost_owner_nosnp_late`` and ``lost_owner_stash_pull`` test WriteNoSnp
  and pulled WriteUnique*Stash offers behind a quarantined owner, with no
  other traffic. A write data timeout there, a declined offer there and
  StashOnce pulls behind a lost owner are not tested. Whether R's Comp may
  leave before the poisoned write's B is not stated (the slice sends it
  after), and the Stash table's "never written if pulled" is read as R's
  line, not the poisoned line, which the slice writes.
* In the chunk that a pulled WriteUniqueFullStash leaves unwritten after an
  owner's discard, the bytes R did not write are what the buffer line held
  before, under the poison bit, as in the plain WriteUniqueFull post.
* A write data timeout together with an owner's discard gives the stashee
  of a pulled WriteUniqueFullStash NDERR, which the specification does not
  state, and no test covers it. The first-beat release onto a parked fill
  beat, R's beats written over a row that the pull fill has already made
  whole, and the post of a refused pull whose line was filled by a copy are
  covered only by the data buffer's unit bench.
* The reference model's expiry of a forwarding snoop is its port cycle
  plus SNP_TIMEOUT plus one, except that a data beat of the owner valid at
  the deadline holds it back a cycle, so the model then ends the CompAck
  phase a cycle later. The slice's expiry can also come later when another
  input holds it back, and the slice then takes a CompAck valid between
  the deadline and the cycle before its expiry, as the specification
  allows, where the model expects UNEXP_RSP. No test covers that case.
* The model takes the owner's first answer to a forwarding snoop at the
  ports, also when it is late, outside its set or sent without a link
  credit, and a forwarded one starts R's CompAck wait. Its self-test has a
  case for each kind. ``compack_answer_kinds`` tests an owner's
  SnpRespFwded with FwdState UC (CompAck 5 cycles before it, in its cycle
  and a cycle after it) and a late SnpRespData I (CompAck a cycle before
  its last beat, with it and a cycle after it). A late or outside-set
  SnpRespDataFwded and any answer without a link credit are tested only
  by the model's self-test, because the testbench interconnect never
  sends a flit without a credit and the model flags such a flit as a
  stimulus error, which a top-level test cannot expect.
* The specification does not say whether R gets the poisoned line when
  its CompAck is taken in a CompAck wait that an outside-set, late or
  uncredited forwarded answer started, before the slice has sent R a
  grant. The model expects nothing more for R once such a CompAck is
  valid at the port before the grant's first beat. The top-level rounds
  send the CompAck at most one cycle after the answer and see no grant,
  so a CompAck that comes after the slice has chosen to send the grant is
  not tested, and neither is the COMPACK_TIMEOUT of such a wait.
* When the owner's RSP flit and the first beat of its data answer are valid
  in the same cycle, the tracker takes the RSP flit as the answer, while
  the snoop engine, which shows the two lanes at their own pace, may take
  either. This is not tested.
* A snoop job that ends a CompAck phase completes up to six cycles later
  while the acknowledgement lane holds a backlog (``trk_done_hold``), also
  when the owner forwarded or the request has no CompAck, because the hold
  does not look at either.
* ``stashonce_pull_beat_err`` gives no EXOKAY beat, because the testbench
  memory drives junk data on any RRESP other than OKAY. The OPCODE and
  TXNID of a pull's AXI_RD_ERR follow the StashOnce request (R's opcode and
  TxnID), which the specification does not set against the implicit read
  with S as its requester. AXI_RD_ERR records put the data target in SRC_NID, which has no meaning
  with SRC_VALID 0.
* A fault record of a class other than QUARANTINED that waits in the
  tracker's fault pick or a snoop engine's fault queue past a release is
  still counted after it, and can quarantine a slot released at once again
  (an I/O slot). A QUARANTINED record that reaches the counter after its
  slot was quarantined again adds to NODE_FAULTS, and a software clear of
  CLASS_COUNT or NODE_FAULTS does not drop faults still on their way.
* The reference model learns that a caching release has ended only from a
  STATUS or QUAR_STATUS read, and it accepts a flit fault within 64 cycles
  of a release end under either class. The AXI_WR_ERR entry is inferred from
  the newest posted version of the line, and AXI_WR_LOST fields are not
  predicted.
* ``checker_reset_write_heavy`` lands a reset after a merge read by chance
  (3 to 33 resets in the seeds run, capped at 60). The golden memory of the
  testbench drops a line's oldest version after 4,096 versions without
  moving the start version of reads in flight, so long store-heavy runs on
  a few hot lines report false read errors.
* In ``flt_mixed_1pct`` the good models get more DAT-out beats than in
  ``tput_mixed``, because the faulty models' rejected requests and their
  quarantine free the DAT-out link, which is full in ``tput_mixed``. A cost
  of absorbing malformed traffic shows only where it exceeds that share.
  Its life check counts at the agents, from the issue to the completion,
  and leaves out the faulty models after their first DataPull fault, so
  their entries are covered by ``a_tracker_life`` alone. Natural silences
  are rare (one in 10,000 snoops), so a release sweep under load runs only
  once or twice a run. The model's check of a stash served plainly still
  ignores the sweep's F > C + 17 rule.
* The directed tests of the lost-owner write order assume no AXI write
  error, check the overlap of a line's accesses only for accesses that
  start and end in different cycles, and check the lookup's OWNER_LOST only
  to come after R's REQ. Their seed changes nothing.
* The tracker's write order, the per-beat RespErr limit, the release window
  of ``mhn_err_count`` and the row-bit merge of a parked fill beat were
  timed unit by unit with ``make synth-unit`` (quick script except
  ``mhn_err_count``). ``mhn_tracker_action`` meets with 825.8 ps (34,243
  cells) and its write order flags with at least 1,178.3 ps.
  ``mhn_err_count`` meets with 347.4 ps (25,439 cells) and the release
  window's paths with at least 1,073.1 ps. ``mhn_db_row_bits`` meets with
  213.1 ps (220,835 cells, ``dh_row`` to ``dh_owned``) with the pull fill
  and posted poison bits. The merge over a parked first beat's poison met
  with at least 828.3 ps before those bits were added, and its paths were
  not looked up again. ``mhn_tracker_wait``
  meets with 540.7 ps and ``mhn_mi_read`` with 959.9 ps. In the
  ``mhn_tracker_out`` netlist, which misses (see unit timing misses), the
  per-beat RespErr limit adds about 19 ps to ``trk_ds_resp_err``. The paths
  between the tracker's units (the memory write grant into
  ``mhn_tracker_action``, ``check_pick_index`` through the record read) are
  timed only in a whole-slice netlist, which has not been built with these
  changes. The new per-entry request tables of ``mhn_mi_read`` and
  ``mhn_mi_write`` add about 1,200 flops each.
* A failing top-level run ends with exit 0, because ``finish_test`` calls
  ``$finish`` after its FAIL line. ``dv/tests/run_tests.sh``, the mutant
  runner and the coverage merge each require the PASS line as well, so no
  failure passes there, but a harness that read the exit code alone would
  miss it.
* ``mhn_err_count``, ``mhn_err_merge``, ``mhn_tracker_fault`` and a few
  other units share a module-level loop integer among several always
  blocks. Yosys warns of conflicting drivers on it in ``make synth-unit``.
  No effect on function or timing was seen, but each block should own its
  index.
* ``checker_writeback_drop`` reaches the dropped release of
  ``a_release_progress`` at one point of its grid (the ALU lead 6, the
  request offset 4) on bank 0 only, with fixed delays, so both seeds give
  the same counts and a pipeline change of a cycle may move the case out of
  the sweep. The test then fails its reach check. The data buffer's unit
  bench reaches the case on all four banks (two clear cycles each). The
  buffer read hold and a queued clear (back-invalidation or sweep) are not
  among the refusals and clears reached.
* In the reference model a held OWNER_LOST record with REPEAT above 0 may
  stand for a victim write or a lookup of any line of its node, so which
  write met which merged fault is not checked.
* ``life_credit_hog`` waits until every RetryAck has its grant and fails
  when no grant comes for G cycles while one is owed. The wait has no limit
  of its own beyond that, so a slice that grants just within G each time
  would hold the run until the cycle watchdog.
* ``pull_refused_after_failed_read`` quarantines the stashee while the
  make-whole read is out, so the pull's second lookup refuses the pull
  after that read returns. The specification makes the second lookup wait
  until the line is whole, so a refusal with the read still out cannot be
  placed at the ports and is not tested.
* The reference model bounds the strobes of an AXI write only for the post
  of a declined or refused stash offer (R's bytes, snoop data and lost
  chunks, widened by older writes of the line still open for collapse).
  Any other posted write may strobe a superset of the bytes it must write,
  and WUSER is compared only on fully strobed chunks.
* The golden line history keeps one poison flag per version, so it cannot
  check a partial write over memory's poisoned chunks.
  ``pull_refused_after_failed_read`` marks its ReadOnce as expecting
  poison, checks the exact poison itself, and then leaves the line unknown
  to the golden history.
* A property written ``a |=> b`` checks nothing in the first cycle after a
  reset, because Verilator disables the attempt that started in the reset
  cycle. A pulse left over from before a reset in that cycle, such as a
  buffer read return for ``a_brd_no_spurious``, is seen only by the
  checkers that name the reset cycle themselves.
* With slot 3 faulty as well, the traffic of ``rand_faults_quar_owner``
  at seed 1 gave an AXI read for a WriteUniqueFull, which needs no memory
  data, after a credit timeout quarantined slot 3 while it owned the line.
  This was not traced. Two variants were not run again: slot 3 leaving one
  snoop unanswered, and six caching and four I/O nodes with only the faulty
  slots untrusted. Their errors (a snoop to a node the model held for no
  sharer, CompData that differed from the model's line, a memory read
  before the owner's answer, a second memory read for one ReadUnique, and a
  forwarding snoop to a node the model held for a sharer) are not traced.
  ``reset_one_cycle_sweep`` quarantines a node that holds no line, so only
  ``reset_release_sweep`` puts a reset on the hand-off of owned lines.
* The reference model knows a threshold quarantine only as a window of 64
  cycles after its fault, and the slice may act on either side of the
  landing for a flit or lookup in that window. The model holds both sides
  in a few places only. A write with a Comp of its own (WriteNoSnp*,
  WriteUnique*, AtomicStore) whose last beat comes in the window is held
  until that Comp, which shows whether the beat was taken. Copy-backs,
  atomics answered with CompData and WriteUnique*Stash are not held, so a
  beat of theirs that the slice refuses is reported. A WriteUniquePtl held
  this way whose snoop data reaches memory before its Comp is taken as
  having had its beats. A QUARANTINED record that took such a beat as a
  REPEAT is not checked again once the beats are shown taken. An owner's
  snoop answer in the window, and a stash target quarantined in the window
  after the request, are taken one way only (see
  ``rand_faults_quar_owner``).
* The ``quar_take_`` tests quarantine one node at a time in a quiet slice,
  so no expiry is held back and no input queue holds a flit. They assume,
  as ``quar_expiry_view`` does, that an idle input shows a flit in the
  cycle after it is valid. When a threshold fault or a write data timeout
  quarantines the node, the verdict on each flit is read from the log, so
  a slice that logged nothing and always applied the received outcome
  would pass those rounds. Only the snoop timeout rounds, whose verdicts
  follow from the port cycles, would catch it. For a CompAck or a pull's
  CompAck the two outcomes differ only in the QUARANTINED record and the
  absent COMPACK_TIMEOUT or PULL_TIMEOUT, and the tests check that a later
  request of the line is served, not how soon.
* The golden memory of the testbench keeps one poison flag per version of
  a line. A write, an atomic or a MakeInvalid over a line that may hold
  poison leaves poison legal in the whole line when any chunk is not
  written whole, so poison left in a chunk the write did fill is not
  caught there.

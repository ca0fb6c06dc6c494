Manresa-HN microarchitecture
============================

The slice is built around the tracker. Every per-transaction fact lives in a
tracker entry, and the other units keep only small tables indexed by tracker
number. Units talk over valid-only pulses keyed by tracker index wherever the
receiver keeps a per-entry table, so most internal interfaces need no
backpressure. Each unit is one module (or a small group of modules) wired by
name in ``mhn_slice``.

Every unit resets on the clock edge that samples ``rst_n`` low, so in the
only cycle of a one-cycle reset its registered outputs would still show the
state before the reset. ``mhn_slice`` therefore gates every output valid,
input credit, AXI ready, ``s_apb_pready`` and ``irq`` with ``rst_n``
(``s_req_lcrdv`` is gated inside the request ingress).

.. code-block:: text

        REQ in         RSP in, ack lane   RSP in, snoop lane      DAT in
          |                   |                  |                   |
  +---------------+   +--------------+   +---------------+   +-----------------+
  | mhn_req_      |   | mhn_ack_lane |   | mhn_snoop_    |   | mhn_data_buffer |--> DAT out
  | ingress       |   +------+-------+   | engine        |   | 128 lines       |
  +-------+-------+          |           +---+-------+---+   +---+-------+-----+
          | L1               |               |  SNP out          |       |
  +-------v------------------v---------------v-------------------v--+    |
  | mhn_tracker  (+ mhn_proto_engine, mhn_stash_unit)               |--> RSP out
  +---+----------------+-------------------+------------------------+    |
      | L1..L4         |                   |                             |
  +---v-----------+ +--v-------------+ +---v-----------------------------v--+
  | mhn_snoop_    | | mhn_atomic_alu | | mhn_mem_if                         |--> AXI4
  | filter        | +----------------+ +------------------------------------+
  +---------------+
  mhn_err_regs: APB4, node table, log with merging, counters, quarantine, irq

Units
-----

======================  =====================================================
module                  job
======================  =====================================================
mhn_req_ingress         REQ queue and link credits, field checks, node
                        lookup, rejections, retry and protocol credits
mhn_tracker             128 entries, address CAM, hazard chain, timers,
                        lookup launch, schedulers, RSP output arbiter
mhn_proto_engine        request table at L4, retry causes, completion
                        record per entry
mhn_proto_actions       completion table, used at L4 and after snoops
mhn_stash_unit          stash targets, stash snoops, DataPull, StashDone
mhn_snoop_filter        L1 to L4 lookup pipeline, eight banks, write queue,
                        replacement, init and release sweeps
mhn_ack_lane            RSP acknowledgement lane: queue, credits, lane check
mhn_snoop_engine        SNP output, RSP snoop-response lane, answer checks,
                        merge, timeouts
mhn_data_buffer         128 lines in four banks, byte merge, poison, DAT in,
                        DAT output arbiter, line copies from posted lines
mhn_mem_if              AXI4 master, ID pools, cut-through, posted writes,
                        collapse, write error rewrite
mhn_atomic_alu          operand slots and the atomic datapath
mhn_err_regs            APB4 registers, node table, log, counters, quarantine
mhn_ram_<shape>         single-port RAM wrappers on the platform macros
mhn_sf_bank_ram         one filter bank on six 256x256 macros
mhn_rr_arbiter          the round-robin arbiter (masked priority pick) used
                        by every unit
======================  =====================================================

Tracker modules
---------------

``mhn_tracker`` wires the tracker's modules by name and holds the release
condition of each entry. Every round-robin pick in them is an
``mhn_rr_arbiter``.

======================  =====================================================
module                  job
======================  =====================================================
mhn_tracker_front       free entry and chain check in L1, lookup launch and
                        replays, L2 to L4, hand-off to the protocol engine
                        and the stash unit, pinned ways
mhn_tracker_clear_pick  buffer line clears and credit release reports
mhn_tracker_cam         line address compares across the entries
mhn_tracker_chain       entry flags, hazard chain and lookup state
mhn_tracker_record      request record, opcode attributes and the record
                        read ports
mhn_tracker_wait        waits on other nodes (snoop jobs, CompAck, write
                        data, stash offers), timers and the faults they
                        raise
mhn_tracker_fault       pending entry faults by class and the fault port
mhn_tracker_phase       CompAck phase at the CompAck's port cycle: owner
                        answers at the ports, phase event history and the
                        completion hold
mhn_tracker_action      memory reads and writes, data sends, atomics and
                        forwarding from posted lines
mhn_tracker_reply       queued responses, follow-ups and the RespErr of
                        each entry
mhn_tracker_in          CompAck and write data inputs, quarantined waits,
                        timer kinds, refused CompAcks and follow-up
                        conditions
mhn_tracker_out         snoop jobs, posted-write check, memory reads and
                        writes, data sends, RSP flits and atomics requests
mhn_tracker_rsp_arb     RSP output arbiter and its link credits
mhn_tracker_pace        write data pacing of DBIDResp and CompDBIDResp
mhn_tracker_reserve     entries reserved for credited requests and their
                        back-invalidations, operand slot claims
======================  =====================================================

A released head hands its chain to its successor through a decoded
successor matrix. Every released head decodes its successor index, and an
entry becomes head when any released head selects it, so any number of heads
can release in one cycle without an indexed write per head. A new request
whose tail releases in its allocation cycle is not linked and becomes head at
once (``tail_release``).

Each entry keeps a pending count per fault class it can raise
(DIRTY_CLAIM, WDATA_TIMEOUT, COMPACK_TIMEOUT, PULL_TIMEOUT and OWNER_LOST,
and QUARANTINED for a late CompAck), and a pending flag for the UNEXP_RSP
of a CompAck taken before the owner's plain answer, which an entry raises
at most once. A fault adds one to its count, so a
second fault of an entry is neither lost nor taken for the first. The
tracker's fault port carries one entry record a cycle, the first pending
class of the picked entry, and the record's REPEAT field
(``MHN_FLT_REPEAT``) carries the other faults of that class. Each class
names one node of the entry (the requester, the data target or the
recorded owner). Faults that wait in an entry are still waiting records in
the sense of the specification, so the error unit merges them into one
record and counts each one. A fault raised in the cycle its class is taken
stays for the next pick.

The counts are three bits wide. An entry raises at most four faults of one
class in its life (OWNER_LOST at its two lookups, at its snoop completion
and for R's copy-back). The bound checker asserts that no count reaches its
maximum and that every fault raised reaches the port, and
``tb_tracker_fault`` drives repeated faults of one entry straight into
``mhn_tracker_fault``.

A refused CompAck is logged in its cycle on a second record
(``trk_ack_flt``), which the acknowledgement lane sends on its own fault
port. The lane shows one flit a cycle and logs only
the flits it does not show, so the two never meet, and a stream of refused
CompAcks never holds back the entry faults. One exception keeps a timeout
ahead of the late CompAck it explains: a CompAck refused as late while its
entry's CompAck or pull timeout is not yet logged logs that timeout on the
CompAck record in its cycle, and is itself left pending on the entry as
QUARANTINED. The entry pick does not log that entry in that cycle. That
timeout record comes from the same builder in ``mhn_tracker_fault`` as the
entry records (``late_ack_record``), read at the CompAck's entry, so both
name the same node and TxnID.

The front end keeps the pinned-way limit. It registers the pinned ways it
sends the filter with a lookup in L2 (``trk_pin_ways``), counts them in L3
and registers the result, so L4 sees whether ten or more ways of the set
are pinned by other entries (``l4_pin_full_reg``) together with the entry's
credited bit. A StashOnce or stash offer at that limit is retried in the
front end, because every offer holds a way. For any other request the
protocol engine decides: it retries (``pe_retry``) when the lookup would
leave the line in the filter, which is exactly the way the entry records at
L4. A retry takes the path of a quarantined requester through the chain,
waits and actions, so it writes nothing and holds no way, and the reply
unit queues a RetryAck in place of the Comp NDERR. Its flit carries DBID 0
and group 0, and when the RSP arbiter takes it the tracker pulses
``trk_owe_valid`` with the requester's slot, so the ingress adds one to that
slot's owed count. Both RetryAck sources may owe one slot a credit in the
same cycle, and the counter adds both and saturates.

Pins are added only at L4 of a lookup of their set, and lookups of one set
are serialized from L1 to L4, so the count seen in L2 can only be too high
by L4 (a pin that frees in between), never too low. No request waits for a
way, so there is no queue per set and no mask on the replay pick.

Two more shortages retry a request with AllowRetry 1 at L4 by the same
path. ``mhn_tracker_reserve`` keeps one credited reserve for both the grants
and the entries they need. ``credit_owed`` counts two entries for every
grant whose request has not been accepted (the request and its victim's
back-invalidation, with a credited request at the tracker's port counted
as not accepted) and one for every credited entry whose lookup is not done.
``credit_reserve`` adds two for the next grant while ``ing_pcrd_next`` (the
credit unit's candidate) is valid. The grants are ``ing_pcrd_reserve`` less
``ing_pcrd_next``. At most two credited requests count, so the entry count
needs only the first and second set bit of the credited-before-lookup
vector, found with a prefix OR. Every consumer of entries that is not a
credited request tests the registered free count against the reserve:

=====================  ==================================================
consumer               needs more free entries than
=====================  ==================================================
request, AllowRetry 1  ``credit_reserve`` + 4 (``plain_room``)
its back-invalidation  ``credit_reserve`` (``bi_room``)
sweep line             ``credit_reserve`` + 1 (``sweep_room``)
=====================  ==================================================

While a release sweep runs (``sf_rel_busy``) the module also keeps entries
for the sweep. ``sweep_count_reg`` counts the sweep's entries the way the
free count counts free ones, from the registered valid bits and the
cycle's allocation, so the sum of the two (``sweep_free``) moves only with
the other entries. The keep is ``credit_owed`` + 17: a set's 12 lines, the
next grant's two, the sweep line's spare, and two because a credited
request at the port counts in ``credit_owed`` both with its grant and as
waiting. Requests with AllowRetry 1
need ``sweep_free`` above the keep + 4, their back-invalidations above the
keep, and grants above the keep + 2 (``trk_grant_room``, since a grant adds
two owed entries and a back-invalidation may take one in the same cycle).
The filter reads a set only with ``trk_pz_batch_room``, which asks for no
sweep entry and a free count of at least the keep. From the first such
cycle ``sweep_free`` stays at or above the keep until the sweep ends
(``a_sweep_keep``), so every line of the set finds ``sweep_room``
(``a_sweep_line_room``). A grant sees the sweep's entries as free, so the
sweep never holds one that a grant needs.

The engine retries a request with AllowRetry 1 whose lookup needs a
back-invalidation without ``bi_room`` (``trk_pe_bi_free`` is ``bi_room``
for such a request, and any free entry for a credited one), and the front
end does the same for a stash offer whose victim finds no room.

The owed entries are free in every cycle (``a_reserve_kept``). A credited
accept or back-invalidation takes one entry and lowers ``credit_owed`` by
one. The consumers above leave the whole reserve free, with their margins
covering a second consumer in the same cycle. A grant turns the candidate's
two entries into owed ones, and the credit unit grants only while more
than 4 + G entries are free and fewer than two grants count against the
limit. Then G plus the credited requests at the port or before their
lookup is at most one, so the owed count after the grant is at most four,
below the 5 + G free entries. A new candidate can raise ``credit_reserve``
above the free count, but not ``credit_owed``, and the consumers above
then wait until entries free.

The same module counts operand slot claims (``slot_claims_reg``). An atomic
claims at L4 and gives the claim back with the ALU's ``at_done_valid``,
one cycle after its slot frees, so the count is never below the slots in
use plus the atomics waiting for one. An atomic with AllowRetry 1 is
retried at L4 when six or more are claimed (``MHN_ALU_SLOT_PLAIN``), which
keeps two claims for the credited requests. Since claims never pass eight,
a slot is free whenever an atomic waits for one, and the slot pick takes a
waiting atomic in every cycle. The opcode is read from ``is_atomic_reg``,
decoded at allocation and registered from L3 to L4.

A pulled WriteUnique*Stash makes its line whole before its second lookup.
Once R's data and every snoop answer are in, a line that is not whole gets
its memory read, or its copy from the newest whole posted line, with no
data send (``pull_fill``). A pulled WriteUniqueFullStash whose
SnpMakeInvalid discarded an owner's copy reads nothing. In that cycle
``trk_pu_lines`` marks its line instead (see Buffer lines and data sends),
which makes the line whole. A fill first would give the chunks R did not
write whole memory's stale bytes, and the mark would then find nothing to
poison. The second lookup starts when the line is whole,
and its L4 sends the line to the stashee at once. The stashee's quarantine
is therefore judged at a lookup that the CompData follows directly.

A pull whose stashee is quarantined when its second lookup reaches L4
(``l4_pull_quarantined``) takes the path of a quarantined requester in the
chain and the waits, so it writes nothing and holds no way. The action unit
queues a Comp whose ``response_stashee`` bit sends it with NDERR to the data
target, which is the stashee with the TxnID of its answer. A pulled write
leaves the pulled state at that lookup and waits for nothing, so its line is
posted like a cancelled or written WriteUnique (``write_written`` keeps
whether R's last beat carried data), and R's Comp follows the post.

The fill that made the line whole is for the stashee alone. The tracker
flags its read or copy in ``trk_pull_lines`` (a pulled entry whose line is
not yet filled and whose read is not the read of a lost owner's poisoned
line), and the data buffer keeps it out of the byte valid bits and out of
the poison a post reads (see Buffer lines and data sends). The refused
pull's post therefore strobes R's bytes and any snoop data with their own
poison, exactly as the plain WriteUnique would, whether the fill read
succeeded, failed or came from a posted line.

A pulled write keeps one RespErr for two messages. The CompData to the
stashee carries the error of the pull's fill read, and a line marked whole
without a read carries none. When R's Comp is queued, after that CompData
has left or after a refused pull's post, the RespErr is set again from
``requester_nderr``. That bit records that R's own write data wait ended by
a timeout or a quarantine, so R gets NDERR then and OK otherwise.

The CompAck wait of an entry starts in the cycle the last beat of its
CompData is valid at ``m_dat`` (a buffered send done, or a memory read
whose beats all went out as cut-through), the cycle its dataless grant is
valid at ``m_rsp`` (one cycle after the RSP output arbiter took it), or the
port cycle of the owner's forwarded answer. The tracker sees that answer a
cycle later (see below), so its timer starts at one (``timer_head_start``).
The wait then runs until
the CompAck is in, whatever else the entry still waits for. The CompAck and
pull waits are judged by the port cycle of the CompAck, which
``ack_rin_wait`` gives back: a wait of T cycles is met when the entry's
timer is at most T plus the lane wait of the CompAck, and expires in the
first cycle in which the timer reaches T plus the lane wait of the head
shown (zero with no head), because the lane keeps arrival order. A timeout
quarantines its node at once, as described under the quarantine view
below. Every entry forms its timer less its CompAck or pull timeout and
compares that with the lane wait (its sign, its bits above the wait's
width and a 3-bit compare), so the lane wait meets no adder. Only the
one-bit results are selected by the CompAck's TxnID: whether the CompAck is
late, and whether a refused CompAck is converted into its entry's timeout
record. The checker
``mhn_tracker_in_sva`` compares both with the compare of the selected timer
in every cycle.

An entry takes a CompAck only in its CompAck phase at the CompAck's own
port cycle. The wait unit keeps the phase of every entry as a flag
(``compack_open``), formed a cycle ahead from its rule: the CompAck is
expected, and its wait has started or a forwarding snoop is open
(``forward_open``). The forwarding flag is set in the cycle the snoop is
valid at ``m_snp`` (``snp_out_valid``, ``snp_out_flit``).

``mhn_tracker_phase`` registers the snoop answers at ``s_rsp_snp`` and
``s_dat`` (opcode, source and TxnID) and judges them in the next cycle. The
owner's answer is the first answer of the entry's recorded owner while
its flag is set: an RSP flit, or the second beat of a data answer, which a
per-entry bit counts (``beat_seen``). A data beat that comes first makes
the data answer the owner's, and a later RSP flit a second answer. The
flag is cleared in the cycle the answer is judged, which is the first
cycle after its port cycle, and also when the snoop
engine shows the forwarding snoop's expiry (``se_fwd_expiry_valid``), one
cycle after the expiry cycle. An answer in the cycle the expiry is shown
came in the expiry cycle and does not count.

The flag gives the phase of the cycle before. A CompAck shown with lane
wait w was valid at the port w + 1 cycles before, so the events of its
entry in the last w cycles decide instead. The module keeps the phase
events of the last seven cycles (the lane's longest wait), each as a kind
and an entry index: the forwarding snoop at ``m_snp``, the start of a
CompAck wait that was not running (grant, last CompData beat or cut-through
read), the owner's answer on either lane, and the expiry. The earliest event of
the CompAck's entry later than its port cycle gives the phase: closed
before a snoop or a wait start, open (if the CompAck is still expected)
before an answer or an expiry. The expiry reaches the flag a cycle late, so
a CompAck with no lane wait also finds the expiry shown in its own cycle.
The take (``compack_in_phase``) needs 49 compares of 7 bits with the
CompAck's TxnID and the select of the flag, and no per-entry counter. Any
CompAck outside its phase is refused and logged as UNEXP_RSP, and the
entry keeps waiting.

A CompAck of the phase may still wait in the lane when the owner's answer
is in. So that the completion sees it before it decides what R gets, the
module holds the snoop engine's done pick of the entry (``trk_done_hold``)
while the lane wait exceeds the age of the entry's answer or expiry event,
that is while the lane may still hold a CompAck valid up to the phase's
last cycle. The hold is formed a cycle ahead from the current lane wait,
which the next head never exceeds, and lasts at most six cycles. The
engine itself holds the job in the cycle after its expiry, before the
tracker's hold covers it. A CompAck taken in the forwarding phase whose
job then completes with an answer within its set, without forwarding and
without a timeout, raises the entry's UNEXP_RSP (``unexpected_ack_set``),
which names the data target and the entry and carries the CompAck's
opcode and TxnID. The completion sends that data target nothing more.

The checker ``mhn_tracker_wait_sva`` compares the flag with its rule, and
``mhn_tracker_phase_sva`` builds the phase of every entry from the port
events (the snoop's TgtID at ``m_snp``, the answers at the ports and the
expiry) and checks every CompAck shown against it, as well as the flag,
the timer at the wait's start, the completion hold and the UNEXP_RSP.

The write data wait starts in the cycle the DBIDResp or CompDBIDResp is
valid at ``m_rsp``, and is judged by the port cycle of the DAT input queue
head, which ``db_din_head`` and ``db_din_age`` give back. With no head
every beat that was valid at the port up to the cycle before has been
shown, so a wait of W cycles expires once W + 1 cycles have passed. With a
head it expires once the head arrived after the deadline, since the queue
keeps arrival order. In the expiry cycle the tracker raises
``trk_din_hold`` and the data buffer shows no flit, so a late beat at the
head is shown one cycle later, when its node is already in the quarantine
view, and is logged as QUARANTINED. The hold ORs the write data expiries of
all entries but the one the CompAck lane names, and gates that entry's
expiry with the CompAck take last, because the take is the deepest input of
the hold.

The write data input refuses every beat whose source is in the quarantine
view, as the CompAck input does. A beat of another wait of the node, held
back by a write data expiry or shown in the first cycle of a quarantine, is
then logged as QUARANTINED, and the quarantine alone ends
that wait. A take in that cycle would otherwise complete a write that the
quarantine cancels in the same cycle.

The expiry compare is made a cycle ahead, so the hold is a select and an
OR of 128 flops. Each entry keeps three flags, each the compare of its next
timer value with the next cycle's deadline for one head the queue can show
then:

=========  ==========================================  ===================
flag       head in the next cycle                      head age then
=========  ==========================================  ===================
kept       the same head (no pop)                      age + 1
moved      the flit behind it, or a new flit, after a  behind age + 1
           pop or into an empty queue
empty      none                                        (deadline W + 1)
=========  ==========================================  ===================

The data buffer gives the age of the flit behind the head from a flop
(``db_din_behind_age``, zero when there is none, so a new flit comes out
with age 1). In the next cycle the tracker picks the flag from
``db_din_head`` and from the head and pop (``db_din_valid``) it registered,
which gives exactly the expiries of the compare made in that cycle. Both
ages saturate at 4,096 and the timer at 4,095, and the compare limit is
raised to 4,096 from 4,095 up, so the saturated cases agree as well. The
flags are formed with the WDATA_TIMEOUT of their own cycle. In the cycle
after a register write changes it, no write data wait expires and the queue
is held. The held queue keeps its head, so the next cycle judges every wait
with the new value and expires the ones the old form expired a cycle
earlier. The specification allows an expiry in cycle s + W + 1 or later,
and no beat is shown in between. The checker ``mhn_tracker_in_sva``
compares the expiries with the compare in the cycle in every other cycle
(``a_expiry_matches_compare``).

The timer of a write data wait runs while the entry expects write data and
has no queued response (``write_data_timed`` in ``mhn_tracker_in``), and it
restarts from zero whenever a response is queued. A running wait is never
restarted, because no flow queues a response for an entry between its
DBIDResp or CompDBIDResp leaving and its write data wait ending:

* At L4 a write queues only its own DBIDResp or CompDBIDResp, and an
  atomic queues nothing. The timer is held at zero until that response is
  taken, which is right, since the wait starts when it is valid at
  ``m_rsp``. An atomic's DBIDResp is queued when it gets its operand slot,
  and its timer is masked by ``atomic_slot_wanted`` until then.
* A requester quarantined by L4 gets Comp NDERR at L4, and that L4 starts
  no write data wait.
* The completion table queues a response only for the dataless classes
  (CL_MRU_DL, CL_CU, CL_MU, CL_CSPS, CL_MI, CL_EVICT). The write, stash
  write and atomic classes queue none at snoop completion.
* Follow-ups with ``MHN_FU_POSTED``, ``MHN_FU_B`` and the CompAck condition
  wait for ``writes_settled``, which requires the write data wait to have
  ended. ``MHN_FU_NOW`` follow-ups are StashDone for the StashOnceSep
  requests, which expect no write data, and R's Comp of a pulled write after
  the stashee's CompData, which follows the second lookup, and that lookup
  waits until R's data is in.
* The stashee's Comp NDERR of a pull whose second lookup finds it
  quarantined comes after the same lookup, so R's data is in.

``a_wait_not_restarted`` in the pacing checker asserts this for every
entry in every cycle.

Write data pacing
~~~~~~~~~~~~~~~~~

``mhn_tracker_pace`` holds a queued DBIDResp or CompDBIDResp out of the
response pick while the write beats owed would exceed ``MHN_WD_BUDGET``
(8). An entry owes two beats (one for an atomic), less those it has taken,
from the cycle after its DBIDResp was taken by the RSP arbiter until its
write data wait ends. An adder tree sums the owed beats of all 128 entries
from registered state, and the sum is registered, so the pick in a cycle
sees the sum of the cycle before plus the beats of the DBIDResp taken in
that cycle (``taken_beats_reg``). The pick's mask therefore comes from
registers only.

The count is conservative. A beat stops being owed two cycles after the
tracker takes it, and the tracker takes it at least one cycle after it was
valid at ``s_dat``, while the specification counts it until the port cycle.
A DBIDResp is counted one cycle before it is valid at ``m_rsp``. The slice's
count is therefore never below the count at the ports, which the reference
model checks. A write holds its budget for a round trip from the
DBIDResp pick through the requester to the tracker's take and the two
cycles of the count, about seven cycles with the testbench's one-cycle
links. Four writes in flight then allow about 8/7 beats a cycle, more than
the link brings. That figure is worked out from the pipeline, not measured.
``contain_write_burst`` prints the measured write beats a cycle.

A DBIDResp whose entry no longer expects write data (its requester was
quarantined after the response was queued) owes nothing and is not held.
``a_owed_within_budget`` asserts that the registered sum never exceeds the
budget.

Held responses leave oldest first through an order queue of 16 tracker
indices. A response that opens a write data wait is pushed in the cycle
after it is queued, found as a rising bit of the queued vector. At most two
rise in one cycle (one at L4 and one at an atomic's slot), and the lowest
and highest rising bits are found with prefix ORs as in the front end's
free-entry pick, the lower one pushed first. Only the head may enter the
response pick, and only with room for its beats. The head is popped when
the RSP arbiter takes it, or when its entry no longer has such a response
queued. ``data_held`` is the queue count plus the pushes of the cycle, so a
lookup at L4 sees every response queued before it. ``mhn_tracker_reserve``
adds the atomics that hold a claim but no slot yet (``slot_waiting_reg``)
and raises ``trk_pe_pace_short`` at four, and the engine then retries a
write, copy-back or atomic with AllowRetry 1. With two credited requests
at most six responses wait (``a_order_bound``).

Serving only the head costs nothing while no response is held, because the
head is popped in the cycle it is taken and the next one may go in the
following cycle. It does cost a held response's followers their place,
which is the point: a newer write with room can no longer pass an older one
that needs two beats.

Write beat opcodes
~~~~~~~~~~~~~~~~~~

``mhn_tracker_in`` takes a write beat only when its opcode is one the
entry's request allows, from the ``copy_back`` and ``cancel_allowed``
attributes of its record: CopyBackWrData when ``copy_back`` is set, else
NonCopyBackWrData, or WriteDataCancel with ``cancel_allowed``. Any other
beat is not taken, so ``trk_din_take`` stays low and the data buffer logs it
as UNEXP_DAT, as it does a beat no entry expects. The entry's beat bits and
its write data timer are left as they were. The check sits in front of the
DataID and disagreement checks below, so a beat with a wrong opcode is
never compared with the other beat. An atomic is checked the same way, and
also takes only the beat that holds its operand.

Write beats that disagree
~~~~~~~~~~~~~~~~~~~~~~~~~

``mhn_tracker_in`` keeps the opcode and Resp of each entry's first write
beat. A second beat whose opcode differs, or a CopyBackWrData beat whose
Resp differs, ends the write as a cancelled one: the entry sees a last beat
that writes nothing (``write_data_write`` low, no dirty claim), and
``trk_din_take`` stays low, so the data buffer logs the beat as UNEXP_DAT.
The first beat stays in the hold store unused, as after a timeout, so
nothing of either beat reaches the line.

Request record
~~~~~~~~~~~~~~

``mhn_tracker_record`` keeps the request record of every entry: line
address, opcode, requester node, TxnID and slot, the stash target fields,
the atomic offset and size, the opcode of a pull's second lookup and the
stashee's TxnID of a pull. Its reads also give the data target of the entry
(the stashee while a pull is served, otherwise the requester). At allocation
the opcode is decoded once into attribute bits, which the other modules use
instead of the opcode:

==================  ==============================================
attribute           set for
==================  ==============================================
is_atomic           every atomic request
atomic_data         AtomicLoad, AtomicSwap and AtomicCompare
write_unique_full   WriteUniqueFull and WriteUniqueFullStash
full_stash          WriteUniqueFullStash
copy_back           WriteBack*, WriteCleanFull, WriteEvictFull and
                    WriteEvictOrEvict (CopyBackWrData)
cancel_allowed      WriteNoSnpPtl, WriteUniquePtl and
                    WriteUniquePtlStash (WriteDataCancel allowed)
==================  ==============================================

Back-invalidation and sweep entries have none of them set.

The record is stored as one word per entry in the layout of the read port
word (``mhn_tracker_record.vh``), except that the stored word keeps the
stashee node and the TxnID of a pull's answer where the port word has the
data target. A read forms the data target from the entry's pull flag. All
writes of an entry go through one update function, which a registered read
also applies to the entry it reads, so a read taken a cycle ahead sees the
writes of that cycle.

Three fields and the attribute bits leave the record for every entry at
once:

===================  ========  ===================================================
output               user      use
===================  ========  ===================================================
``addr_flat``        cam       per-entry compare with the request, victim,
                               lookup, check, post and write error addresses and
                               the pinned set, all 128 entries at once
``slot_flat``        in        per-entry slot decode for quarantined waits and
                               timer expiry, all entries at once
``stash_slot_flat``  in        as ``slot_flat``, for pulls
attribute bits       action,   per-entry state updates, and single bits that
                     reply,    ``in`` and ``out`` pick at the write data, L4,
                     wait,     check and memory read indices
                     pace,
                     in, out
===================  ========  ===================================================

None of them feeds only index-picked selects, so all stay flat. The attribute
bits are 768 flops in all, and their picks are one bit wide.

Every other use reads the record through a read port. The record first had
14 of them, each a 128-to-1 select of the whole 133-bit word. The table
gives each port's index, whether that index is known a cycle before the
read, and what its user does with the word.

============  ===========================  =====  ========  =================================
port          index                        ahead  user      fields used
============  ===========================  =====  ========  =================================
replay        ``replay_index_reg``         yes    front     address of a replayed lookup
l3            ``l3_trk_reg``               yes    front     address for the L3 compare,
                                                            opcodes and slots into L4,
                                                            and the L4 word
l4            ``l4_trk_reg``               yes    front,    stash slot and LPID, data target
                                                  out       of a forwarding snoop
snoop         L4 index or back-            no     out       address, opcode, TxnID
              invalidation grant
check         ``check_pick_index``         no     out       address, data target, opcode and
                                                            TxnID, kept in flops for the
                                                            check a cycle later
memory read   L4 index or staged check     no     out       address, data target, opcode,
                                                            TxnID
memory write  memory write grant           no     out       address
post          ``memory_write_post_reg``    no     out       opcode and TxnID of a post
data send     data send grant              no     out       data target
response      response grant               no     out       requester, data target,
                                                            stash group
atomic        atomic slot grant            no     out       opcode, offset, size
compack       TxnID of the CompAck         no     in,       address, opcode, TxnID,
                                                  fault     data target node
write data    TxnID of the DAT flit        no     in        requester, atomic beat
fault         fault grant                  no     fault     address, opcode, requester
                                                            node and TxnID, data target
                                                            node
write error   ``write_error_trk_reg``      yes    tracker   address for the CAM
============  ===========================  =====  ========  =================================

Every user picks one entry by its index. We have restructured the ports as
follows:

* The replay and L3 words are read a cycle ahead into registers, at the
  next values of ``replay_index_reg`` and ``l3_trk_reg`` that
  ``mhn_tracker_front`` exports (``replay_index_next`` and
  ``l3_index_next``), with the writes of that cycle applied. The replay read
  keeps only the address (42 flops) and the L3 read the whole word (133
  flops). The checker ``mhn_tracker_record_sva`` compares both registers
  with the stored word at the index of their cycle.
* The L4 port is the L3 register taken into a register (133 flops) with the
  writes of that cycle applied, because ``l4_trk_reg`` is always the
  ``l3_trk_reg`` of the cycle before (``a_l4_follows_l3``).
* The memory read index is either the L4 index or the staged check entry,
  so the memory read takes its fields from the L4 read or from the check
  fields registered at the pick, and has no port of its own.
* The check port reads at the check pick, a cycle before the check, into
  ``check_addr_reg``, ``check_target_nid_reg`` and
  ``check_target_txn_reg``. The address of a valid entry never changes.
  The data target changes only with the pull flag or a pull's TxnID, and no
  entry that can send a cut-through read from its check sees either change
  in its pick cycle (a StashOnce reads nothing before its pull, and a
  pulled write never cuts through). The checker asserts both
  (``a_check_addr_held``, ``a_check_target_held``).
* The write error address is read a cycle ahead, at the memory interface's
  error index while its error is valid, into a 42-bit register.
* The post port reads the opcode and TxnID of a posted write a cycle after
  its pick, at the grant index held in ``memory_write_post_reg``, so the
  memory write pick drives no multiplexer for them. The memory interface
  enters the post in its table in that cycle.
* Every combinational read gives only the fields its user takes. The
  snoop, check, memory write, data send, response and atomic reads serve
  ``mhn_tracker_out`` (16 to 84 bits instead of 133), the post read 19
  bits to the memory interface, the CompAck read 72 bits to
  ``mhn_tracker_in`` and ``mhn_tracker_fault``, the write data read 12 bits
  (requester and the atomic operand beat) and the fault read 83 bits. The split flow maps the record alone, where an unused output bit
  still costs its 128-to-1 multiplexer.

This leaves 10 combinational ports, none of them the whole word, and four
registered reads (replay, L3, L4 and write error). The remaining ports stay
combinational for these reasons:

* The arbiter grants (snoop, check, memory write, data send, response,
  atomic slot and fault) are picked in the cycle they are read. Reading a
  stage ahead means picking a cycle earlier, which adds a cycle from the
  entry's state change to its flit on every one of these paths, and the
  grant would clear its request a cycle late.
* The CompAck and write data indices are the TxnIDs of flits at the
  inputs, so a read a stage ahead would hold every CompAck and write data
  beat a cycle longer.

With 12 reads of the stored words a cycle the record cannot sit in a
fakeregfile_128x64 (1R1W), which gives one read a cycle, so it stays in
flops.

The record's cell counts before and after these changes are below. The
generic count is from ``make synth-generic UNIT=mhn_tracker_record``
(Yosys ``synth -flatten -noabc -noshare`` as in ``make synth-unit``). The
mapped count, area and worst setup slack at 2.5 ns are from
``make synth-unit UNIT=mhn_tracker_record UNIT_ABC=quick``, which times the
unit alone.

==========================================  ========  ========  ==========  =====
version                                     generic   mapped    area um2    slack
                                                                            (ps)
==========================================  ========  ========  ==========  =====
14 combinational ports                      274,476   528,875   54,379.5    510.3
L4 read taken from the L3 read              258,389   504,386   52,255.6    376.0
memory read from the L4 and check reads     241,498   468,296   48,973.7    426.6
write error address read a cycle ahead      230,321   447,711   46,389.5    366.4
field reads for ``mhn_tracker_out``         162,122   318,088   34,811.1    417.4
the same, with later changes to the record  162,757   not run   not run     not run
replay, L3, CompAck, write data and fault   125,975   not run   not run     not run
==========================================  ========  ========  ==========  =====

After the changes, the worst path of the unit runs from ``l3_index`` to the
data target in ``l3_record`` (from ``check_index`` in the second version),
because a read selects the entry before its pull flag. These paths run from
a unit input to a unit output, so their slack is what is left after the
input and output budgets of ``make synth-unit`` (30% of the cycle each).
The L3 path is the same logic in every version after the first change, yet
its slack was 376.0, 366.4 and 417.4 ps in the three runs where it was the
worst. The L3 fields now leave registers, and the last two rows were counted
only (``make synth-generic``), not mapped or timed.

Lookup pipeline
---------------

Cycles count from the cycle the REQ flit is valid at the port.

=====  ==============================================================
stage  work
=====  ==============================================================
L0     flit captured into the ingress register
L1     checks, node lookup, CAM compare, free entry, lookup launched
L2     entry written, filter row read, write-queue forwarding
L3     hit, way, owner, victim and pinned ways resolved
L4     protocol decision, filter update queued, snoop, memory read or
       response issued, back-invalidation entry written
L5     AXI AR register
=====  ==============================================================

A lookup enters L1 only when no older lookup to the same set is in L2, L3
or L4. Each update leaves L4 as a whole set row into the eight-entry write
queue, and L2 forwards the newest queued row for its set. These are the only
stall and bypass between lookups. Queue room, the release sweep and its
hand-off buffer add the holds described below. Tracker replays win L1 over
new requests. The tracker picks a replay one cycle before it launches and
keeps the pick in a register, because the 128-entry pick and the address
read behind it would leave the filter no time for ``sf_lk_ready`` and its RAM
address in the same cycle. A registered pick launches only while its entry
still waits for a replay, so a new chain head reaches L1 one cycle after it
becomes head at the earliest.

The filter row holds, per way, a 27-bit tag, a valid bit, 16 presence bits,
an owner valid bit and a 4-bit owner slot, plus the set's pseudo-LRU bits.
The bank is PA[11:9] ^ PA[14:12] ^ PA[17:15] ^ PA[20:18] and the row is
PA[20:12]. Replacement takes an invalid way, else the pseudo-LRU way that is
not pinned.

Filter banks and write queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each bank does one read or one write a cycle, and all banks share one write
data bus. The L1 lookup reads its bank first. The write queue then drains
one row to a bank that L1 does not read. We pick two drain candidates in
different banks from registered state, and the second drains only when L1
reads the bank of the first. The L1 decision therefore steers only the bank
enables, the RAM address select and the last data select.

A lookup is admitted only when the queue has room for the update of every
lookup in flight: queued rows plus lookups in L2 to L4 must be fewer than
eight. Each of those lookups may queue a row at L4, so a rule on a full
queue alone would overflow it. The room term uses only registers, and the
same-set compares against ``trk_lk_addr`` run in parallel with it.

Release sweep
~~~~~~~~~~~~~

The release sweep takes no lookup slot. It visits the sets in order, one at
a time, and reads and rewrites a set in cycles that lookups and the queue
leave free:

* it holds its set and the next one, so no lookup to them enters L1;
* it reads the set once no lookup to it is in L2 to L4, no queued row for
  it waits, no drain candidate sits in its bank and L1 does not read that
  bank;
* a row that changes is written back in a cycle in which L1 does not read
  the bank and the queue either does not drain or has room for two more
  rows beyond every lookup in flight, so that delaying one drain cannot
  stall the next lookup;
* a set with owned lines loads them into the hand-off buffer, and the
  sweep reads its next set only once that buffer is empty and the tracker
  keeps an entry for every line of a set (``trk_pz_batch_room``).

Holding the next set lets its same-set check finish while the current set
is processed. An access that waits 31 cycles for its bank or the write bus
becomes urgent. Lookups to its bank are then held and the queue yields the
write bus, so the sweep progresses under any lookup stream. A read that
waits for a queued row of its set counts the cycles in which L1 reads the
bank, because only those keep the row from draining. The unit test checks
that lookups spread over all banks are never held that way.

The tracker takes a line from the hand-off buffer only in a cycle without a
lookup in L4 and with two free entries outside the credited reserve
(``trk_pz_room``). The sweep reads a set only while the tracker keeps an
entry for each of its lines (``trk_pz_batch_room``), so that room is there
for every line. The buffer counts the cycles with room from its load, and
once it has counted 31 it holds every lookup in L1 until its last line is
taken. The lookups in L2 to L4 leave within three cycles, and then a line
is taken in every cycle, so a set's lines all leave within 31 + 4 + 12 =
47 cycles of the load (``a_handoff_set_bound``, with ``a_sweep_room_taken``
still allowing 35 refused cycles in a row). Without room the buffer counts
nothing and holds no lookup. A set waiting for the tracker's entries is not
held either.

Every wait of the sweep thus ends. An urgent access waits only for the
lookups already in L2 to L4 and for the rows its bank already has in the
queue, because no new lookup reads that bank. A refused line waits only for
the lookups in L2 to L4, because its entries are kept.

We add these waits up, from the RTL and not from a run, for a lookup stream
that reads only the bank of the set being swept, in every cycle it may. A
set then waits up to four cycles for its same-set check, 31 counted cycles
before it turns urgent, up to eight cycles for the queue to drain (it holds
at most eight rows, and one drains in every cycle while lookups to the bank
are held), and two cycles to be read. A changed set waits another 31 cycles
before its write turns urgent and two cycles to be written. That is up to
45 cycles for a set that does not change and 78 for one that does, so
184,320 to 319,488 cycles for the 4,096 sets. A set with owned lines adds
up to 47 cycles before the tracker has taken them, and the next set then
waits for the B responses of their poisoned writes, since it is read only
once the sweep holds no entry. The first set waits until the tracker has
freed the kept entries. The specification states this derived bound. The 31-cycle guards make it finite.
Without owned lines a shorter bound would need the sweep's bank within a
cycle or two of asking, which a stream of lookups to that bank does not
leave unless the sweep takes lookup slots.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - traffic during the sweep (``make unit-snoop_filter``, seed 1)
     - sweep length in cycles
   * - lookups in 70% of cycles, mostly to 24 sets
     - 9,379 to 9,770
   * - a lookup in every cycle over all sets
     - 11,904
   * - a lookup in every cycle to one bank
     - 28,484
   * - a lookup in every cycle to one bank, one in ten updating
     - 33,019
   * - a lookup in every cycle to the bank of the set being swept, one in
       ten updating
     - 144,771
   * - a lookup offered in every cycle over all sets, 693 owned lines, a
       tracker that takes a line only without a lookup in L4
     - 26,868

Every case is inside the derived bound. The stream that follows the sweep's
bank gives 35 cycles a set, because few of its sets change. In the last
case the longest refusal of a line was 34 cycles, and the longest time a
set's lines waited in the hand-off buffer was 46 cycles, one below the
checked 47. The bench's tracker always has entries for the sweep, so these
figures leave out the wait for the kept entries.

The sweep moves its set register on as soon as it has written a set, but
holds the next set only once the hand-off buffer is empty. The wait for the
tracker to take a set's owned lines therefore passes while the register
already names the next set, and that set is not held meanwhile, so lookups
may reach it. A set is timed from the first cycle the sweep holds it, and the
hand-off counts against the set whose lines it carries.

Snoop engine modules
--------------------

``mhn_snoop_engine`` joins the answer decode of both lanes, the timer
settling and the modules below by name.

======================  =====================================================
module                  job
======================  =====================================================
mhn_se_rsp_queue        snoop-response queue, its credits and arrival cycles
mhn_se_source           source lookup of an answer, one-hot and as a slot
mhn_se_check            allowed-answer sets against the answer class
mhn_se_jobs             job state, per-target bits, send and done picks,
                        the merged outcome
mhn_se_job_read         answer record (classes, owner and stash fields) and
                        the RSP and DAT read ports
mhn_se_class            snoop opcode to answer class, used at issue
mhn_se_expiry           the timer head's job state and fault record, read
                        a cycle ahead
mhn_se_build_fields     flit fields of the job in the send build stage
mhn_se_send             SNP output, its credits and the build stage
mhn_se_timer            timeout queue in send order, head prefetch
mhn_se_faults           fault classes and records, both fault queues and
                        ports
mhn_se_fault_queue      one fault queue with up to three writes a cycle
mhn_se_table_read       multiplexer tree of a table held in flops
======================  =====================================================

Internal interfaces
-------------------

Every signal is named after the unit that drives it (``ing_``, ``trk_``,
``sf_``, ``se_``, ``db_``, ``mi_``, ``at_``, ``er_``). All are synchronous
to ``clk``. "Pulse" means high for exactly one cycle per event.

Ingress to tracker
~~~~~~~~~~~~~~~~~~

``ing_req_valid`` and ``ing_req`` (the checked request record, layout
``MHN_RQ_*``) stay stable until the tracker answers with ``trk_req_accept``
or ``trk_req_retry`` in the same cycle. Neither answer means the request
holds in the ingress register. The tracker never gives both. Both answers
depend only on the request and on registered tracker state.

A rejected request never reaches the tracker. The ingress sends its Comp
NDERR, its RetryAck and its PCrdGrant flits through ``ing_rsp_valid`` /
``trk_ing_rsp_ready`` into the RSP output arbiter.

``ing_pcrd_reserve`` counts granted credits whose request has not arrived,
plus one while any slot is owed a credit, and ``ing_pcrd_next`` is that
one, so the tracker can tell the grants from the next one (see Tracker
modules for the reserve). A credited request is accepted whenever two
entries are free, which the reserve guarantees. ``trk_free_count`` is the
registered number of free entries. ``trk_pcrd_release`` pulses when the
entry of a credited request releases its line, which ends that grant's
count against the limit of two, so at most two credited entries are in the
tracker. The entry keeps its credited bit until the release, and the report
is a bit of its own that outlives the entry, which may retire and be
allocated again before the report is taken. The credit release pick and the
pick of back-invalidation and sweep line clears are registered a cycle
ahead of their grants, and a held pick is granted only while it is still
asked for. ``trk_owe_valid`` and ``trk_owe_slot`` report a RetryAck the
tracker sent.
``trk_ing_rsp_sent`` pulses in the cycle a
flit taken from ``ing_rsp_flit`` is valid at ``m_rsp``, so the ingress
starts a credit timeout when its PCrdGrant is on the port.

Lookup and filter update
~~~~~~~~~~~~~~~~~~~~~~~~

``trk_lk_valid`` / ``sf_lk_ready`` is a valid-ready handshake in L1.
``sf_lk_ready`` depends only on ``trk_lk_addr`` and filter state. Besides
the same-set rule and queue room, it is low for a set the release sweep
holds and for a line waiting in the hand-off buffer. The result
``sf_res_*`` is valid in L4, three cycles after the handshake, for the
tracker entry ``sf_res_trk``. ``sf_res_presence`` has quarantined slots
masked out. Every update the tracker builds starts from that masked
presence, so a filter write at L4 keeps no bit of a quarantined slot. That
is the rule of the specification, under which the filter covers only the
holders that are not quarantined. The testbench top checks it at every
lookup against the node models. When the owner is quarantined, ``sf_res_owner_valid`` is low,
``sf_res_owner_quar`` is high and ``sf_res_owner`` names the slot.

For a miss, ``sf_res_way`` is the way a new line would take,
``sf_res_alloc_ok`` says such a way exists, and ``sf_res_victim_*`` describe
the valid line held there. A tracker that writes a new line into that way,
or frees it for a stash, owns the back-invalidation of the victim.
``sf_res_victim_presence`` has quarantined slots masked out, so the
back-invalidation never snoops a quarantined owner.
``sf_res_victim_owner_valid`` still names such an owner, and
``sf_res_victim_owner_quar`` is high with it. The back-invalidation entry
then posts the line with every poison bit set and logs OWNER_LOST against
that owner, as a lookup that finds the owner does.

``trk_upd_*`` may be high only in a cycle with ``sf_res_valid``. It writes
the way ``sf_res_way`` of the set of ``sf_res_addr``: presence, owner, and
``trk_upd_line_valid`` (low frees the way). No update means the filter is
unchanged.

``sf_pin_set`` is the set in L2. ``trk_pin_ways`` answers in the same cycle
with the ways of that set held by chain heads that finished their lookup.
The ways of the entry whose lookup is in L2 are left out, so a lookup is
never kept from the way its own entry holds.

A stash offer holds one way from its first lookup to its end. When its line
is in the filter it holds the line's way, also after a WriteUnique*Stash
takes the line out. When the line is absent, the first lookup takes
``sf_res_way`` as a read would. A valid victim there gets its
back-invalidation entry, and the tracker frees the way with an update whose
``trk_upd_line_valid`` is low. With no entry for the victim an offer with
AllowRetry 1 is retried, as ``pe_retry`` does for a read. ``trk_held_valid`` and
``trk_held_way`` answer with ``trk_pin_ways`` for the pull's second lookup,
and the filter gives that way to a miss instead of a replacement pick. The
held way is invalid then, so the pull never takes a victim or a second way.

``sf_pz_valid`` / ``trk_pz_ready`` hands over a line found by the release
sweep whose owner was the released node (``sf_pz_slot``), so the tracker can
write it to memory with every poison bit set. The filter logs OWNER_LOST
for that line on its own fault port (``sf_flt_valid`` / ``sf_flt``, source
node from ``er_node_nid``, no tracker index) in the cycle after the
handshake. It holds any lookup of a line still waiting in its hand-off
buffer until the tracker has taken it, because such a lookup could read
memory ahead of the poisoned write. Once taken, the line sits in the
tracker's CAM as a queued poisoned write, and later reads of it wait behind
that write like behind any posted write.

Snoop jobs
~~~~~~~~~~

``trk_snp_valid`` is a pulse with one job: one snoop opcode for every slot
in ``trk_snp_targets``, the line address, the forwarding fields, the
request's opcode and TxnID (for timeout records), and the presence and
owner recorded at issue for checking answers. Two exceptions to the single
opcode: a ReadOnceMakeInvalid job carries SnpMakeInvalid and the engine
sends SnpUnique to the recorded owner, and a WriteUnique*Stash job may add
one stash target (``trk_snp_stash*``) that gets the offer snoop. A tracker
index has at most one job outstanding. A forwarding job (``trk_snp_fwd``)
has exactly one target, the owner. The engine needs no backpressure because
it keeps a table per tracker index.

``se_done_valid`` pulses once per job, when every target has answered or
timed out, with the merged outcome:

====================  ======================================================
signal                meaning
====================  ======================================================
se_done_data          a whole line of snoop data is in the tracker's line
se_done_dirty         that data came with PassDirty from the owner
se_done_fwded         the owner sent CompData to the requester
se_done_fwd_state     the state the owner gave the requester
se_done_pull          the stashee asked for the data (allowed pulls only)
se_done_pull_txn      the TxnID the stashee gave for its data
se_done_timeout       at least one target timed out
se_done_owner_lost    the owner timed out, so its dirty data is lost
====================  ======================================================

RSP input
~~~~~~~~~

RSP input has two lanes. The acknowledgement lane is owned by
``mhn_ack_lane``, which keeps its input queue and credits and shows each
CompAck once on ``ack_rin_valid`` / ``ack_rin_flit``. ``ack_rin_wait`` is
the number of cycles the head waited in the queue (zero with no head), so a
flit shown in cycle *c* was valid at the port in cycle *c* - 1 -
``ack_rin_wait``. The tracker raises
``trk_rin_take`` in the same cycle for a CompAck it accepts and logs every
CompAck it refuses: UNKNOWN_SRC when the SrcID matches no valid slot of the
node table, QUARANTINED when it matches a quarantined slot, DUP_COMPACK when
the entry already has its CompAck, and UNEXP_RSP otherwise. The lane logs any other opcode as WRONG_LANE on its own
fault port. The snoop engine owns the snoop-response lane, its queue and
its credits, takes one answer a cycle, and logs a CompAck or an unknown
opcode on that lane as WRONG_LANE. Neither lane grants a credit before
``sf_init_done``. Both queues have as many slots as their lane has credits,
and the acknowledgement lane drains one flit every cycle, because neither
the tracker nor the lane ever holds a flit back.

The lane check comes first, so a flit on the wrong lane gets that record
whatever its source. Each snoop answer then gets one record per fault it
shows. Only one pair can occur together, an answer outside its set that
also carries a DataPull it may not carry, and its BAD_DATAPULL goes to the
engine's second fault port (``se_flt2``), which is written only together
with the first.

Snoop timeouts
~~~~~~~~~~~~~~

The engine keeps one timer entry per sent snoop in send order, and every
snoop has the same timeout, so entries expire in send order and only the
oldest entry is compared. Answers are judged by their port cycle against
the deadline of their own snoop. Each flit in the snoop-response queue
carries the cycle it arrived in. The queue head is shown only when it met
the oldest entry's deadline, or when no entry is left that expired before
the head arrived. Until then the head waits and the expired entries ahead
of it are settled, one a cycle. An expired entry whose snoop was already
answered leaves at once, so only an unanswered snoop makes an answer wait.
A snoop of that answer whose deadline passed before the answer arrived has
then timed out, so its answer finds the node quarantined.

Snoop data reaches the engine from the DAT input queue in the data buffer.
``db_din_head`` says the queue holds a flit, and ``db_din_age`` (the cycles
since the head was valid at the port) gives back the head's port cycle. The engine raises
``se_din_hold`` while the head is a snoop answer that arrived after the
oldest entry's deadline and that entry has not been settled, and the data
buffer then does not show the head. Write data at the head is not held, so
a beat valid before the expiry cycle is shown in that cycle and taken. The timer keeps the age of its head entry in a flop, computed for both
head candidates before the pop is known, so the hold is one subtract (the
head's age less the beat's) and a compare after the flops. An expired snoop is settled once the queue is empty or its head
arrived after the deadline, since the queue keeps arrival order. A beat that
met the deadline therefore completes the answer however long it waits in
the queue, and a late beat is shown only after its own snoop has timed out.

A quarantined target counts as answered I at once, except the target of a
forwarding snoop that was already sent. That snoop stays open until its
answer, which is taken like any other, or its timeout.

The engine shows the expiry of a forwarding snoop to the tracker a cycle
after its expiry cycle (``se_fwd_expiry_valid``, ``se_fwd_expiry_trk``),
and leaves out of the done pick every job in ``trk_done_hold`` and the
job of that expiry in that cycle (see Tracker modules).

The send pick reads the unsent targets of each job, which already leave out
the targets quarantined a cycle before, so the pick does not wait for the
quarantine view of its own cycle. A target quarantined in the pick cycle
itself can still win. Its snoop is then dropped in the build stage, its SNP
credit is given back and no timer entry is pushed, while the job counts the
target as answered I as before.

Job table storage
~~~~~~~~~~~~~~~~~

The job table in ``mhn_se_jobs`` keeps one job per tracker index. Four
stages read it at their own index in the same cycle, and each gets a read
port of its own:

.. list-table::
   :header-rows: 1
   :widths: 14 22 30 34

   * - reader
     - index
     - fields
     - storage
   * - RSP answer
     - TxnID of the queue head
     - address, answer classes, stash and owner fields, DoNotDataPull,
       per-target sent, waiting, half and presence bits
     - flops, one 128-to-1 read
   * - DAT answer
     - TxnID of the data buffer's head
     - the same, plus the first data beat's header
     - flops, one 128-to-1 read
   * - timer
     - next head of the timeout queue
     - issue sequence number, active, forwarding and waiting bits
     - flops, one 128-to-1 read a cycle ahead
   * - timer record
     - next head of the timeout queue
     - request opcode, request TxnID and address for the timeout record
     - one ``fakeregfile_128x64`` read a cycle ahead
   * - flit build
     - job won by the send pick
     - address, opcodes, stash and owner fields, forwarding and StashLPID
       fields
     - two ``fakeregfile_128x64`` read in the pick cycle
   * - send pick
     - job won by the send pick
     - unsent targets
     - flops, one 128-to-1 read

The RSP and DAT answers learn their index only in the cycle the answer is
shown, and the DAT head belongs to the data buffer, so their fields stay in
flops with an explicit multiplexer tree each. The per-target bit vectors
change every cycle and stay in flops too.

The timer port (``mhn_se_expiry``) reads the job of the next cycle's head
from the registers of this cycle and keeps the result in flops, so the
expiry decision starts from flops and does not wait for a 128-to-1 read and
the sequence subtract. What this cycle changes in that job is registered
beside it and applied to the head in the next cycle:

* a new job for the head's index turns the head stale;
* an RSP answer, the last DAT beat or a timeout of the head's target ends
  its wait;
* a quarantine of the head's target ends its wait, unless the job is a
  forwarding snoop.

These are all the changes a job's waiting bit, sequence number or active
bit can take, so the corrected values equal a read of the head's job in its
own cycle. The expiry therefore falls in the same cycle as with a direct
read. The bound checker compares the two in every cycle the queue holds an
entry: the current bit always (``a_head_current_read``), and the waiting
and forwarding bits and the active bit together with the waiting bit while
the head is current, the only time the expiry uses them
(``a_head_waiting_read``, ``a_head_active_read`` and ``a_head_fwd_read``).
A job done in the cycle before keeps its prefetched active bit, which is
harmless because its waiting bits were all clear. The record for the fault
is read from a RAM at the index of the next head, and a head that is not
stale was pushed at least two cycles after its job was written, so that
read never meets the write. The flit build stage reads its RAMs with the pick's index, and a
job is never picked in the cycle it is written because it becomes active
only in the next cycle.

Opcode choices are decoded once at issue. The job keeps the answer class
of its snoop opcode and of its stash opcode, one-hot, in place of the
opcodes. The ReadOnceMakeInvalid owner rule is stored as one bit (the
SnpUnique class for the recorded owner), so every reader compares only the
slot with the owner and with the stash target. ``mhn_se_check`` judges the
answer's kind, Resp and FwdState against every class at once, because those
fields arrive with the flit, and the class read from the job only picks the
result. The flit build stage still reads the opcodes from its RAM.

DAT input
~~~~~~~~~

The data buffer owns the DAT input queue and its credits. It shows each
flit once on ``db_din_valid`` / ``db_din_flit``, only in a cycle in which it
can write that line. In the same cycle the tracker may take it as write data
(``trk_din_take``, with ``trk_din_to_alu`` for an atomic operand that must
not enter the line) or the snoop engine may take it as snoop data
(``se_din_take``, with ``se_din_write`` low to drop a contradicted claim).
A flit nobody takes is logged by the data buffer as unexpected.
``db_din_age`` gives the number of cycles since the head was valid at the
port, one for a flit shown in the cycle after, saturating at 4,096. The
queue counts it per slot and keeps the head's count in a register of its
own, so both the snoop engine and the tracker read it from a flop and judge
their deadlines by the cycle the beat was valid at the port (the show cycle
minus ``db_din_age``). The data buffer shows no flit while the snoop engine
raises ``se_din_hold`` (see Snoop timeouts) or the tracker raises
``trk_din_hold`` (see the write data wait).

Requester write data overwrites the bytes it enables. Memory data and copies
fill only bytes that are still invalid. Snoop data also fills only invalid
bytes of a row that the requester, the ALU or an earlier answer wrote, but
it replaces bytes that came only from memory or a copy, because a copy from
a posted line can land before the owner's answer and the owner's dirty data
is newer. A 64-bit chunk's poison bit is set when any source that wrote into
it had it set, and is replaced when one write covers the whole chunk. A
WriteDataCancel beat writes nothing.

The tracker raises ``trk_din_first_beat`` with ``trk_din_take`` for every
beat of a write that is not its last. The data buffer keeps such a beat apart in a
hold store with one row per line (two ``fakeram7_64x256`` by line parity for
the data and one ``fakeram7_128x64`` for the byte enables and poison), so
the line does not change. The write's last beat releases the held beat. The
store is read in the cycle the last beat is shown, the row lands in a
release register in the next cycle, and the release then takes its bank
after merge writes and the two bank holds (see Bank order and wait bounds),
merging by read-modify-write when the row holds other valid bytes. A whole
held beat goes straight in. Reads of the row wait until the release is in
the bank. A WriteDataCancel last beat drops the
held beat. A write that ends without its last beat (a write data timeout or
a quarantined requester) leaves its held beat unused until the line is
allocated again, so nothing of the requester's is written, as the
specification asks. A flit whose line holds a beat is shown only when the
release register will be free, which allows a last beat every other cycle.

Buffer lines and data sends
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``trk_alloc_valid`` pulses when a request entry is allocated and clears the
byte valid and poison bits of its line. ``trk_clear_valid`` clears the line
of a back-invalidation or sweep entry in the same way, in a cycle of its
own choosing, so both kinds of entry can clear a line in one cycle. The two
lines always differ. A back-invalidation sends its snoop only after its
line is cleared.

A clear takes effect at the clock edge, and the bank order does not look at
it. A fill or a held beat's release of the line may still go in the cycle of
the clear. It then writes its bank or the fill store, and the clear resets
the row's valid, poison, ownership and copy bits and its parked bit in the
same edge, because the clear ranks above every write of those bits
(``a_clear_wins`` checks the row bits). A fill or release
that does not go in that cycle is dropped at the edge. The merge write of a
release that went takes the bank in the next cycle before anything else, so
it lands before any write of the new owner and under clear valid bits. This
keeps the 128-line decode of ``trk_clear_trk`` and ``trk_alloc_trk`` off the
path into the bank order and the read port readies.

``trk_pu_lines`` marks lines of WriteUniqueFull entries whose SnpMakeInvalid
reached an owner, in the cycle the line is posted or, for a pull, in the
cycle its fill would start.
Every 64-bit chunk of such a line that is not fully valid becomes valid and
poisoned, so memory or the stashee gets it poisoned whole. Its data bytes are
left as they are. When R's data of such a write is cancelled or times out,
the line is posted with ``trk_mw_poison_all`` instead, because nothing of
R's is written.

A pull fill writes the bank but sets no byte valid bit. The row bits mark
the row whole instead (``pull_whole_reg``), when the beat goes to its bank
or when its parked beat merges (``pull_parked_reg`` tags the parked row), or
when a copy writes a line flagged in ``trk_pull_lines``. Every decision of
the buffer reads a whole row's bytes as all valid. The fill's poison,
including every chunk of a failed read, merges into the poison that sends,
copies and the ALU read, while ``post_poison_reg`` keeps the poison of the
other writes of the row for ``mi_brd_*``. R's held beat can land on a row
already marked whole, and it sets its valid bits and merges its poison into
both sets. A stale copy mark poisons the same chunks in both sets.
``a_post_poison_mirrors`` checks that both poison sets agree on every row
no pull fill has written, and ``a_pull_fill_keeps_written`` that a pull
fill's stage changes neither the valid bits nor the posted poison of its
row.

``trk_ds_valid`` pulses to send beats
``trk_ds_beats`` of line ``trk_ds_line`` as DAT flits with the given header
(HomeNID is ``home_nid``, DBID is ``trk_ds_trk``, DataID is the beat, every
byte enable set). At most one send per tracker index is outstanding, and
``db_ds_done_valid`` pulses when its last beat has left.

``trk_ds_resp_err`` holds one RespErr for each beat. The tracker keeps a
limit for each beat of an entry. A read that could cut through sets the
limits to the RespErr of each beat's own R beat, so a beat sent from the
buffer carries what it would have carried cut through. Every other memory
read and every new entry set both limits to NDERR. A send then carries the
entry's RespErr on each beat, capped by that beat's limit, so an atomic's
old line, a line merged over partial snoop data, a stash line made whole
and a forward from a posted line carry the entry's RespErr on both beats.

Buffer banks
~~~~~~~~~~~~

The 256 beat rows sit in four single-port 64x256 macros, bank
``{line[0], beat}``. The byte valid and chunk poison bits stay in flops. The
macros have no write mask, so a write that must keep valid bytes it does
not enable reads its row and writes the merged row in the next cycle. That
merge write takes the bank before anything else. A write whose other bytes
are all invalid goes straight in, so a whole beat, a fill of an empty row
and the first write to a fresh line never read.

Every write of the valid and poison bits other than a fill goes with an
operation of its bank, so the bits are written through one port per bank
and one fill port. A row looks only at its own bank's port.

R beats cannot be held back, and a stream of them into partly written rows
of one bank would need two bank cycles per beat. So every R beat is written
in the cycle after it arrives. A beat for an empty row goes straight into its
bank. Any other beat, one whose bank is taken by a merge write, or the first
beat of an atomic's read (see Atomics) is parked in a fill store, one 256x256 macro with a row for every buffer row. Parked
rows are merged into their banks later, one a cycle, picked round-robin
whenever the store and the bank are free. A parked row is not read until
its merge, and a new allocation of the line drops it. The only write it
takes before the merge is a held beat's release, because the merge fills
only the bytes that are still invalid and the release's bytes are newer
than memory's. Reads of a row also wait while a fill for it is in flight.

The DAT output arbiter prefers cut-through beats from the memory interface
(``mi_ct_valid`` / ``db_ct_ready``) and serves buffered sends otherwise. A
buffered send that has waited four cycles wins over cut-through.

Bank order and wait bounds
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every cycle each bank goes to the first of these users that wants it:

#. the merge write of a read-modify-write issued in the previous cycle;
#. the ALU write hold;
#. the buffer read hold;
#. the held beat release;
#. the ALU read hold;
#. the fill stage (a fill whose bank is taken is parked instead);
#. the parked row merge;
#. DAT input and data sends, alternating when both starve;
#. the memory interface read (``mi_brd_*``), the ALU read, the ALU write
   and the copy, in this order.

The fill stage's parked bit leads this order, so it is registered with the
staged beat (``fs_parked_reg``), formed from the next parked state of the
incoming row. The ALU never reads and writes in the same cycle, so the ALU
write's ready ignores the ALU read. ``a_parked_staged`` and
``a_alu_read_or_write`` check both.

An ALU write that is refused its bank holds that bank in the next cycle.
A memory interface read or an ALU read that is refused its bank holds it in
the same way, unless the refusal came from a fill or release still pending
for its row. In a hold cycle only the users above the hold may take the
bank, and a fill for it is parked. A memory interface read takes a bank
under the ALU read hold only with its own hold. Each hold takes its bank
from a flop written in the refusal cycle, which is exact because a refused
request stays unchanged (``a_brd_stable`` and the ALU's port checkers), so
the request ports reach only the end of the bank order. While the ALU read hold is
on, DAT input shows no flit at all, so no release lands behind the one
already in the release register. A refused ALU read, ALU write, memory
interface read or copy also blocks DAT input and sends for one cycle.

The bounds below count the cycles a user is refused. They rest on these
facts:

* A merge write follows a read-modify-write issue of the same bank, and no
  issue goes to a bank in the cycle of its merge write, so a bank never
  has merge writes in two consecutive cycles.
* The ALU issues one write per operation, and at least eight cycles pass
  between two writes because each operation reads its beat first. A held
  ALU write goes in at the first hold cycle without a merge write, so it
  costs a bank at most two cycles of its own (the write and its merge).
* While the release waits, a user below it takes the bank only in a cycle
  where the release is blocked, so the merge writes that block it come
  from the ALU write or from a cycle with one of the row conditions below.
* The fill stage holds the release for one cycle when it carries a beat of
  the release's own row. An entry has at most one memory read in flight,
  so this happens at most once per release.
* ``trk_pu_lines`` does not hold the release. When the release and the
  line mark fall in one cycle, the row bits apply the mark first and the
  release's bytes and poison on top, as if the mark had come a cycle
  earlier.
* A buffer read hold episode ends at the first hold cycle without a merge
  write or ALU hold, and a new one starts only after another blocked
  cycle, so every run of blocked cycles adds at most one read hold cycle.

The release is blocked at most by a merge write or read hold present when
it lands (1 cycle), two ALU writes with their merge writes (4), the fill
stage of its row and the merge write after it (2), and one read hold cycle
after each of these four runs (4). It is therefore blocked for at most 11
cycles and goes in by the twelfth. A third ALU write cannot fall into this
window.

A memory interface read refused for its bank alone is held from the next
cycle. The worst case is a merge write together with a refused ALU write
in the first hold cycle, the ALU write in the second and its merge write in
the third, so the read is taken by the fourth cycle after its first
refusal. A read whose row has a held beat on its way waits for the landing
cycle, the 11 blocked cycles and the cycle of the release, and is then
refused and held as above for at most four more. Its bound is 17 cycles
from the first cycle it is valid. A read of a row with a parked fill also
waits for the merge of that row, which this arbitration does not bound
because R beats take the fill store first.

The ALU read hold ranks below the release and the buffer read hold, so
the two bounds above do not change. An ALU read refused in cycle s holds
its bank from s + 1. In a hold cycle it loses the bank only to a merge
write, to a memory interface read with its own hold, or to the one release
that can still land (DAT input shows nothing from s + 1, so a release shown
at s is the last). A merge write in a hold cycle comes from the refusal
cycle or from that release. A memory interface read gets its own hold only
after a refused cycle, and in a hold cycle that refusal needs a merge write
or the release in front of it. The worst case is therefore a merge write
at s + 1, the held memory interface read at s + 2, the release at s + 3,
its merge write at s + 4 and the held memory interface read again at
s + 5. The ALU read is refused at most six cycles and goes by s + 6. The
ALU issues one read per check or operation, and only while it is idle
otherwise, so the hold never meets the ALU write hold.

The bound checkers ``a_release_progress`` (11 cycles) and ``a_ext_progress``
(17 cycles) check these bounds, and ``a_bwr_progress`` checks that the ALU
write goes in within two cycles of its first refusal. The data buffer unit
testbench (``make unit-data_buffer``) releases held beats while parked rows
of the same bank are merged and while a memory interface read stream uses
that bank.

Line copies
~~~~~~~~~~~

A read served from the newest whole posted line of its address normally
sends that line straight from the posted entry's buffer line. An atomic, a
pulled WriteUnique*Stash and a read holding partial snoop data need the line
in their own buffer line instead, so the tracker asks the data buffer for a
copy (``trk_cp_valid`` with ``trk_cp_src`` and ``trk_cp_dst``, taken only
while ``db_cp_ready`` is high). The copy unit (``mhn_db_copy``) reads a
source row and then fills the invalid bytes of the destination row, one beat
at a time, and pulses ``db_cp_done_valid`` with both lines. A copy fills
like a memory read. Bytes already valid are kept, and a chunk's poison
merges the same way. The tracker treats the copy as the entry's memory read, so the
entry goes on as if memory had answered OK, and it holds the source entry
(``forward_source_busy``) until the done pulse.

A source is whole when its own writes or snoop data filled every byte, or
when it is an atomic whose old line is loaded, because an atomic posts only
a whole old line with its result. A chain of atomics on one line therefore
reads memory once and then passes the line from each posted result to the
next.

When a write of the line fails, ``trk_cp_stale_lines`` marks the lines of
copy-filled entries that are not atomics. The data buffer then poisons every
chunk of those lines that the entry's own data (requester bytes or snoop
data) had not filled whole before the copy, and a copy still running for
such a line poisons those chunks as it writes them. Memory holds poison under
the copied bytes after the rewrite, so a later post or send of the line must
not carry them as good data. An atomic is left alone, because it took its old
line before the B and posts its whole new line, which is the newest write of
the line.

The copy takes a bank only after every other user, and a refused copy
blocks DAT input and sends for a cycle as the external ports do. A copy
write waits while a held beat of its row is being released. One copy
runs at a time, three cycles a beat when its banks are free. A check that
finds the copy unit busy leaves the entry waiting for its next check.

The posted-write check runs in two cycles. The check arbiter picks an entry
and reads its line address and data target (``check_pick_index``), and all
three are registered.
In the next cycle the address is compared with every entry and the read,
forward, copy or persist decision is made from that cycle's state only. An
entry that no longer wants its check is dropped. The staged entry is kept
out of the pick, so a check decides one cycle after its pick and an entry
that waits alone is checked every other cycle.

A read check and an L4 memory read share the read output. When both come in
one cycle the L4 read goes out, and the check keeps its stage while the
arbiter takes no new pick. In the next cycle the held check goes first, and
an L4 read of that cycle is not sent but queued for a check of its own, as a
read blocked at L3 is. So we have:

* a check decides one or two cycles after its pick, and two picks are at
  most two cycles apart;
* the arbiter grants a waiting entry within N - 1 = 127 other picks
  (``rr_arbiter_wait``);
* an entry that keeps wanting its check is therefore decided within
  2 x 128 = 256 cycles of the cycle it starts to want it.

``a_check_wait_bound`` checks the 256 cycles per entry, and
``a_held_check_wins`` checks that no L4 read is sent in the cycle of a held
check.

Memory reads and writes
~~~~~~~~~~~~~~~~~~~~~~~

``trk_mr_valid`` pulses a line read for tracker entry ``trk_mr_trk``. The AR
is registered in the next cycle when no read waits. Waiting reads leave from
an eight-place head queue in flops, one AR a cycle while an ID is free. A
new read that finds the head queue full goes to the read table, a RAM
indexed by tracker with the order of its reads kept beside it, and the table
refills the head queue in the cycle it is written too. Reads take the AR
in the order they arrive. A new read enters the head queue only while the
table is empty, and goes to the AR stage only while nothing waits, because a
new read that passed the table could starve it for as long as new reads
kept the head queue full (``a_read_order`` checks the order). The table
sits on two-port register files, so a new read and the refill share a
cycle. Their rows always differ, because an entry has one memory read at a
time. Every R
beat is written into the entry's line through ``mi_fill_*`` (always taken,
fills invalid bytes only), except the beats of an atomic's failed read.
The fill of a pulled write (``mi_fill_pull``, the line's bit of
``trk_pull_lines``) keeps both beats of a failed read and poisons every
chunk they fill, because the stashee takes the only copy of the line (see
Atomics for how the first beat waits for the last). That poison and the
filled bytes reach the stashee only, never a post.
``mi_fill_err`` is high on a first beat that failed and on a last beat when
either beat failed, and the last beat carries the first beat's RUSER in
``mi_fill_first_poison``. With ``trk_mr_ct`` set, each beat is also offered
as CompData cut-through; a beat the arbiter does not take stays in the line.
``mi_mr_done_valid`` pulses when both beats are in, with the beats that went
out (``mi_mr_done_sent``), the mapped RespErr of the line and of each beat
(``mi_mr_done_beat_err``), and whether the read could cut through
(``mi_mr_done_ct``).

A read made for a poisoned write (an owner lost at L4 or in its snoop, or a
copy-back whose data never came) fills the entry's line with every poison
bit set. The slice ORs the entry's bit of ``trk_poison_read_lines`` into
``mi_fill_poison`` and ``mi_fill_first_poison``, so the line holds exactly
the line the write posts. This matters because the entry's own read comes
after that write's B and finds every byte valid, so it fills nothing. An
atomic's old line, a copy-filled line and a beat sent from the line
therefore carry the poison and never memory's stale bytes as good data
(``a_lost_owner_line_poisoned`` checks the atomic case).

A write request whose owner is lost (a WriteUnique or WriteNoSnp that
finds the owner quarantined at L4, or a WriteUnique whose owner snoop times
out or is answered outside its set) owes memory two writes from one buffer
line: the poisoned line, then R's data. R's write is kept aside in
``memory_write_behind`` while the read for the poisoned line is queued or
out and while the poisoned post is still queued. The poisoned post then
leaves with ``trk_mw_poison_all``, and R's write is queued behind it and goes
after its B. When R writes nothing, or a stashee pulls R's line, only the
poisoned line is posted. ``memory_write_held`` is the registered form of
the read condition and keeps any post of the entry back meanwhile,
including an R write queued in the cycle the loss is found. The entry's own
held write does not hold back its read for the poisoned line, and
``a_no_post_before_poison_fill`` checks that no post passes that read.

The fill writes only invalid bytes and poisons each chunk it touches, and
R's data replaces the poison of every chunk it writes whole. Whichever comes
first, R's post therefore strobes every byte and carries WUSER set exactly
for the chunks R did not fully write, which is the in-order result of the
two writes. The poisoned post carries the bytes the line holds when it is
read, so it can carry R's bytes under every poison bit when R's data came
in first.

``trk_mw_valid`` pulses a posted write of the entry's line. The memory
interface reads the line through ``mi_brd_*`` and uses the byte valid bits
as WSTRB and the posted poison bits as WUSER (all set with
``trk_mw_poison_all``).
``trk_mw_match`` is the tracker CAM's compare of ``trk_mw_addr`` against
every entry, in the cycle of the post. A posted entry stays in the CAM until
its ``mi_mw_done_valid``, so the memory interface finds the newest posted
write of the line from that vector and needs no address compare of its own.
It keeps the line addresses in a ``fakeram7_128x64`` written on post and
read on grant, and a grant waits in a cycle with a post. This saves 128 compares of 42 bits and
5,376 address flops against a table of its own.

The memory interface registers the post with its match vector and enters it
in its table one cycle later, so the tracker's write pick, record read and
compare end in flops. In that cycle the write is in neither the tracker's
queued writes nor the memory interface's table. The tracker marks it
outstanding and newest of its line at the pick, so:

* a posted-write check of the line finds it among the writes in flight, and
  a read or persist waits for its B;
* a read at L4 was already blocked at L3, where the write was still queued
  (``a_no_read_past_post`` checks every read against the write picked in
  the cycle before);
* a forward or copy may take it as the newest whole posted line, because
  its data is in its own buffer line from the pick on. Its index can still
  show the rewrite flag of its previous write for that cycle, which only
  refuses the forward once.

The match vector stays right because a posted entry keeps its address until
its done pulse, and a write posted in the pick cycle is in the table by the
post cycle.

A line with no valid byte makes no AXI write. One AXI write per line is in
flight, and the writes of a line are granted in posting order.

When a write is posted while the newest earlier write of its line still
waits for its grant, owes no response and is no poisoned rewrite, the new
write takes that write over (collapse). Nothing is read at the post. When
the newer write is granted, the memory interface reads its line and then
every line it took over, newest first, and merges them in its own
registers:

* a byte keeps the first valid value it meets, so newer bytes win and the
  strobes cover every byte any of the lines wrote;
* a chunk ORs the poison of every line that writes into it until one line
  writes it whole, which is the memory rule applied in posting order;
* a line posted with ``trk_mw_poison_all`` counts as written whole and
  poisoned.

Each line taken over is cancelled (``mi_mw_done_cancelled``) as soon as its
second beat has been read, so its tracker entry is held until the newer
write is granted. A run of partial writes to one line therefore makes one
AXI write. ``mi_mw_done_valid`` pulses on B, or on cancel, one entry a
cycle. A write error is logged and the line is written again with every
poison bit set. ``mi_mw_rewrite`` flags every entry from the cycle after its
failing B until the B of its rewrite, and the tracker neither forwards nor
copies a flagged line. Such a read waits for the rewrite's B and then reads
the poisoned line from memory. ``mi_mw_error_valid`` shows the first
failing B of a write in its own cycle with its entry and mapped response,
so no forward or copy from that entry is decided in that cycle either.

A persist counts the first failing B of every posted write of its line,
and never the B of a poisoned rewrite. The tracker registers ``mi_mw_error_*``, compares the line of that
entry with every entry on a CAM port of its own in the next cycle, and keeps
the worst such response in each matching entry from its allocation on. The
persist response (Comp of CleanSharedPersist, Persist of
CleanSharedPersistSep) carries it, since it leaves only after the rewrite's
B. A B in the cycle of the persist's allocation is not counted, which the
persist rule allows.

The memory interface frees a read ID at its last R beat and a write ID at
its B, whatever the response, so logging never holds an ID. The AXI records
carry the opcode and requester's TxnID of the entry, which are 0 for a
back-invalidation or sweep entry. A read takes them with its other
parameters into its ID's table entry. A post gets them from the tracker's
post port a cycle after the pick, keeps them in the address macro beside the
line address and moves them to its write ID when the AW and W beats are
queued. A write record takes them from its ID's entry at the B. Its fault port
sends one record a cycle. A read error and a write error can show in one
cycle, so each of its three classes (AXI_RD_ERR, AXI_WR_ERR, AXI_WR_LOST)
keeps its first waiting record and a count. A fault of a class that is
already waiting adds to the count and is sent later as a copy of that
record, so the error unit still counts every fault.

Buffer read ports (``mi_brd_*``, ``at_brd_*``) accept in the cycle valid and
ready are high and return data with ``*_rvalid`` one cycle later. The ALU
write port ``at_bwr_*`` overwrites the bytes it enables.

Atomics
~~~~~~~

``at_slot_avail`` says an operand slot is free. ``trk_at_alloc_valid``
takes one for an entry, and only then is DBIDResp sent. The claim count
at L4 (see Tracker modules) keeps ``at_slot_avail`` high whenever an atomic
waits, so the wait is the round-robin pick alone. Operand beats reach
the slot from the DAT input bus. An atomic that returns the old line
(AtomicLoad, AtomicSwap, AtomicCompare) first asks the ALU to check it:
``trk_at_check_valid`` / ``trk_at_check_trk`` pulses once the whole old line
is in the buffer, the ALU reads the target beat (checks go before
executions) and answers with ``at_check_valid`` / ``at_check_trk`` and
``at_check_poison``, high when a chunk of the old line the operation touches
is poisoned. The tracker then sends the CompData, with DERR on a poisoned
target. ``trk_at_exec_valid`` starts the operation once the whole old line
is in the buffer and CompData (if any) has been sent. ``at_done_valid``
pulses when the new line is written, with ``at_done_poison`` when the
operation was not performed because a chunk it touches is poisoned, and
with ``at_done_unchanged`` when an AtomicCompare did not match. In both
cases the ALU writes nothing, and the tracker posts the old line only when
it came as dirty snoop data, whole or partial (SnpRespDataPtl merged over
memory).

A failed memory read also skips the operation, and the posted line must
then hold the snoop bytes alone. R beats cannot be held back, so the data
buffer handles an atomic's read (``mi_fill_atomic``, the tracker's atomic
bit of the line) as follows:

* a beat with ``mi_fill_err`` is dropped, so a second beat after a failed
  first one is dropped as well;
* the first beat is always parked, and its poison is not merged yet. The
  parked row takes no part in the merge until the last beat arrives;
* the last beat drops the parked first beat when either beat failed.
  Otherwise it merges the first beat's poison into the row's bits in its
  own fill stage cycle, and the row is merged into its bank like any
  parked row.

A pulled write's fill parks its first beat in the same way, but neither
beat is dropped. When either beat failed, the last beat's fill and the
first beat's poison merge both carry every poison bit, so each chunk that
still needed memory bytes ends poisoned in the line the stashee gets.

The ALU's read and the CompData wait for that merge as for any parked
row. A parked row takes no DAT input, ALU or copy write. An atomic's line
takes no held beat, but R's held beat of a pulled write can still be on
its way when the fill starts. When its release lands on the parked row in
the cycle the first beat's poison is kept, the row bits merge the release
over that poison, as if the poison had come a cycle earlier. No other
write meets the poison update of its row (``a_first_poison_alone``).

The ALU runs one check or operation at a time. A slot waits for one of
them at a time, because the execution of an atomic follows its CompData and
the CompData follows its check. Slots with a check or an execution waiting
are picked in round-robin order (``u_pick_start``), so a waiting slot sees
at most one start of every other slot before its own. The earlier order,
checks first and then the lowest slot, let a stream of new checks hold an
execution back without limit.

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - state
     - cycles
     - work
   * - ``ST_IDLE``
     - 1
     - pick the next slot
   * - ``ST_READ``
     - 1 + refusals
     - read the target beat (``at_brd_*``)
   * - ``ST_WAIT``
     - 1
     - take the beat and its poison
   * - ``ST_EXTRACT``
     - 1
     - align the old value, operand and swap value, and judge poison (a
       check answers here and goes back to ``ST_IDLE``)
   * - ``ST_COMPUTE``
     - 1
     - sum, signed and unsigned compare, equality
   * - ``ST_MERGE``
     - 1
     - new value, write data and enables
   * - ``ST_WRITE``
     - 1 + refusals
     - write the beat (``at_bwr_*``), skipped when poisoned or unmatched
   * - ``ST_DONE``
     - 1
     - free the slot, ``at_done_valid`` in the next cycle

An execution therefore takes 8 cycles from its pick to its done pulse, plus
the refusals of its read and write, and a check takes 4 cycles plus the
refusals of its read. The bank order lets the write in within two cycles of
its first refusal and the read within six (see Bank order and wait
bounds), so an operation takes at most 16 cycles. The read bound holds for
a row whose data has landed. A read whose row still has a fill or a
release on its way (``db_at_brd_pending``) goes back to ``ST_IDLE`` and
sets its slot's check or execution bit again, so the slot waits for its
next turn instead of holding the ALU. Only a check or an AtomicStore can
meet such a row. The execution of any other atomic follows its CompData,
and the data buffer sends that only after the row landed
(``a_exec_row_landed``). An execution requested
in cycle x then pulses its done by x + 8 x 16 + 1, which ``a_exec_bound``
checks per slot, and the tracker requests it within 8 cycles of the last
CompData beat (one cycle to see the send end and at most seven other
requests ahead in its round-robin pick). The 137 cycles of the
specification are the sum. ``a_brd_wait`` checks the six refused cycles of
the read.

We kept one operation at a time instead of pipelining the ALU. The data
buffer's release and read bounds rest on ALU writes being at least eight
cycles apart (``a_bwr_spacing``), which the sequencer gives because each
operation reads its beat before it writes. A pipelined ALU would have to
keep that spacing on every bank it writes, so the last of eight executions
on one bank would still write 56 cycles after the first, and most of the
worst case would remain. Lifting the spacing would mean deriving the data buffer's
bounds again. Atomic throughput has no target of its own, so the gain did
not pay for that change.

Faults and registers
~~~~~~~~~~~~~~~~~~~~

The error unit takes a vector of fault ports (``MHN_FLT_PORT_*`` in the
definitions header): ingress, tracker, snoop engine (two ports, because one
answer can show two faults), acknowledgement lane, data buffer, memory
interface and filter. Each port is a ``flt_valid`` pulse with one record
(``MHN_FLT_*``) and has no ready, because logging never stalls an input.
The node table, quarantine vector and timeouts are registered outputs of
the error unit. ``sf_init_done`` rises once the init sweep has written
every set, and no input credit is granted before it.

A fault takes these steps.

* The port vector is registered together with the unit's own QUARANTINE
  record, which makes nine sources.
* In the next cycle ``mhn_err_merge`` compares each source with the
  waiting records that will still wait in the cycle after, with the lower
  sources of the same cycle and with the sources one stage ahead. The
  results are registered.
* In the merge stage, a source whose class and node match a waiting record
  adds its faults (one, plus the repeats its record carries) to that
  record's merged count. The lowest source of a new class and node opens a
  record at the tail, and the higher sources with the same key are merged
  into it at once. A new key that finds every record taken is counted as
  overflow in that cycle.
* The oldest waiting record leaves in every cycle. It is written to the log,
  or refused by a full log and counted as overflow with all its faults. The
  record that leaves takes no merge in its last cycle, so its count is final.

The compare stage cannot see the records opened in its own cycle. A source
whose key matches a merge-stage source that opens a record is therefore
sent to that record through its lane (below), and the record at rank 0 is
left out when it becomes the head that leaves in the next cycle. The
compare also leaves out the head and the record behind it, which have both
left or are leaving by the merge stage. A fault therefore finds the same
records as it would with a one-cycle merge, one cycle later.

Entry e lies in lane e mod 9, and 45 is a multiple of the nine sources.
The records opened in one cycle sit at consecutive entries, so each lane
takes at most one of them. A new record is placed in its lane once, and
every entry of the lane loads it under its own enable. Class, node and the
no-source flag are kept beside the record for the compare. The other
logged fields (TxnID, opcode, line, tracker) are read only at the head,
and the repeats and PA[5:0] are not stored at all.

A fault is written at the earliest three cycles after its port cycle and
at the latest 47 cycles after it, when 44 records wait ahead of it.
``make unit-err_regs`` checks both figures on every record.

``mhn_err_count`` works beside the merge on the same registered sources. It
matches each source's NID against the node table, and in the next cycle it
adds the faults of the cycle, repeats included, to each class and slot
counter and compares the
new slot count with QUAR_THRESHOLD. A quarantine therefore shows in
QUAR_STATUS three cycles after the fault port, and its QUARANTINE record
joins the sources in the next cycle, one slot a cycle.

A completed release clears the slot count, but records that were judged
before it may still be on their way. Every fault port is registered, so a
record shown up to the cycle after the release was judged by then, and the
count drops every add of the slot for the three cycles such a record takes
to reach it. A QUARANTINED record that reaches a released slot later, out of
the tracker's fault pick or a snoop engine fault queue, was judged while the
slot was still quarantined. It adds to CLASS_COUNT only, until the slot is
quarantined again. A record of another class that waits in those queues
past a release still counts (see doc/known_issues.rst).

The waiting records hold at most one record per class and node, because a
fault whose key has a waiting record always merges. Their number,
``MHN_FLT_WAIT_N`` = 45, covers the flood of the design review, in which two
faulty nodes send a malformed flit on every input in every cycle for
thousands of cycles. A node in the node table can show 21 classes (1 to 3,
5 to 18 and 22 to 25, since UNKNOWN_SRC never names a slot), and the three
AXI classes merge by class alone.

Protocol credits
~~~~~~~~~~~~~~~~

``mhn_req_credit`` keeps a 13-bit owed count per node slot and two grant
slots, one per grant that may count. A grant slot goes from free to
pending when the ingress picks its PCrdGrant, to sent when the RSP arbiter
takes the flit, and to waiting when the flit is on ``m_rsp``. There its
timer runs until the credited request arrives at the REQ port. A request
in L1 spends the credit its arrival stopped, else the oldest waiting one.
``arrived_reg`` counts the credited requests accepted whose line is not yet
released, and ``busy_count`` plus ``arrived_reg`` is the count held
against the limit of two.

The candidate slot is picked one cycle ahead, round robin from the slot
after the one granted last, and a grant is never issued in the cycle after
another, so the pick always sees the pointer it moved. A grant needs a
free count, the candidate still eligible, and more free entries than the
back-invalidation reserve plus the grants reserved. While the candidate is
valid, ``ing_pcrd_reserve`` carries one entry more than the grants
reserved. The tracker admits a request with AllowRetry 1 only while its
free count is above the back-invalidation reserve plus the credited reserve,
which is at least ``ing_pcrd_reserve``, so in the cycle an entry frees for
a grant no such request can take it, and a grant and an accept in one cycle
still leave every reservation covered. The grant therefore needs no margin
of its own. ``a_plain_beyond_reserve`` asserts the tracker's side of this.

A slot that is invalid or in ``quarantine_view`` (``slot_off``) has its
owed count cleared and is never eligible. A waiting grant slot whose
source is such a slot frees in the next cycle with no fault, unless L1
holds a request that matched it. That request was checked before the
quarantine and spends the credit as it leaves. A pending or sent grant
slot reaches the waiting state first, a few cycles later. An expired
grant logs CREDIT_UNUSED and sets the source's bit in ``ing_timed_out``,
which joins the quarantine view in the next cycle. The error unit treats
CREDIT_UNUSED as a timeout class, so QUAR_STATUS follows.

The owed count has 13 bits, so a source with up to 8,191 requests retried
at once is owed every credit. ``make formal PROOFS=req_credit_count``
proves that grants go only to live, owed slots outside the quarantine
view, that a waiting credit of such a slot ends in the next cycle, that an
expired grant marks its source, and that the extra entry is reserved while
any slot is owed.

Quarantine view
~~~~~~~~~~~~~~~

A timeout quarantines its node at once, but QUAR_STATUS (``er_quarantined``)
shows it only three cycles after the fault port, and later still when the
fault waits for the port. So the tracker, the snoop engine and the credit
unit each keep the slots their own timers blamed (``trk_timed_out``,
``se_timed_out``, ``ing_timed_out``) from the cycle after the expiry until
``er_quarantined`` shows them. ``mhn_slice`` ORs them with
``er_quarantined`` into ``quarantine_view``, and every unit that checks an
incoming flit or ends a wait uses that view:

* the request ingress rejects a REQ from the slot as QUARANTINED;
* the tracker refuses its CompAcks as QUARANTINED, ends its waits on the
  slot and completes its requests that reach L4 with Comp NDERR;
* the snoop engine logs its snoop answers and snoop data as QUARANTINED and
  counts it as answered I;
* the data buffer logs its other DAT flits as QUARANTINED;
* the credit unit clears the slot's owed count, skips it in the grant
  pick and ends its unused credits.

The view is built from flops only. No expiry compare reaches another
unit's input in its own cycle, so every unit, the snoop engine included,
sees a node's quarantine from the cycle after the expiry. A flit that a unit
shows in the expiry cycle itself is taken as from a node that is not
quarantined. The snoop engine's own lanes never show a flit in the cycle a
snoop expires, because the RSP head and the DAT head are both held then
(``a_fire_shows_no_answer``).

So every flit of the node shown after the expiry cycle is logged
QUARANTINED by whichever unit sees it. A unit judges by the cycle it shows
the flit, so a flit that met the deadline but waited in an input queue past
that cycle is refused too. The filter masks its lookups, and again its L4
result, with the same view, so the lookup that sends no snoop to a
quarantined owner is the one that clears that owner.

Storage
-------

Every array over 4,096 bits either sits on a platform macro behind a
wrapper or stays in flops because it needs more ports a cycle than a
single-port macro gives. The flow refuses an inferred memory over 4,096
bits, so an array kept in flops must be written so that synthesis does not
infer a memory from it (a packed vector, or a reset of every element).
Simulation and lint read the behavioural models of the macros from
``dv/ram/``, listed in ``dv/ram/ram_models.f``. Synthesis reads only
``rtl/mhn_slice.f`` and takes the macros from their library files.

The wrappers give read data only in the cycle after a read. The models make
``rd_out`` unknown after a write or an idle cycle, so a user that relies on
held read data fails in simulation. The two-port ``fakeregfile_128x64``
(``mhn_ram_128x64_1r1w``) reads and writes in the same cycle, and its model
returns unknown data for a read of the row written in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 10 22 24 30

   * - array
     - bits
     - ports a cycle
     - decision
     - reason
   * - filter bank, one of eight
     - 307,200
     - one read or one write
     - ``mhn_sf_bank_ram``, six ``fakeram7_256x256``
     - the L1 read and the queue drain use different banks, and the one-cycle read keeps L2 timing
   * - data buffer rows
     - 65,536
     - one operation per bank
     - four ``fakeram7_64x256``
     - partial writes merge by read-modify-write
   * - fill store
     - 65,536
     - one write or one read
     - one ``fakeram7_256x256``
     - one row per buffer row, so it never overflows
   * - held first beats
     - 32,768 and 4,608
     - one write or one read
     - two ``fakeram7_64x256`` by line parity, one ``fakeram7_128x64``
     - one row per line, and one DAT flit is shown a cycle
   * - data send table
     - 5,248
     - one write or one read
     - one ``fakeram7_128x64``
     - a push and a fetch never share a cycle
   * - byte valid and poison bits
     - 10,752
     - up to six reads, writes and two line clears
     - flops
     - read at several rows every cycle
   * - memory read table (``mhn_mi_read``)
     - 8,832
     - one write and one read
     - two ``fakeregfile_128x64`` side by side
     - a new read and a refill of the head queue share a cycle; the head queue in flops feeds the AR
   * - snoop timeout queue (``mhn_se_timer``)
     - 5,888
     - one push and one head read
     - two ``fakeregfile_128x64`` by entry parity, 23 of 64 bits used
     - the head and the entry behind it are prefetched into flops, so a pop
       every cycle shows the next entry at once, and a push into a queue
       without entries in the RAM goes straight to the prefetch flops
   * - snoop job table, answer fields (``mhn_se_jobs``)
     - 16,896, and 9,088 of job state
     - RSP, DAT, timer and send reads of different entries, a write
     - flops
     - the RSP and DAT indices arrive in the cycle of use, and the state
       bits change per target every cycle
   * - snoop job table, build and timer records (``mhn_se_jobs``)
     - 12,032 and 7,808
     - one read and one write
     - three ``fakeregfile_128x64``
     - read a cycle ahead of use, as described in Job table storage
   * - tracker request record (``mhn_tracker_record``)
     - 17,792
     - 11 reads of different entries and two registered reads, up to four
       writes, and the address and slots of every entry
     - flops
     - the address compare looks at every entry, and most read indices are
       picked in the cycle they are read (see the request record above)
   * - memory write line addresses (``mhn_mi_write``)
     - 5,376
     - one write or one read
     - one ``fakeram7_128x64``, 42 of 64 bits used
     - written on post and read on grant, never both in one cycle
   * - memory write table (``mhn_mi_write``)
     - 3,200
     - every entry at once
     - flops
     - every entry's state feeds the grant pick
   * - memory read ID table (``mhn_mi_read``)
     - 4,928
     - a write at AR, a read at R, a fault read
     - flops
     - AR and R use different IDs in one cycle
   * - filter write queue (``mhn_sf_wq``)
     - 4,800
     - two reads and a write, every entry compared
     - flops
     - every entry is compared with the L1 set

Synthesis
---------

``make synth`` runs the synthesis step of the OpenROAD flow in
``$FLOW_HOME`` on asap7 with the settings of ``syn/config.mk``, split over
several flow runs (``make synth-split``). Each large unit of
``SYN_SPLIT_UNITS`` is synthesized alone as its own top, and the slice is
synthesized once more with those units as black boxes. Every run maps with
the flow's own script. The slice run keeps the hierarchy of every module
above 1,000 gate equivalents, and a unit run is flattened before its coarse
passes, because the kept hierarchy makes the flow run its first coarse pass
with resource sharing, which took over 20 minutes on the larger units. ``syn/split_join.tcl`` joins
the netlists into one and counts its cells. OpenSTA then times the joined
netlist at the slow corner (``syn/sta.tcl``), and ``syn/report.sh`` writes
``build/syn_split/summary.txt``. The report script fails when a report or
one of its sections is missing, so a run that stops early never reads as a
result.

The split exists because the installed Yosys maps the kept modules of one
run one after another. The slice in a single flow run (``make
synth-single``, written to ``build/syn``) spent about 25 minutes in the
share pass and did not reach the end of ABC in four attempts. The split
runs differ from the single run in two ways. A split unit is mapped
without the slice around it, so constants at its ports are not propagated
into it, and the slice run inserts input buffers while the unit runs do
not. A listed unit must be instantiated exactly once and with its default
parameters.

``make synth-split-unit UNIT=<unit>`` times the netlist that the split flow
mapped for one unit, alone and with the port constraints of ``make
synth-unit`` (below), so a unit's figure comes from the same mapping as the
slice's.

The full-size run of ``make synth`` on this machine, shared with other
builds, gave these sizes (asap7 cells including submodules and macros, from
the joined netlist's ``synth_stat.txt``) and flow wall times. It ran on the
RTL with the quarantine view, write post, check pick and timer age cuts,
before the later changes listed under synthesis in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - unit
     - cells
     - area (um^2)
     - flow wall time
   * - ``mhn_tracker_record``
     - 321,146
     - 34,479
     - 25 min
   * - ``mhn_db_row_bits``
     - 200,021
     - 21,622
     - 70 min
   * - ``mhn_se_jobs``
     - 198,642
     - 25,496
     - 33 min
   * - ``mhn_snoop_filter``
     - 73,018
     - 141,031
     - 11 min
   * - ``mhn_mi_write``
     - 57,854
     - 7,978
     - 6 min
   * - ``mhn_tracker_cam``
     - 53,914
     - 7,391
     - 12 min
   * - ``mhn_err_merge``
     - 51,199
     - 7,050
     - 12 min
   * - ``mhn_tracker_chain``
     - 47,972
     - 6,484
     - 9 min
   * - ``mhn_tracker_in``
     - 46,107
     - 4,749
     - 25 min
   * - the rest of the slice (slice run)
     - 228,670
     - 43,378
     - 33 min
   * - whole slice
     - 1,477,751
     - 323,812
     - 4,668 s

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - setting
     - value
     - reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - the slice is read with the same front end as ``make lint``
   * - ``SYNTH_SLANG_ARGS``
     - ``--no-implicit-memories``
     - without it read_slang makes every unpacked array a memory, and the
       per-entry arrays written in loops become memories with hundreds of
       write ports (``mhn_mi_write`` alone gave 14 memories with 1,809 write
       ports); the memory passes then ran for over 90 minutes
   * - ``SYNTH_ARGS``
     - ``-noabc -noshare``
     - with the arrays in flops the SAT-based share pass still ran for over
       20 minutes without finishing, so sharing is left to the RTL
   * - ``SYNTH_MEMORY_MAX_BITS``
     - flow default (4,096)
     - with implicit memories off the only memory left is a 32-bit ROM that
       Yosys builds from a case statement in ``mhn_tracker_out``
   * - ``NUM_CORES``
     - 4
     - the flow runs on a shared machine
   * - macros
     - ``fakeram7_*`` LEF and LIB
     - the RAM wrappers instantiate the platform macros, which stay black
       boxes with their library timing

Before placement the reset net has no buffer tree, so ``syn/sta.tcl`` times
data pins only and leaves ``rst_n`` out. Port delays take 30% of the cycle
on each side (``syn/constraints.sdc``).

Generic cell counts
~~~~~~~~~~~~~~~~~~~

The time ABC takes on a module grows with its generic netlist, so we rank
the units by their size after the coarse passes, before any mapping. ``make
synth-count UNIT=<module>`` reads a module and its submodules as
``syn/unit/synth.tcl`` does (read_slang with ``--no-implicit-memories``),
runs ``synth -flatten -noabc -noshare`` and counts the generic gates and
flops of the flat result (``syn/unit/count.tcl``). A RAM macro counts as
one cell. ``make synth-count`` without ``UNIT`` counts every unit of the
slice and the submodules of the tracker, the snoop engine and the data
buffer, two Yosys runs at a time, and writes the ranking to
``build/syn_count/all.txt``. A submodule instantiated more than once
(``mhn_se_check``, ``mhn_se_class``, ``mhn_se_source``, ``mhn_se_fault_queue``,
``mhn_rr_arbiter``) is counted
once, with its default parameters.

.. list-table::
   :header-rows: 1
   :widths: 40 14 12 34

   * - unit
     - generic cells
     - flops
     - make target
   * - ``mhn_tracker``
     - 557,469
     - 44,166
     - ``make synth-count UNIT=mhn_tracker``
   * - ``mhn_tracker_record`` (in ``mhn_tracker``)
     - 274,476
     - 17,792
     - ``make synth-count UNIT=mhn_tracker_record``
   * - ``mhn_snoop_engine``
     - 167,652
     - 27,080
     - ``make synth-count UNIT=mhn_snoop_engine``
   * - ``mhn_data_buffer``
     - 158,876
     - 18,766
     - ``make synth-count UNIT=mhn_data_buffer``
   * - ``mhn_se_jobs`` (in ``mhn_snoop_engine``)
     - 155,723
     - 24,859
     - ``make synth-count UNIT=mhn_se_jobs``
   * - ``mhn_db_row_bits`` (in ``mhn_data_buffer``)
     - 113,361
     - 10,624
     - ``make synth-count UNIT=mhn_db_row_bits``
   * - ``mhn_err_regs``
     - 102,089
     - 12,957
     - ``make synth-count UNIT=mhn_err_regs``
   * - ``mhn_tracker_in`` (in ``mhn_tracker``)
     - 68,289
     - 1,023
     - ``make synth-count UNIT=mhn_tracker_in``
   * - ``mhn_tracker_cam`` (in ``mhn_tracker``)
     - 67,584
     - 0
     - ``make synth-count UNIT=mhn_tracker_cam``
   * - ``mhn_tracker_chain`` (in ``mhn_tracker``)
     - 61,574
     - 6,656
     - ``make synth-count UNIT=mhn_tracker_chain``
   * - ``mhn_snoop_filter``
     - 59,610
     - 7,533
     - ``make synth-count UNIT=mhn_snoop_filter``
   * - ``mhn_mem_if``
     - 52,076
     - 15,958
     - ``make synth-count UNIT=mhn_mem_if``
   * - ``mhn_tracker_reply`` (in ``mhn_tracker``)
     - 47,357
     - 2,944
     - ``make synth-count UNIT=mhn_tracker_reply``
   * - ``mhn_tracker_out`` (in ``mhn_tracker``)
     - 42,647
     - 1,350
     - ``make synth-count UNIT=mhn_tracker_out``
   * - ``mhn_tracker_action`` (in ``mhn_tracker``)
     - 42,530
     - 4,480
     - ``make synth-count UNIT=mhn_tracker_action``
   * - ``mhn_tracker_front`` (in ``mhn_tracker``)
     - 40,621
     - 2,134
     - ``make synth-count UNIT=mhn_tracker_front``
   * - ``mhn_tracker_wait`` (in ``mhn_tracker``)
     - 37,656
     - 5,128
     - ``make synth-count UNIT=mhn_tracker_wait``
   * - ``mhn_tracker_fault`` (in ``mhn_tracker``)
     - 32,592
     - 2,520
     - ``make synth-count UNIT=mhn_tracker_fault``
   * - ``mhn_atomic_alu``
     - 16,474
     - 3,470
     - ``make synth-count UNIT=mhn_atomic_alu``
   * - ``mhn_db_banks`` (in ``mhn_data_buffer``)
     - 16,320
     - 1,184
     - ``make synth-count UNIT=mhn_db_banks``
   * - ``mhn_req_ingress``
     - 8,807
     - 1,264
     - ``make synth-count UNIT=mhn_req_ingress``
   * - ``mhn_db_fill`` (in ``mhn_data_buffer``)
     - 8,333
     - 781
     - ``make synth-count UNIT=mhn_db_fill``
   * - ``mhn_db_din_queue`` (in ``mhn_data_buffer``)
     - 6,429
     - 3,028
     - ``make synth-count UNIT=mhn_db_din_queue``
   * - ``mhn_tracker_pace`` (in ``mhn_tracker``)
     - 6,316
     - 11
     - ``make synth-count UNIT=mhn_tracker_pace``
   * - ``mhn_proto_engine``
     - 6,061
     - 1,152
     - ``make synth-count UNIT=mhn_proto_engine``
   * - ``mhn_db_dat_out`` (in ``mhn_data_buffer``)
     - 5,089
     - 2,337
     - ``make synth-count UNIT=mhn_db_dat_out``
   * - ``mhn_se_fault_queue`` (in ``mhn_snoop_engine``)
     - 3,097
     - 762
     - ``make synth-count UNIT=mhn_se_fault_queue``
   * - ``mhn_rr_arbiter`` (in ``mhn_tracker``)
     - 2,540
     - 127
     - ``make synth-count UNIT=mhn_rr_arbiter``
   * - ``mhn_db_hold`` (in ``mhn_data_buffer``)
     - 2,073
     - 438
     - ``make synth-count UNIT=mhn_db_hold``
   * - ``mhn_stash_unit``
     - 1,966
     - 384
     - ``make synth-count UNIT=mhn_stash_unit``
   * - ``mhn_ack_lane``
     - 1,438
     - 637
     - ``make synth-count UNIT=mhn_ack_lane``
   * - ``mhn_se_rsp_queue`` (in ``mhn_snoop_engine``)
     - 1,374
     - 679
     - ``make synth-count UNIT=mhn_se_rsp_queue``
   * - ``mhn_db_unexpected`` (in ``mhn_data_buffer``)
     - 1,008
     - 31
     - ``make synth-count UNIT=mhn_db_unexpected``
   * - ``mhn_se_timer`` (in ``mhn_snoop_engine``)
     - 868
     - 101
     - ``make synth-count UNIT=mhn_se_timer``
   * - ``mhn_se_send`` (in ``mhn_snoop_engine``)
     - 356
     - 126
     - ``make synth-count UNIT=mhn_se_send``
   * - ``mhn_db_copy`` (in ``mhn_data_buffer``)
     - 324
     - 280
     - ``make synth-count UNIT=mhn_db_copy``
   * - ``mhn_se_check`` (in ``mhn_snoop_engine``)
     - 235
     - 0
     - ``make synth-count UNIT=mhn_se_check``

The tracker is the largest unit by far, and ``mhn_tracker_record`` alone
is half of it, because its 14 read ports are 128-to-1 selects over the
whole record. It is a split unit of its own, mapped beside the slice run.
``mhn_tracker_cam`` has no flops, since the addresses it compares are kept
in the record.

Unit timing
-----------

``make synth-unit UNIT=<module>`` takes one module and its submodules
through Yosys and OpenSTA at the slow corner, outside CI. The RAM macros stay
black boxes with their Liberty timing. The unit is mapped by abc to the
asap7 cells with the flow's speed script, or with a two-round script when
``UNIT_ABC=quick`` is given. Inputs arrive and outputs are required at 30% of
the 2.5 ns period, so a path through the unit and its neighbours meets the
period when each part meets its unit. This is pessimistic for an input that
comes straight from a register in the next unit.

The per-unit map differs from ``make synth`` in a few ways. It flattens
the unit and skips the flow's own canonicalization, and the quick script
maps in two abc rounds instead of five. Both read arrays as flops and leave
out the share pass. Both
time before placement with ideal clocks. The unit results rank paths and
check fixes, and the full flow gives the figures of the slice.

The units timed on this version's RTL give these results. Cells are asap7
cells of the unit's own map, and the slack is the worst of the unit.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 36

   * - make target
     - cells
     - worst slack (ps)
     - worst path
   * - ``make synth-unit UNIT=mhn_tracker_in``
     - 47,238
     - -172.4
     - ``db_din_head`` to ``trk_din_hold``
   * - ``make synth-unit UNIT=mhn_tracker_in UNIT_ABC=quick``
     - 42,928
     - -136.3
     - ``er_to_wdata`` to ``trk_din_hold``
   * - ``make synth-unit UNIT=mhn_tracker_chain``
     - 49,316
     - +1,264.0
     - ``head_release`` to ``head_reg``
   * - ``make synth-unit UNIT=mhn_se_jobs UNIT_ABC=quick``
     - 198,542
     - +54.0
     - ``dat_trk`` to ``dat_addr``
   * - ``make synth-unit UNIT=mhn_snoop_engine UNIT_BLACKBOXES=mhn_se_jobs``
     - 16,340
     - +88.2
     - ``db_din_flit`` to ``se_din_write``
   * - ``make synth-unit UNIT=mhn_snoop_engine UNIT_ABC=quick``
     - 211,637
     - -223.3
     - ``db_din_flit`` to ``se_din_write``
   * - ``make synth-unit UNIT=mhn_data_buffer UNIT_ABC=quick UNIT_BLACKBOXES=mhn_db_row_bits``
     - 69,026
     - +20.9
     - ``mi_brd_line`` to ``db_at_bwr_ready``
   * - ``make synth-unit UNIT=mhn_db_row_bits UNIT_ABC=quick``
     - 220,835
     - +213.1
     - ``dh_row`` to ``dh_owned``

The ``mhn_se_jobs`` row and the black-box ``mhn_snoop_engine`` row were
measured before the answer classes, the candidate check and the expiry
read a cycle ahead, and have not been measured again. The full
``mhn_snoop_engine`` row is of this version, and on the RTL before it the
same target gave -258.9 ps with 212,430 cells.

The source of each snoop engine lane is found one-hot by
``mhn_se_source``, each slot checking the slots below it on its own, and the
slot index for the job table reads is an OR of the one-hot bits. The
quarantine checks of both lanes are an AND-OR of the one-hot source and not
a select by slot.
The AND-OR takes the registered quarantine view and the engine's own
timed-out slots, so no expiry compare of the same cycle is in it.
The tracker compares the second beat of a write with every entry's stored
first beat, so only a one-bit result is selected by TxnID, and it judges a
late CompAck from its own entry's selected timer against one deadline
instead of selecting among the 128 entry expiries. The misses are listed
in ``doc/known_issues.rst``.

Layout
------

``make pnr`` takes units of the slice through the whole OpenROAD flow on
asap7, outside CI, from the flow's own synthesis to detailed routing and
extraction, with ``syn/config.mk`` and ``syn/constraints.sdc``. Each unit of
``PNR_UNITS`` is the top of its own flattened run in ``build/pnr/<unit>``.
After the flow, ``syn/pnr_sta.tcl`` loads the final database with its
extracted parasitics and the committed SDC, and writes the routed-net
count, the cell count and area, and the worst setup and hold slack at each
corner of ``CORNERS`` (WC and BC) with propagated clocks. ``syn/pnr_report.sh`` prints one row per
unit. It fails on a missing report, a missing or unknown line, an unrouted
net, a router DRC violation or a negative slack.

We lay out units because the slice does not fit. The netlist of ``make
synth`` has over 1.4 million cells and 65 RAM macros, while the ingress
layout of 14,101 cells below already peaked at 4.4 GB in one step and
took 49 minutes, on a machine with 23 GB shared with other builds. The
units chosen for layout are the units of the slice with no RAM macro (so
no macro placement is needed) and a generic cell count under 10,000 in
``make synth-count``. They are run smallest first.

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - unit
     - generic cells
     - laid out
   * - ``mhn_ack_lane``
     - 1,438
     - yes
   * - ``mhn_stash_unit``
     - 1,966
     - yes
   * - ``mhn_proto_engine``
     - 6,061
     - yes
   * - ``mhn_req_ingress``
     - 8,807
     - yes, and its routed netlist is the one of ``make pnr-gate``
   * - ``mhn_atomic_alu``
     - 16,474
     - no, left for a later run because of machine time
   * - ``mhn_err_regs``
     - 102,089
     - no, past what a layout here can take
   * - ``mhn_mem_if``, ``mhn_snoop_filter``, ``mhn_data_buffer``,
       ``mhn_snoop_engine``
     - 52,076 to 167,652
     - no, they hold RAM macros and are past what a layout here can take
   * - ``mhn_tracker``
     - 557,469
     - no, past what a layout here can take

Every unit below was placed, routed and timed with the committed SDC
(unit ports at 30% of the cycle at most and 0 at least). The figures are
from ``make pnr-unit-<unit>`` and the summary of ``make pnr-report``, with
the slack at each corner from the extracted parasitics of the routed
design.

.. list-table::
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - figure
     - ``mhn_ack_lane``
     - ``mhn_stash_unit``
     - ``mhn_proto_engine``
     - ``mhn_req_ingress``
   * - signal nets, routed
     - 4,210 of 4,210
     - 2,648 of 2,648
     - 7,978 of 7,978
     - 14,680 of 14,680
   * - router DRC violations
     - 0
     - 0
     - 0
     - 0
   * - worst setup slack, WC
     - +883.7 ps
     - +300.7 ps
     - +5.8 ps
     - +11.7 ps
   * - worst setup slack, BC
     - +956.3 ps
     - +673.2 ps
     - +513.3 ps
     - +545.7 ps
   * - worst hold slack, WC
     - +33.4 ps
     - +0.1 ps
     - +58.9 ps
     - +51.8 ps
   * - worst hold slack, BC
     - +8.9 ps
     - +0.1 ps
     - +21.0 ps
     - +14.1 ps
   * - cells (without taps and fillers)
     - 4,069 (3,465 after synthesis)
     - 2,617 (2,715 after synthesis)
     - 7,941 (9,203 after synthesis)
     - 14,101 (11,552 after synthesis)
   * - cell area
     - 540.0 um\ :sup:`2`
     - 352.5 um\ :sup:`2`
     - 1,118.0 um\ :sup:`2`
     - 1,740.7 um\ :sup:`2`
   * - flow wall time, largest step memory
     - 685 s, 2.0 GB
     - 721 s, 2.0 GB
     - 1,388 s, 3.9 GB
     - 2,921 s, 4.4 GB

The runs shared the machine with other builds at a load average between
13 and 40, so the times are long. Some of the worst paths are worth
knowing:

* The setup margins of the ingress and the protocol engine at WC are
  small, and both worst paths run straight through the unit in the 40% of
  the cycle that the two port budgets leave. In the ingress it runs from
  ``er_node_valid`` to ``ing_req``. In the protocol engine it runs from
  ``se_done_trk`` through the completion table's 128-entry select to
  ``pe_cmp_grant``.
* The stash unit's hold slack of +0.1 ps is the wire from ``se_done_pull``
  to ``st_cmp_fu_cond``. With a minimum delay of 0 on both sides, a
  port-to-port wire can only meet hold by its own delay.
* The acknowledgement lane's worst setup path at WC is the queue read
  pointer to ``ack_rin_flit``.

An earlier ingress layout, placed and routed while the SDC gave unit ports
half the cycle and timed with the committed SDC, had +160.5 ps of setup
slack at WC. The ingress figures above replace it.

At BC, OpenSTA warns 28 times (STA-1111) in each of these runs that an arc
of an XOR, XNOR or half-adder cell in the fast Liberty has no match in the
slow one, so the BC slack of paths through those cells rests on how
OpenSTA pairs the two libraries. We have not checked it further. The SDC
has no timing exception, and every data port of a unit has its own minimum
and maximum delay.

The full-size synthesis and timing of ``make synth`` stay the figures of
the shipped design. A unit layout shows that the unit closes on its own
with the port budget below.

Port budget
~~~~~~~~~~~

The ports of a unit are inner nets of the slice, and the SDC gives them
their own budget when ``DESIGN_NAME`` is not ``mhn_slice``.

.. list-table::
   :header-rows: 1
   :widths: 22 18 18 42

   * - ports
     - maximum delay
     - minimum delay
     - reason
   * - slice ports
     - 30% (750 ps)
     - 5% (125 ps)
     - flit, AXI and APB partners launch and capture on ``clk``
   * - unit ports
     - 30% (750 ps)
     - 0
     - the same maximum as ``make synth-unit``, which leaves 40% of the
       cycle for a path straight through the unit; a neighbour's register
       can drive the net directly, so the receiving side holds the whole
       hold margin

Half the cycle on each side would make two neighbouring units add up to
exactly one cycle, but it leaves a combinational path from an input to an
output of the unit no time at all, and the request ingress has such paths
(``er_node_nid`` to ``ing_req_valid``). A path across two units is timed
whole only by ``make synth``.

Gate-level checks
~~~~~~~~~~~~~~~~~

``make pnr-gate`` runs ``dv/gate/run_gate.sh`` on the routed netlist of
``mhn_req_ingress`` (``6_final.v``) in Icarus with the asap7 cell models.
Every flop starts at X. The testbench ``dv/gate/mhn_gate_ingress_tb.sv``
holds reset for 16 cycles with known inputs, then drives 2,000 cycles of
random traffic: REQ flits within the credits granted, three in four of them
well formed, and random tracker answers. In every cycle after reset the
credit, the three valids, the protocol credit reserve and the timed-out
slots must be known. The same testbench runs on the RTL with the same seed,
and the two runs must count the same handshakes. A third run without reset
must see unknown outputs, which shows that the check can fail.

On the routed ingress netlist of the committed SDC the check passes. The
control outputs are known in all 2,000 cycles, the netlist and the RTL both count 981 flits,
390 requests, 995 responses and 704 faults, and without reset the outputs
are unknown from the first cycle (``make pnr-gate``, 9 s).

``make pnr-gate-top SIM_COVERAGE=0`` builds the top-level testbench with a
routed netlist in place of a unit's RTL and runs the tests of
``dv/gate/top_tests.txt`` under Verilator, whose flops start random rather
than unknown. The unit is the ingress unless ``PNR_GL_UNIT`` and
``PNR_GL_RTL`` name another and its RTL files. The binds of the checkers of
the modules in ``PNR_GL_RTL``, which look at their inner signals, are left
out, and every other checker and the reference model stay on.

* With the routed ingress netlist of the committed SDC (the default)
  ``smoke``, ``read_miss`` and ``writebacks`` pass (3 passed, 0 failed, the
  build 591 s).
* With the routed acknowledgement lane (``PNR_GL_UNIT=mhn_ack_lane
  PNR_GL_RTL=rtl/mhn_ack_lane.v``) ``smoke``, ``read_miss`` and
  ``writebacks`` pass (3 passed, 0 failed, the build 1,691 s on a loaded
  machine).
* With the routed stash unit (``PNR_GL_UNIT=mhn_stash_unit
  PNR_GL_RTL=rtl/mhn_stash_unit.v``) the same tests pass (3 passed, 0
  failed, the build 340 s).
* With the routed protocol engine (``PNR_GL_UNIT=mhn_proto_engine
  PNR_GL_RTL="rtl/mhn_proto_engine.v rtl/mhn_proto_actions.v"``) the same
  tests pass (3 passed, 0 failed).
* With the ingress netlist of its earlier layout, placed with half the
  cycle on unit ports, the same tests passed (3 passed, 0 failed, the
  build 722 s), and also with that netlist after synthesis
  (``PNR_GL_NETLIST`` set to its ``1_2_yosys.v``).

``make pnr-gate-slice`` compiles the netlist of the whole slice from ``make
synth`` in Icarus under a memory limit and reports time and peak memory. On
a slice netlist of 1,477,751 cells with an 8 GB limit, Icarus's compiler
ran out of memory after 77 s, so the reset check runs on the ingress
netlist instead. We did not raise the limit further on a machine shared
with other builds.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the small units where a simulation
seldom reaches the corner that breaks them. Each proof wraps one unit (or a
unit with the neighbours it needs) in ``dv/formal/mhn_*_proof.sv``, which
drives the unit from free inputs, assumes only the rules its users follow
and states each property as one expression over the unit and a few helper
registers. Wrappers read with ``read_slang`` may also name the unit's own
registers by hierarchical name. Every ``*.sby`` file is one proof. The
target prints one line per proof with its engine, depth, result and time,
and fails on any result but PASS, including an undecided or timed-out
proof. A proof runs for at most 240 s, and four run at a time.

A proof with engine ``abc pdr`` is unbounded, and so is a proof with an
``smtbmc`` engine in prove mode, which is a k-induction that holds for every
depth once its induction step passes. Each has a ``*_cover`` twin
that must reach the corner the property is about (a requester that waits
the full bound, a full FIFO, a unique grant after a snoop), so a proof that
holds only because its assumptions leave nothing to check would show up as
a failed cover. The same properties are written as concurrent assertions in
``dv/sva/mhn_formal_props_sva.sv`` (the FIFO order in
``dv/sva/mhn_fifo_control_sva.sv``), which are bound into every instance of
the units and run with ``make test``. Every assumption a proof makes of a
neighbouring unit is asserted there as well, so the tests check the rules
the proofs rest on. The acknowledgement lane's credit floor is asserted in its own
checker, ``dv/sva/mhn_ack_lane_sva.sv`` (``a_partner_keeps_credit``).

Every bound checker disables its properties while ``rst_n`` is low, and a
reset of a single cycle may come at any point. Verilator drops an attempt
that a reset cycle falls into, but ``$past`` still samples the reset cycle.
A property that looks back in its antecedent (``$past``, ``$fell``,
``$rose``, ``$stable``) therefore skips the cycle after a reset with a
``$past(rst_n)`` guard. A property that names an earlier cause in its
consequent asks that the cause came after the reset, with a small history
flop where the cause lies more than a cycle back. A checker register that
copies a signal without a reset is read only under a condition that the
reset holds low until the copy is fresh, or that only follows an update of
the copy. The proof wrappers leave ``rst_n`` free after the first cycle,
so every proof also covers a reset at any point.

.. list-table::
   :header-rows: 1
   :widths: 30 18 20 10 10 12

   * - property
     - unit
     - size
     - engine
     - bound
     - proof
   * - a held request is granted within N-1 other taken grants, the grant
       is one-hot, a subset of the requests, and matches its index
     - ``mhn_rr_arbiter``
     - N = 16
     - abc pdr
     - unbounded
     - ``rr_arbiter_wait``
   * - the count equals pushes minus pops and never passes the depth, an
       element leaves from the slot it was pushed into after exactly the
       elements ahead of it, and no push overwrites a held slot
     - ``mhn_fifo_control``
     - depth 8, two pushes a cycle
     - abc pdr
     - unbounded
     - ``fifo_control_order``
   * - a filter owner is always present, and a UC or UD grant (at L4 or
       after the snoops) leaves the requester the only present node and the
       owner, with every other present node snooped
     - ``mhn_proto_engine``, ``mhn_sf_resolve``, ``mhn_sf_row_update``
     - 4 trackers, 16 caching slots, one filter row
     - abc pdr
     - unbounded
     - ``sf_owner_single``
   * - no entry becomes head while an entry ahead of it on its line is in
       the chain, a line has one head, every other chain member is the
       successor of exactly one entry, a released head leaves the chain in
       the next cycle and its successor is head with its replay asked for
       in that cycle, and every entry is allocated only when free and
       retired exactly once, at one of its retirement events
     - ``mhn_tracker_chain``, ``mhn_tracker_front``, ``mhn_tracker_cam``
     - 4 of 32 entries, 2 lines
     - abc pdr
     - unbounded
     - ``tracker_chain_order``
   * - every REQ link credit is at the sender, on its way back or holding a
       flit, a freed slot is granted again in the next cycle and an idle
       link holds all four, at most two PCrdGrants count at once, each is
       spent, reclaimed or ended once, a grant goes only to a live node
       outside the quarantine view that is owed one, an unused credit of an
       invalid or quarantined slot ends in the next cycle, an expired grant
       marks its source timed out, and one more entry is reserved while any
       slot is owed
     - ``mhn_req_ingress``, ``mhn_req_credit``, ``mhn_req_decode``
     - 2 node-table slots, 4 REQ slots, 2 grant slots
     - abc pdr
     - unbounded
     - ``req_credit_count``
   * - every read is in the table queue, a table read, the head queue or an
       ID, or is reported done, and in one place only; no busy ID names an
       entry twice or an entry without a read, an AR never reuses an ID in
       flight, and every beat and done finds its read
     - ``mhn_mi_read``
     - 16 trackers, 2 IDs
     - smtbmc bitwuzla
     - unbounded (k-induction, step 2)
     - ``mi_read_ids``
   * - reads take the AR in the order they arrive, so a new read never
       passes one waiting in the head queue or the read table
     - ``mhn_mi_read``
     - 16 trackers, 2 IDs
     - smtbmc bitwuzla
     - unbounded (k-induction, step 2)
     - ``mi_read_order``
   * - no fill, parked row, held beat or release of a line's earlier owner
       reaches the line after it is allocated again, a fill is parked only
       in a free row of the fill store and merged only from a parked one,
       and a held beat's landing row finds the release stage empty
     - ``mhn_db_fill``, ``mhn_db_hold``
     - 16 lines (32 rows)
     - abc pdr
     - unbounded
     - ``db_lines_once``
   * - a partner that sends only with a credit keeps at least one credit
       after every flit, and never holds more than the lane has slots
     - ``mhn_ack_lane``
     - 8 slots
     - abc pdr
     - unbounded
     - ``ack_lane_credit_floor``

The credit floor is why the acknowledgement lane's input queue never
fills. The lane drains its head every cycle and grants a credit whenever a
slot is neither filled nor granted, so the partner always keeps at least
one credit and the queue never holds more than one flit. The proof assumes
that ``sf_init_done`` stays set until reset, as the filter keeps it.

The filter proof follows one line in one way of a row, while other lines
may be written into the other ways. Its assumptions come from the tracker
and snoop engine interfaces: an entry goes to L4 only while it has no snoop
job, a snoop outcome comes only for a started job, and the second lookup of
a pulled WriteUnique*Stash finds its line invalid. The concurrent checker
asserts that last rule in simulation.

The chain proof runs the chain at 32 entries, because its successor decode
splits an index into a 4-bit low part and the bits above it and needs
``MHN_TRK_N`` of at least 32 (see the known issues for smaller sizes). Only
entries 0 to 3 are named by any allocation or event, so the other 28 stay
invalid, which the proof asserts. Every line is one of two addresses. The
wrapper keeps the line each entry was allocated for, in place of the entry
record, and the tracker CAM compares it with the request and the victim.
The front end itself decides acceptance, the allocated entry (the lowest
free one), the L1 chain check (``chained``, ``tail_match``,
``tail_release``, ``tail_position``), the victim placement
(``victim_head``, its index and position, and ``victim_is_new``), the
replay launch and the lookup pipeline from L1 to the L4 outcome, so the
arrival order is proved from the CAM compare onward. Its inputs from the
filter, the engines and the entry record are free. The assumptions that
remain are these:

* requests are taken only while one of entries 0 to 3 is free, and a
  back-invalidation or sweep entry takes another free one of the four (the
  front end puts it in the highest free entry, so a back entry in the upper
  entries and the successor decode rows above the first are not
  exercised);
* the head of a victim's line has no lookup in flight, done or pulled,
  because the same-set rule and the pinned ways keep such a line from
  being a victim;
* posted writes and forwards belong to valid entries, a B comes only for a
  posted write, and the credit head report names a valid entry that waits
  for it.

Entry work (``entry_busy``) is free, so the release bound is stated from
the moment the head's lookup is done and its work is over: it is released
in that cycle and leaves the chain in the next, and its successor is head
one cycle after the release. The wait before a replay launches is the
round-robin bound of ``rr_arbiter_wait``, and the time a lookup takes is
not proved.

The credit proof models the link partner (it sends only against a credit
it holds), the tracker (it reports the head of a credited request once,
after accepting it) and the RSP path (flits reach ``m_rsp`` in the order
they were taken). The node table has two valid slots. Reads past the
three-slot REQ queue and other out-of-range selects are left free.

The read ID proof models a memory that returns two beats per accepted ID, in
any order across IDs, and a tracker that asks for one read per entry at a
time. The read table data is left free, since it holds only the parameters
of a read. It runs at 16 trackers, the smallest power of two at which the
head queue (8 places) fills: two reads hold the IDs, eight wait in the head
queue, and the next goes to the read table. The cover ``mi_read_cover``
reaches a read pushed into the table and a table read landing in the head
queue while the AR takes its head. The order proof numbers each read as it
arrives and holds the waiting reads to consecutive numbers from the head
queue through the table read to the table, with the read ID proof's
strengthening. In one run of ``make formal`` it took 117 s against 24 s for
``mi_read_ids``. For the covers only, each new read takes the lowest idle
entry, which spares the solver orders that differ only in entry names.

abc pdr did not finish at this size, neither without strengthening (600 s)
nor with an earlier form of it (10 minutes), so the proof is a k-induction
made inductive by strengthening assertions, proven with the properties. Each
place that can hold a read (a read queue slot between its pointers, a head
queue slot, a busy ID, the table read and the done report) is compared
with the others, so no two hold the same entry, and every one names a
requested entry. A count of requested entries kept by the wrapper equals
the number of places in use and the number of requested entries. The two
queue counts stay within their depths and match their pointers, and the
beats of each busy ID agree with the memory: its AR waits, or the memory
owes both beats, or one beat is in the R stage or written, or the last
beat is in the R stage. With yices the induction step had not finished
after a minute, and with bitwuzla it takes about 20 s. A copy whose head
queue takes a ninth read fails the induction step.

Each tracker entry owns the two rows of its data buffer line, and a new
allocation of the entry clears the line. The buffer keeps a line's data
apart from its rows in two places, the fill path (the fill stage and the
rows parked in the fill store) and the beat hold (held first beats, the
landing row and the release stage), and drops what they hold for a line
when it is cleared. The proof ``db_lines_once`` takes ``mhn_db_fill`` and
``mhn_db_hold`` at 16 lines with the bank use, the row valid bits and the
DAT input head left free. The wrapper counts each line's owners by its
clears and tags every fill, parked row, held beat, landing row and release
with the owner it came for, taken before a clear of the same cycle. A fill
or release that goes in the cycle of its line's clear counts as the old
owner's, and its row bits are reset by that clear, which the proof does not
see because the row bits are outside it. It assumes the two rules of the buffer and tracker that the bound checker
asserts: a head is taken only while it is not blocked, and no second first
beat is held on a line (``a_head_waits`` and ``a_hold_once``). The store
data, the banks, the row valid and poison bits, the copy unit and the DAT
output are not in the proof. A copy whose parked rows survive a clear, and
a copy whose landing row survives one, each fail it.

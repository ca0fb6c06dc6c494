Manresa-HN microarchitecture
============================

The slice is built around the tracker. Every per-transaction fact lives in a
tracker entry, and the other units keep only small tables indexed by tracker
number. Units talk over valid-only pulses keyed by tracker index wherever the
receiver keeps a per-entry table, so most internal interfaces need no
backpressure. Each unit is one module (or a small group of modules) wired by
name in ``mhn_slice``.

.. code-block:: text

            REQ in                 RSP in         DAT in
              |                      |              |
      +---------------+      +---------------+  +-----------------+
      | mhn_req_      |      | mhn_snoop_    |  | mhn_data_buffer |--> DAT out
      | ingress       |      | engine        |  | 128 lines       |
      +-------+-------+      +---+-------+---+  +---+-------+-----+
              | L1               |  SNP out         |       |
      +-------v-------------------v------------------v--+    |
      | mhn_tracker  (+ mhn_proto_engine, mhn_stash_unit)|--> RSP out
      +---+----------------+-------------------+---------+    |
          | L1..L4         |                   |              |
      +---v-----------+ +--v-------------+ +---v--------------v--+
      | mhn_snoop_    | | mhn_atomic_alu | | mhn_mem_if           |--> AXI4
      | filter        | +----------------+ +----------------------+
      +---------------+
      mhn_err_regs: APB4, node table, log, counters, quarantine, irq

Units
-----

======================  =====================================================
module                  job
======================  =====================================================
mhn_req_ingress         REQ queue and link credits, field checks, node
                        lookup, rejections, retry and protocol credits
mhn_tracker             128 entries, address CAM, hazard chain, timers,
                        lookup launch, schedulers, RSP output arbiter
mhn_proto_engine        request table at L4, completion table after snoops
mhn_stash_unit          stash targets, stash snoops, DataPull, StashDone
mhn_snoop_filter        L1 to L4 lookup pipeline, eight banks, write queue,
                        replacement, init and release sweeps
mhn_snoop_engine        SNP output, RSP input, answer checks, merge, timeouts
mhn_data_buffer         128 lines in four banks, byte merge, poison, DAT in,
                        DAT output arbiter
mhn_mem_if              AXI4 master, ID pools, cut-through, posted writes,
                        collapse, write error rewrite
mhn_atomic_alu          operand slots and the atomic datapath
mhn_err_regs            APB4 registers, node table, log, counters, quarantine
mhn_ram_sp              single-port RAM wrapper
======================  =====================================================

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
new requests.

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
  sweep reads its next set only once that buffer is empty.

Holding the next set lets its same-set check finish while the current set
is processed. An access that waits 31 cycles for its bank or the write bus
becomes urgent. Lookups to its bank are then held and the queue yields the
write bus, so the sweep progresses under any lookup stream. A read that
waits for a queued row of its set counts the cycles in which L1 reads the
bank, because only those keep the row from draining. The unit test checks
that lookups spread over all banks are never held that way.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - traffic during the sweep (``make unit-snoop_filter``, seed 1)
     - sweep length in cycles
   * - lookups in 70% of cycles, mostly to 24 sets
     - 9,110 to 9,775
   * - a lookup in every cycle over all sets
     - 11,896
   * - a lookup in every cycle to one bank
     - 28,594
   * - a lookup in every cycle to one bank, one in ten updating
     - 33,982

The last two cases are above the 20,480 cycles the specification states for
a sweep under any traffic. They need a lookup stream that reads one bank in
nearly every cycle.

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
so the tracker holds that many entries back. ``trk_free_count`` is the
registered number of free entries. ``trk_pcrd_head`` pulses when the entry
of a credited request becomes head of its chain, which ends that grant's
count against the limit of two. ``trk_ing_rsp_sent`` pulses in the cycle a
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
masked out. When the owner is quarantined, ``sf_res_owner_valid`` is low,
``sf_res_owner_quar`` is high and ``sf_res_owner`` names the slot.

For a miss, ``sf_res_way`` is the way a new line would take,
``sf_res_alloc_ok`` says such a way exists, and ``sf_res_victim_*`` describe
the valid line held there. A tracker that writes a new line into that way
owns the back-invalidation of the victim.

``trk_upd_*`` may be high only in a cycle with ``sf_res_valid``. It writes
the way ``sf_res_way`` of the set of ``sf_res_addr``: presence, owner, and
``trk_upd_line_valid`` (low frees the way). No update means the filter is
unchanged.

``sf_pin_set`` is the set in L2. ``trk_pin_ways`` answers in the same cycle
with the ways of that set held by chain heads that finished their lookup.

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
CompAck once on ``ack_rin_valid`` / ``ack_rin_flit``. The tracker raises
``trk_rin_take`` in the same cycle for a CompAck it accepts and logs every
CompAck it refuses. The lane logs any other opcode as WRONG_LANE on its own
fault port. The snoop engine owns the snoop-response lane, its queue and
its credits, takes one answer a cycle, and logs a CompAck or an unknown
opcode on that lane as WRONG_LANE. Neither lane grants a credit before
``sf_init_done``.

DAT input
~~~~~~~~~

The data buffer owns the DAT input queue and its credits. It shows each
flit once on ``db_din_valid`` / ``db_din_flit``, only in a cycle in which it
can write that line. In the same cycle the tracker may take it as write data
(``trk_din_take``, with ``trk_din_to_alu`` for an atomic operand that must
not enter the line) or the snoop engine may take it as snoop data
(``se_din_take``, with ``se_din_write`` low to drop a contradicted claim).
A flit nobody takes is logged by the data buffer as unexpected.
``db_din_wait`` gives the number of cycles the flit waited in the DAT input
queue (saturating at all ones), so the snoop engine judges a snoop deadline
by the cycle the beat was valid at the port.

Requester write data overwrites the bytes it enables. Snoop data and memory
data fill only bytes that are still invalid. A 64-bit chunk's poison bit is
set when any source that wrote into it had it set, and is replaced when one
write covers the whole chunk.

Buffer lines and data sends
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``trk_alloc_valid`` pulses when an entry is allocated and clears the byte
valid and poison bits of its line. ``trk_ds_valid`` pulses to send beats
``trk_ds_beats`` of line ``trk_ds_line`` as DAT flits with the given header
(HomeNID is ``home_nid``, DBID is ``trk_ds_trk``, DataID is the beat, every
byte enable set). At most one send per tracker index is outstanding, and
``db_ds_done_valid`` pulses when its last beat has left.

The DAT output arbiter prefers cut-through beats from the memory interface
(``mi_ct_valid`` / ``db_ct_ready``) and serves buffered sends otherwise. A
buffered send that has waited four cycles wins over cut-through.

Memory reads and writes
~~~~~~~~~~~~~~~~~~~~~~~

``trk_mr_valid`` pulses a line read for tracker entry ``trk_mr_trk``. The
AR is registered in the next cycle when the read queue is empty. Every R
beat is written into the entry's line through ``mi_fill_*`` (always taken,
fills invalid bytes only). With ``trk_mr_ct`` set, each beat is also offered
as CompData cut-through; a beat the arbiter does not take stays in the line.
``mi_mr_done_valid`` pulses when both beats are in, with the beats that went
out (``mi_mr_done_sent``) and the mapped RespErr.

``trk_mw_valid`` pulses a posted write of the entry's line. The memory
interface reads the line through ``mi_brd_*`` and uses the byte valid bits
as WSTRB and the poison bits as WUSER (all set with ``trk_mw_poison_all``).
A line with no valid byte makes no AXI write. One AXI write per line is in
flight. A whole newer line cancels an older posted write to the same line
that has not issued AW and owes no response (``mi_mw_done_cancelled``).
``mi_mw_done_valid`` pulses on B, or on cancel. A write error is logged and
the line is written again with every poison bit set.

Buffer read ports (``mi_brd_*``, ``at_brd_*``) accept in the cycle valid and
ready are high and return data with ``*_rvalid`` one cycle later. The ALU
write port ``at_bwr_*`` overwrites the bytes it enables.

Atomics
~~~~~~~

``at_slot_avail`` says an operand slot is free. ``trk_at_alloc_valid``
takes one for an entry, and only then is DBIDResp sent. Operand beats reach
the slot from the DAT input bus. ``trk_at_exec_valid`` starts the operation
once the whole old line is in the buffer and CompData (if any) has been
sent. ``at_done_valid`` pulses when the new line is written, with
``at_done_poison`` when the operation was not performed because a chunk it
touches is poisoned.

Faults and registers
~~~~~~~~~~~~~~~~~~~~

The error unit takes a vector of fault ports (``MHN_FLT_PORT_*`` in the
definitions header): ingress, tracker, snoop engine (two ports, because one
answer can show two faults), acknowledgement lane, data buffer, memory
interface and filter. Each port is a ``flt_valid`` pulse with one record
(``MHN_FLT_*``) and has no ready, because logging never stalls an input. The
error unit merges a fault into a waiting record of the same class and node,
and writes one record a cycle. The node table, quarantine vector and
timeouts are registered outputs of the error unit. ``sf_init_done`` rises
once the init sweep has written every set, and no input credit is granted
before it.

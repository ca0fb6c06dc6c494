Protocol models
===============

Two Murphi models check the protocol and the lookup pipeline at the smallest
sizes at which requests collide. ``make model`` runs them with rumur,
outside CI. Each run has a five-minute limit, and a run that does not finish
in that time counts as failed, not passed.

Message model
-------------

``dv/murphi/mhn_msg.m`` models three caching requesters and the home at the
level of messages. Requesters hold the full line states (I, UC, UCE, UD, SC,
SD) and a data value of one bit, store to lines they hold unique, drop clean
lines silently, and answer snoops with every answer the specification
allows. One requester's node-table slot is untrusted, and the model
covers each choice of that slot. Each requester and line has one slot per
channel, and the slots are delivered in any order, so a snoop can overtake
a response to the same node. The home keeps the filter (presence and owner,
written once per transaction at L4), the hazard chain in arrival order with
its release rule, forwarded snoops to trusted owners only, posted writes
with collapse of whole lines, and back-invalidations.

It checks, as invariants: single writer or many readers; the filter
together with the pending invalidations is a superset of the holders, and
the owner names every node that may hold a unique or dirty state; every
valid copy and every CompData carries the newest value (a ReadOnce may
carry the value at its owner's answer); no dirty data is lost when a line
is quiet, except where MakeInvalid or ReadOnceMakeInvalid discards it; a
persist CMO completes only after the newest data reached memory; and no
deadlock (while any transaction is under way, some protocol step is
enabled). A message a state does not expect fails an assertion.

All the requests together do not finish in five minutes, so each run checks
one family beside ReadShared, ReadUnique and WriteBackFull:

======  ==========================================================
family  requests
======  ==========================================================
0       ReadPreferUnique, ReadOnce, Evict
1       MakeReadUnique, CleanUnique
2       WriteEvictFull, CleanShared, CleanSharedPersist
3       ReadOnceCleanInvalid, ReadOnceMakeInvalid, MakeInvalid,
        CleanInvalid
4       MakeUnique
5       StashOnceShared with DataPull and decline
6       back-invalidations only
7       atomics (read-modify-write at the home)
8       WriteUniqueFull
======  ==========================================================

What it leaves out:

* Two lines. At two lines no family finished within five minutes (the
  queues were still growing past 7 million states), so the runs use one
  line. Interactions between lines through shared resources are covered
  only by the pipeline model.
* Requests of different families meeting on one line.
* More than two requests outstanding in the whole system, and more than one
  per requester.
* Livelock. Rumur's liveness property made every run too slow, so only
  deadlock is checked.
* UDP and partial lines, WriteNoSnp, ReadNoSnp, ReadClean and
  ReadNotSharedDirty (the same table rows as ReadShared), StashOnceUnique,
  the Sep forms, WriteUnique*Stash, retries and credits, timeouts,
  quarantine and errors.

What it found:

* A MakeReadUnique whose requester answered a forwarded SnpShared with I
  while the MakeReadUnique waited got a dataless grant for a line it no
  longer held, because the filter keeps that requester present. The
  specification now says a requester waiting for MakeReadUnique keeps its
  copy on snoops that do not invalidate it. The case is the directed test
  ``dv/tests/cases/mru_fwd_race.txt``.
* Three faults of the model itself, fixed: a ReadOnce that may legally
  return the value at its owner's answer, an Evict that must give up the
  line when it is sent, and a copy-back whose requester the filter drops at
  L4 while the line is still held.

Results of the last run of each family (one line, rumur with eight threads
on this machine, each family alone or beside one other run):

======  ============  ========  ====================================
family  states        time      result
======  ============  ========  ====================================
0       3,159,690     283 s     no error
1       1,689,978     60 s      no error
2       1,954,666     85 s      no error
3       2,635,158     89 s      no error
4       922,782       35 s      no error
5       2,615,802     95 s      no error
6       677,868       40 s      no error
7       783,576       59 s      no error
8       4,401,873     263 s     no error
======  ============  ========  ====================================

Family 8 (WriteUniqueFull) finishes only when every WriteUniqueFull writes
the same value, so a write of the value the line already holds is not
checked. Families 0 and 8 are close to the limit, and a slower machine can
push them over.

Pipeline model
--------------

``dv/murphi/mhn_pipe.m`` follows the lookup pipeline and the tracker cycle by
cycle, with the one stall and the one bypass the design has. One rule is one
clock cycle, and its parameters are the inputs of that cycle: the line whose
active entry finishes its outstanding work, the replay the arbiter picks when
several are ready, whether the head of the filter write queue drains, and
which way L4 takes when the replacement rules leave a choice. A request
reaches the ingress register through a rule of its own between two cycles.
The register is written at a clock edge either way, so this reaches the same
states as a request input of the cycle, with far fewer rule instances to try
per state.

The model holds:

* the filter RAM row of one set (per way a valid bit, the tag, a presence
  bit per requester and the owner) and a write queue of whole set rows;
* the ingress register and the L2, L3 and L4 registers, each with its
  tracker entry, the row read and the ways pinned in L2;
* the tracker entries with line, requester, request, chain link, recorded
  way, credited flag and the holders the entry invalidates at completion;
* which requesters hold a copy of each line, updated when an entry
  completes.

Requests are cut down to three. ReadShared adds the requester. ReadUnique
makes it the only holder and the owner, and the other holders lose their
copies when the entry completes. WriteBack, which also stands for Evict,
removes the requester from the filter at L4 and its copy at completion.

The rules are those of the specification and the microarchitecture notes:

* A lookup enters L1 only when no lookup is in L2, L3 or L4 (with one set,
  every lookup is in the same set), and only when the queued rows plus the
  lookups in L2 to L4 leave room for its own row. Replays win L1 over new
  requests. L2 takes the newest queued row over the row read in L1, and a
  queued row never drains in a cycle whose L1 reads the set.
* At L1 a new request is compared with the tracker. It is retried when no
  entry is free beyond the reserve and the unused grants, or when its line
  already has as many entries as the chain cap. Otherwise it is linked
  behind the tail of its line's chain, or takes an entry and a lookup. A
  release and a link to the same line in one cycle make the new entry head
  at once.
* At L4 a hit updates its way. A miss takes an invalid way, else a way not
  pinned in L2, and the victim's presence moves into a back-invalidation
  entry at the head of the victim line's chain. When every way is pinned or
  no entry is free for the back-invalidation, nothing is written and the
  head looks the line up again later. Every other lookup writes its whole
  set row into the queue.
* With ``CREDITS`` set, a retried requester is owed a credit, a grant
  reserves an entry, and a credited request is never retried and ignores
  the chain cap. Its grant counts until the request is head of its chain.

==========================  ======================  =========================
item                        model                   specification
==========================  ======================  =========================
requesters                  2                       16 caching slots
lines                       3, in one set           any
ways per set                2                       12
tracker entries             4, one kept for         128, four kept for
                            back-invalidations      back-invalidations
chain cap                   2                       4
write queue                 2 rows                  8 rows
grants counting at once     1 (``CREDITS`` set)     2
requests outstanding        2 per requester,        not limited by the slice
                            3 in all
==========================  ======================  =========================

The checks:

* Invariants. Every waiting entry is linked from exactly one entry of its
  line, each line with entries has exactly one head, and the walk from the
  head reaches every entry of the line. A line has at most one active entry.
  Every lookup sits in exactly one pipeline stage. A line sits in one way at
  most, and a recorded owner is present. The filter view (the RAM row
  overlaid by the newest queued row), together with the holders that active
  ReadUnique and WriteBack entries and back-invalidation entries still have
  to invalidate, covers every holder.
* Assertions. The write queue never overflows. When a back-invalidation is
  written, no lookup of the victim line is in flight, no entry of it has
  finished its lookup, and it has no other back-invalidation. A row copy
  that a newer queued row shadows is kept undefined, so a read of one stops
  the search.
* Liveness. From every state, a state with every tracker entry free and the
  ingress register empty can be reached, so every entry can retire. This is
  a "can reach" property, so it does not show that one entry cannot be
  starved by others.

What it leaves out: the protocol behind the three requests (snoops, answers,
data, unique and dirty holder states), posted writes and collapse, silent
drops of clean copies, pseudo-LRU state (any way the rules allow may be
taken), other filter sets and banks, the release sweep, atomic operand slots
and credit timeouts. Three requesters and unique holder states were left
out for run time. ``make model`` runs with at most three requests in
flight. The run with four (``MAXALL`` set to 4) is in the table below, and
it was left out of ``make model`` to keep a margin below five minutes on a
loaded machine. Credited requests are in the model but checked only with
``CREDITS`` set, which takes longer than five minutes.

==========================  ==========  ============  ========  ==========
run                         states      rules fired   time      result
==========================  ==========  ============  ========  ==========
``make model`` (mhn_pipe)   894,178     3,118,251     128 s     no error
``MAXALL`` set to 4         1,334,585   4,849,990     169 s     no error
``CREDITS`` set             10,433,472  37,738,339    1,657 s   no error
==========================  ==========  ============  ========  ==========

The last two rows were run on a copy of the model with the constant
changed. Every run uses eight threads. The search itself takes 14 s of the
128 s. Rumur proves the liveness property afterwards on one thread, which
takes the rest, so the time grows with the state count much faster than the
search.

Deliberate faults, each applied to a copy of the model (never to the model
itself) and run once, show that the checks can fail:

.. list-table::
   :header-rows: 1
   :widths: 46 42 12

   * - fault
     - first failure
     - cycles
   * - no same-set rule
     - superset check
     - 5
   * - a release and a link in one cycle leave the new entry behind the
       released one
     - no entry lost from a chain
     - 5
   * - no forwarding from the queue in L2
     - read of a shadowed row; with shadowed rows kept, the superset check
     - 8
   * - a queued row drains in a cycle whose L1 reads the set
     - as above
     - 8
   * - the victim is chosen without regard to pins
     - assertion: the victim line has an entry that finished its lookup
     - 13
   * - the back-invalidation is not put ahead of a woken head that has not
       looked up
     - one head per chain
     - 13
   * - a full write queue never drains
     - liveness
     - 17
   * - lookups stall only on a full queue
     - none (see below)
     - --

In the no-same-set-rule case, a requester's ReadUnique misses on line A, and
its ReadShared to line B of the same set enters L1 one cycle later. B reads
the row in L2 before A's row is queued, so B's row, written at L4, drops A.
When A completes, the requester holds A and the filter does not show it.
In the release-and-link case, a ReadShared reaches L1 in the cycle the only
entry of its line completes, and is linked behind that entry, so nothing
ever wakes it.

What the model showed about the design:

* With one set, stalling only on a full queue is the same rule as counting
  the lookups in flight, so that fault finds nothing here. With several
  sets, lookups of other sets already in L2 to L4 can push rows into a
  queue that was one short of full when the next lookup entered L1. The
  stall rule should count them, as the model does.
* A new entry is written in L2, but the CAM compare of the next request is
  in L1. The model makes an entry visible to the CAM from the cycle after
  its own L1, so the tracker must compare a request in L1 with the entry
  being written in L2.
* A victim line never has an entry that finished its lookup, because its
  way would be pinned, so a back-invalidation always becomes the head of its
  chain. The specification's case "right behind the active entry" does not
  arise. Read as a woken head that has not looked up yet, it would contradict
  "ahead of every entry that has not yet looked the line up", which the
  model follows.
* At this size a lookup never lacks an entry for its back-invalidation,
  because three lines in two ways allow one back-invalidation at a time and
  the reserved entry covers it. Copies of the model that stop when a given path
  is taken reached every other path named above: the same-set and queue
  stalls, a drain held by an L1 read, both retries, a redone lookup with
  entries behind it, a back-invalidation ahead of a woken head and on an
  empty chain, a link made head in the cycle of the release, two replays
  ready at once, a write queue full, and a victim chosen between two ways.
  With ``CREDITS`` set they also reached a credited request linked into a
  chain already at the cap.

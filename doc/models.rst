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

``dv/murphi/mhn_pipe.m`` models the L1 to L4 lookup pipeline cycle by cycle:
the same-set rule, the write queue of whole set rows with forwarding at L2,
the tracker CAM and hazard chains (including a release and a link in the
same cycle), the chain cap, retries, pinned ways, replacement, and
back-invalidation entries written at the head of the victim's chain through
the second CAM port. The comment block at its top gives its size and what
it leaves out.

The checks are: no entry is lost from a chain, each line has at most one
head, at most one looked-up non-posted entry per line, and the filter view
(RAM overlaid by the newest queued row) with the pending invalidations and
back-invalidation entries is a superset of the holders. An earlier version
of the model ran without error in 312 s (2,652,368 states), over the
five-minute limit on a loaded machine; the model was then cut down further.
The committed model runs without error in 152 s (894,178 states, eight
threads).

Copies of an earlier version with one rule taken out, run once each, show
that the checks can fail: without the same-set rule, without write-queue
forwarding, or with a queued row drained into a bank during an L1 read, the
superset check fails; without the same-cycle release and link rule, an
entry is lost from its chain; with back-invalidation entries put at the
chain's tail, an assertion fails. Two weakened copies found nothing: a
write queue that stalls lookups only when full (the model's queue of two
rows never overflows with three tracker entries) and a victim choice that
ignores pinned ways (a pinned way's line always has an active head, which
the model cannot evict at this size).

Formal proofs of the write engine
=================================

We prove the write engine (``ckb_wr``) at four write trackers and one port, with the ordering,
ownership, completion and progress properties that random simulation reaches least often.
``make formal`` runs every proof in parallel and fails unless each one passes. The same properties
run as concurrent assertions in the simulator during the write-engine unit tests and the top-level
tests.

Setup
-----

The proofs need SymbiYosys, Yosys with its ``read_slang`` front end, ``yosys-abc`` and yices.

The properties live in one checker, ``ckb_wr_props``, which is bound into every instance of
``ckb_wr``. It reads the engine's ports and a few internal events: allocation, merge, commit
decision and line end, the registered grant and write-ack, the snoop give-up vector, the link-loss
pulse and the registered flush and ``RETRY_MAX``. It keeps its own shadow state (live lines per
tracker, get-ownerships and grants seen at the fabric side, sequence numbers per domain, B counts
per ID and per burst slot) and asserts on that state. The simulator checks every domain, slot and
ID. The proof follows one of each, chosen freely at the start and then held, which covers them all.

The proof harness ``ckb_wr_formal`` drives the engine with these sizes and limits:

- four trackers (``NumTrk``), one port, two AXI IDs and four line addresses, so that lines of one
  domain, lines of one address and snoops meet often;
- 96 burst slots, 64 domains and 8-bit sequence numbers, because these are package constants and
  not parameters of the engine;
- at most four write-lines awaiting their write-ack at the fabric.

The front end and the fabric are assumptions that follow the specification:

- Line entries of a burst arrive together, keep the burst's ID, and hold while not taken. A
  write entry has a nonzero mask.
- A grant names a tracker with a get-ownership outstanding, and write-acks return in write-line
  order (H9) with the write-line's slot, domain and sequence number.
- Responses arrive only while the link is up. Flits shown in the two cycles after the link falls
  are discarded, and a link that fell stays down for at least 8 cycles.
- Snoops may arrive at any time for any of the four lines. Credits and ready signals are free.
- Software clears a failed domain only while no tracker is busy, the intake is empty and no
  burst is half taken. The specification asks only that the domain's open bursts be answered.
- Error injection is off. Flush, forced flush and the timeout tick are free, with a forced flush
  only inside a flush.

Covers in the harness (task ``reach``) show that the bounded depths reach the states that matter:
two ordered write-lines of one domain, a snoop that takes an owned line back, a merge, a second
get-ownership of one line, a B without error for the followed slot and a flush that ends after a
forced end.

The read data of the write buffer is left free, and the tracker proofs also leave every output of
the burst table free (slot numbers, B traffic). Both are sound abstractions, because the properties
of those proofs do not depend on the values. The proof scripts simulate the reset cycle and start
from the state it leaves, so that the reset logic folds away.

Properties
----------

Each proof task checks one group of properties. An unbounded proof uses property-directed
reachability (``abc pdr``). A bounded proof is a bounded model check from reset (``abc bmc3``, or
``smtbmc`` with yices for the burst table), to the depth given in clock cycles. The times are
wall-clock times of each task in one ``make formal`` run, with all nine tasks in parallel on a
shared 8-core machine, front end included. The whole target took about 8.5 minutes. The per-task
limit is 900 seconds.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
     - Task
     - Kind
     - Result
     - Time
   * - ``p_order_seq``
     - Ordered write-lines of a domain leave with consecutive sequence numbers.
     - ``order``
     - bounded, 20 cycles
     - pass
     - 309 s
   * - ``p_order_older_resolved``
     - An ordered line is written only when no older line of its domain is still live.
     - ``order``
     - bounded, 20 cycles
     - pass
     - 309 s
   * - ``p_own_write``
     - A line is written only while its tracker holds a grant for it.
     - ``owner``
     - bounded, 15 cycles
     - pass
     - 258 s
   * - ``p_own_request_once``
     - A get-ownership leaves only for a tracker that neither requests nor owns, and for a line no
       other tracker requests or owns.
     - ``owner``
     - bounded, 15 cycles
     - pass
     - 258 s
   * - ``p_own_one_per_line``
     - At most one tracker requests or owns a line.
     - ``owner``
     - bounded, 15 cycles
     - pass
     - 258 s
   * - ``p_own_none_after_flush``
     - No ownership is held when the flush reports done.
     - ``owner``
     - bounded, 15 cycles
     - pass
     - 258 s
   * - ``p_own_none_after_link_loss``
     - No release-class message or data beat leaves in the cycle after a link loss.
     - ``link``
     - unbounded
     - pass
     - 160 s
   * - ``p_alloc_free_tracker``
     - A line is allocated only to a tracker with no live line.
     - ``lines``
     - unbounded
     - pass
     - 285 s
   * - ``p_end_live_tracker``
     - A line ends only on a tracker with a live line, so every allocated line ends at most once.
     - ``lines``
     - unbounded
     - pass
     - 285 s
   * - ``p_b_once_per_burst``
     - A B leaves for an ID only while a burst of that ID has taken its last entry and is not yet
       answered.
     - ``burst``
     - bounded, 12 cycles
     - pass
     - 416 s
   * - ``p_b_after_lines``
     - A B leaves only when no tracker holds a line of its burst and every write-line sent for it
       is acknowledged.
     - ``burst``
     - bounded, 12 cycles
     - pass
     - 416 s
   * - ``p_commit_bound``
     - An owned head whose fabric accepts and has credits is committed within 16 cycles.
     - ``commit``
     - bounded, 30 cycles
     - pass
     - 485 s
   * - ``p_retry_bound``
     - A line issues at most ``RETRY_MAX + 1`` get-ownerships.
     - ``retry``
     - bounded, 24 cycles
     - pass
     - 226 s

The covers of task ``reach`` (195 s) were reached at these depths, so the bounded tasks see them:
a flush done after a forced end with nothing in flight at cycle 3, a merge at 5, a snoop give-up at 9, a second
get-ownership of one line at 11 and two ordered write-lines of one domain at 15. Task
``reach_burst`` (352 s) reached a B without error for the followed slot at cycle 7. The tracker
proofs leave the burst table free, so B traffic is covered only by the ``burst`` task.

The simulator checks a looser commit bound, ``2 * NumTrk + 12`` cycles, because at 48 trackers a
head can wait behind every other tracker.

The commit bound and the intake hold
------------------------------------

The first run of ``p_commit_bound`` failed at cycle 24. Its trace had an owned head, which was
also its domain's tail, held out of commit selection by the intake for as long as one-line entries
to its line kept arriving. The intake held the tail whenever a same-line entry was in its act
stage, whether or not the entry could merge. Entries dropped because their domain had failed held
it too, and so did an entry stalled for a free tracker while the tail had answered a snoop PENDING,
although only that tail's commit could free one. The intake now gives no merge candidate to an
entry that will be dropped, and holds the tail only while it can still take the merge. The proof
passes at 30 cycles.

The bound failed again at step 24 once the intake took one entry per cycle and merged one row in a
single cycle. One-row merges into an owned head held it out of selection in every cycle, and a
one-cycle merge never made the tracker not ready. The intake now gives no merge to a tail that was
ready for commit selection in the cycle before, and the entry waits for that commit instead. The
proof passes at 30 cycles again.

Limits of the proofs
--------------------

- The slot, domain and sequence sizes are package constants, so the proofs run at the full 96
  slots and 64 domains. Only two domains and four lines are ever used.
- ``p_b_after_lines`` stops after the first forced end (a forced flush end or a link loss), as
  the watchdog's B check does, because a forced end answers the bursts it touches at once.
- ``p_b_after_lines`` does not wait for the write-ack of a line merged into an older burst's
  tracker. It only checks that the tracker has ended.
- ``p_commit_bound`` counts only cycles in which the fabric accepts, credits are free and no
  flush runs. A merge that writes two rows or reads the buffer makes its tracker not ready while
  it runs. The intake gives no merge to a tail that commit could select, so one-cycle merges
  cannot hold a ready tail back.
- ``p_retry_bound`` assumes that ``RETRY_MAX`` does not change while lines are in flight.
- The engine drops a line in its commit pipeline at a link loss only if the link is still down
  when the line is decided. The harness keeps the link down for 8 cycles after a fall.

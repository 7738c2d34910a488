Formal proofs
=============

We prove the write engine (``ckb_wr``) at four write trackers and one port, with the ordering,
ownership, completion and progress properties that random simulation reaches least often.
``make formal`` runs every proof in parallel and fails unless each one passes. The same properties
run as concurrent assertions in the simulator during the write-engine unit tests and the top-level
tests. The home node's lock unit and ingress scheduler are proved in the same way (see Home node
below).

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
     - A line issues at most ``RETRY_MAX + 1`` get-ownerships, with the largest ``RETRY_MAX`` since
       its first one was decided.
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
- The harness holds ``RETRY_MAX`` still, so the proof of ``p_retry_bound`` does not cover a change
  while lines are in flight. The write engine's unit test ``retryswap`` checks the property in the
  simulator while ``RETRY_MAX`` drops and rises again.
- The engine drops a line in its commit pipeline at a link loss only if the link is still down
  when the line is decided. The harness keeps the link down for 8 cycles after a fall.
- The harness lowers the flush only while no write tracker is busy, as the control unit does,
  which takes resume only in the safe state and never after a forced end. A flush drops waiting
  trackers at once without handing their line back to the tracker they waited for, so a flush that
  ended earlier could let a new line request ownership beside that tracker. The simulator asserts
  the condition (``a_flush_ends_idle``).

Home node
---------

We prove the home node's lock unit (``ckb_hn_lock``) and ingress scheduler (``ckb_hn_arb``) from
their ports alone, at two and three agents. ``make formal`` runs these tasks beside the write
engine's, from ``dv/formal/ckb_hn_lock.sby`` and ``dv/formal/ckb_hn_arb.sby``. Each property is
also a concurrent assertion. The lock unit's checker, ``ckb_hn_lock_props``, is bound into the unit
and the scheduler's checker, ``ckb_hn_arb_props``, into the scheduler, in every simulation of the
home node's top level (file list ``dv/tb/hn_sim.f``), so ``make test`` runs them in every home
node test module on the simulator and on Verilator.

Lock unit model
~~~~~~~~~~~~~~~

The checker keeps its own model of the lock nodes: ``LocksPerAgent`` nodes per agent, each with
its line address, hold bit and ``txn``, and an age order over all nodes, so that a lock is handed
to the oldest waiting node of its line. The model decides each message in the cycle after it is
taken, as the unit does, and drops a message whose agent's link is down by then. A link-down
removes the agent's nodes in the cycle after it is first seen, behind the message taken in that
cycle. The answers the model expects are kept per agent in decision order. The lock-grants that
link-downs hand on are marked and may be matched in any order among themselves, as the lock rules
allow.
Lock errors wait in a queue of their own for their fault event.

A second record follows the locks that each agent holds as the pins show them, from lock-grants
without ``err`` and from unlocks. Mutual exclusion is checked on that record.

Harnesses
~~~~~~~~~

``ckb_hn_lock_formal`` drives the lock unit with these sizes and limits:

- two agents (``NumAgents``). ``LocksPerAgent`` is a constant of ``ckb_hn_pkg``, not a parameter
  of the unit, so the proofs run at its value of four nodes per agent;
- three lock lines at fixed addresses, two in one 4 KiB page and one in the next, so that an
  agent can run out of nodes. The window's base and limit pages are free and held from the first
  cycle, so each line may fall inside or outside it;
- free low two bits of ``txn``, the other bits zero.

The agents are assumptions that follow the specification:

- One message per cycle over all agents, and none from an agent whose link is down.
- The answer ready signals are free.
- A link-down lasts at least two cycles and ends only after the unit has shown done for that
  agent, as the agent port waits for done before it raises the acknowledge again.
- For the mutual exclusion task only, an agent unlocks a lock only once its lock-grant has reached
  it, or as a stale unlock of a lock for which it has no node and no lock message in flight.

``ckb_hn_arb_formal`` drives the scheduler at three agents. Queue heads are free but hold until
taken while the link is up, carry their own agent number and a kind of their class. Caps are free
in every cycle and come a cycle ahead, as the register file gives them to the scheduler. Tracker
and write-entry counts stay within the table's sizes, the trackers held and the free ones add up to
32, and a count rises only by the admission that the table took in the cycle before. The lock
window and served range are free.

Properties
~~~~~~~~~~

A bounded proof is a bounded model check from reset with ``abc bmc3``, to the depth given in clock
cycles. The unbounded one uses ``abc pdr``. Times are wall-clock seconds of each task on a shared
8-core machine, front end included. The lock unit's come from one run of
``dv/formal/run.sh build/formal 2 dv/formal/ckb_hn_lock.sby``, the lock proof alone with two jobs
while other jobs loaded the machine, which took 668 seconds. The scheduler's come from
one run of ``dv/formal/run.sh build/formal 2 dv/formal/ckb_hn_arb.sby``. The whole ``make formal``
with the write engine's tasks was not timed.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
     - Task
     - Kind
     - Result
     - Time
   * - ``p_answer_known``
     - Every lock-grant taken at the pins is one the model expects, so none is duplicated.
     - ``lock_answer``
     - bounded, 10 cycles
     - pass
     - 393 s
   * - ``p_answer_order``
     - The lock-grant taken is the agent's oldest expected one, with its ``txn``, line address and
       ``err``, so a lock is handed on in arrival order. Hand-ons of one link-down may come in any
       order.
     - ``lock_answer``
     - bounded, 10 cycles
     - pass
     - 393 s
   * - ``p_model_room``
     - The checker's answer and error queues never overflow.
     - ``lock_answer``
     - bounded, 10 cycles
     - pass
     - 393 s
   * - ``p_answer_bound``
     - An expected answer is taken within 2 cycles in which its agent is ready, so none is lost.
     - ``lock_progress``
     - bounded, 12 cycles
     - pass
     - 360 s
   * - ``p_hand_on_bound``
     - A lock-grant handed on by a link-down is taken within 7 cycles in which its agent is ready
       and at most one agent has link-down work left.
     - ``lock_progress``
     - bounded, 12 cycles
     - pass
     - 360 s
   * - ``p_take_bound``
     - A message is taken within 4 cycles in which every agent is ready, no link-down is being
       worked off and no agent whose link is up is owed more lock-grants than its answer queue
       holds (4).
     - ``lock_live``
     - bounded, 14 cycles
     - pass
     - 361 s
   * - ``p_done_bound``
     - A down agent's done rises within 8 cycles in which no other agent has link-down work left.
     - ``lock_live``
     - bounded, 14 cycles
     - pass
     - 361 s
   * - ``p_done_all_bound``
     - A down agent's done rises within ``NumAgents`` times 4 plus 4 cycles (12 at two agents).
     - ``lock_live``
     - bounded, 14 cycles
     - pass
     - 361 s
   * - ``p_kept_stop``
     - No lock message is taken while an agent whose link is up is owed more lock-grants than its
       answer queue holds, so a kept lock-grant goes ahead of later messages.
     - ``lock_kept``
     - bounded, 13 cycles
     - pass
     - 776 s
   * - ``p_kept_bound``
     - An agent whose link is up is owed no more lock-grants than its answer queue holds within 4
       cycles in which it is ready and no link-down is being worked off.
     - ``lock_kept``
     - bounded, 13 cycles
     - pass
     - 776 s
   * - ``p_mutex``
     - A lock-grant without ``err`` never names a lock that any agent holds at the pins.
     - ``lock_mutex``
     - bounded, 10 cycles
     - pass
     - 404 s
   * - ``p_done_up``
     - Done is high in every cycle after one in which the agent's link was not down.
     - ``lock_down``
     - bounded, 10 cycles
     - pass
     - 396 s
   * - ``p_answer_none_down``
     - No lock-grant is offered to an agent from the third cycle of its link-down on.
     - ``lock_down``
     - bounded, 10 cycles
     - pass
     - 396 s
   * - ``p_answer_hold``
     - An offered lock-grant stays unchanged until taken, unless its agent's link goes down.
     - ``lock_down``
     - bounded, 10 cycles
     - pass
     - 396 s
   * - ``p_fault_known``, ``p_fault_code``, ``p_fault_bound``
     - Every lock error is logged once, in decision order, within 2 cycles, as ``HFC_RANGE`` for a
       lock outside the window and ``HFC_LOCK_ERR`` for the others, with the agent as index.
     - ``lock_down``
     - bounded, 10 cycles
     - pass
     - 396 s
   * - ``p_arb_one_acq``, ``p_arb_one_rel``, ``p_arb_one_lock``, ``p_arb_up``
     - At most one acquire, one release-class message and one lock message are taken per cycle,
       each from an agent whose link is up.
     - ``arb_safe``
     - unbounded
     - pass
     - 56 s
   * - ``p_arb_adm_acq``, ``p_arb_adm_rel`` and their ``_same`` twins
     - Each take is admitted in the next cycle, and only then, with its agent, kind, ``txn`` and
       line address.
     - ``arb_safe``
     - unbounded
     - pass
     - 56 s
   * - ``p_arb_cap``, ``p_arb_free``
     - An acquire is taken only while its agent, with the admission in flight, holds fewer
       trackers than its cap, and a tracker is free beyond that admission.
     - ``arb_safe``
     - unbounded
     - pass
     - 56 s
   * - ``p_arb_wr_cap``, ``p_arb_wr_gap``, ``p_arb_rel_room``
     - A write-line is taken only under its agent's write cap, with a write entry free and no
       write-line taken in the cycle before, and a release-class message only with room in the
       table's release queue.
     - ``arb_safe``
     - unbounded
     - pass
     - 56 s
   * - ``p_arb_acq_turn``
     - An acquire is taken within 4 cycles in which it could be taken, a tracker freed in a cycle
       counting from the next.
     - ``arb_acq_turn``
     - bounded, 16 cycles
     - pass
     - 13 s
   * - ``p_arb_rel_turn``
     - A release-class message is taken within 4 cycles in which it could be taken, a write entry
       freed in a cycle counting from the next.
     - ``arb_rel_turn``
     - bounded, 16 cycles
     - pass
     - 12 s

The covers of task ``lock_reach`` were reached at these depths: a lock handed on by an unlock and
one handed on by a link-down at cycle 6, a handed-on lock-grant taken at 7, a lock error with all
four of an agent's nodes in use at 9, and a lock-grant to an agent whose link went down while it
held a node and came up again at 11. The last lies beyond the depth of ``lock_answer``, so that
proof does not reach an agent that comes back. Task ``lock_reach_polite`` reached the same covers
under the mutual exclusion task's assumption, with the hand-on by an unlock at cycle 7. Task
``arb_reach`` reached both admissions in one cycle with an acquire waiting, and an admission that
fills an agent's cap, at cycle 3, and a cap below the trackers its agent holds at cycle 4.

Release-class starvation
~~~~~~~~~~~~~~~~~~~~~~~~

``p_arb_rel_turn`` first failed at cycle 6. In that trace agent 2 shows a write-line, agents 0 and
1 show releases, and the table has a write entry free only in every second cycle. The rotation,
which went on after the agent served last, picked agent 1 in every cycle in which agent 2 could be
taken, so agent 2 waited without bound. An acquire whose cap is lowered and raised again meets the
same rotation. Both classes now go to the waiting agent served least recently (see the ingress
scheduler in the design notes), and both properties pass at 16 cycles with the caps free. Their
bound of 4 cycles is exactly what the design meets: the two other agents once each, and the first
cycle after reset, in which the registered cap checks still hold their reset value.

Limits of the home node proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The lock proofs are shallow (10 to 14 cycles), because the model checks each answer against the
  unit's, and each further cycle took about ten times as long as the one before. Beyond that depth
  only simulation checks the properties.
- Two agents only. Hand-ons between three agents, two link-downs in one cycle and the kept
  lock-grants of two agents at once are left to simulation. The lock unit's testbench binds the
  checker at four agents with random link-downs of up to two agents at a time.
- The two-agent proofs reach only short link-downs that overlap, so ``p_done_all_bound`` is met
  there with room to spare, and its value at four agents rests on simulation.
- The lock lines are fixed, so the unit's address compare is proved only on the bits in which
  they differ. In simulation the checker compares the addresses the tests use.
- Done is checked by its bound and by what a returning agent is answered. The proofs do not reach
  a returning agent (see the covers), and we have not checked that a top-level test brings an
  agent back and locks again.
- The unit drops a message whose agent's link falls in the cycle after it is taken, without an
  answer or a fault event, which the specification allows as a flit not yet applied. The fault
  check is off for an agent in link-down.
- ``grant_event_o`` and ``err_event_o`` are not checked.
- The scheduler's lock message path, its lock-window and range marking and ``rel_entry_o`` are not
  checked, and nothing here checks that release-class messages go ahead of acquire work, since the
  two classes are admitted on separate paths.

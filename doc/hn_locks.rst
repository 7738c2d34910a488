Locks
-----

The home runs hardware-queued locks for its agents. A lock is one line address inside the lock
window, the range of 4 KiB pages from the lock window's base page to its limit page, both included.
The window is empty while the limit is below the base, as it is after reset. Lock lines are never
cached, and coherent requests inside the window are refused (see Errors).

Each agent has ``LocksPerAgent`` lock nodes. A lock that is accepted takes one of the sender's nodes,
and the nodes of one lock form a queue in arrival order. The first node of the queue holds the lock
and the others wait. A new message is compared with all nodes at once, and a lock or an unlock is
decided in the same number of cycles however many nodes are in use.

Lock and unlock
~~~~~~~~~~~~~~~

The unit takes one lock message per cycle from all agents together, and decides each one on the
queues as the messages before it have left them. An agent's lock messages are taken in the order it
sent them. They do not wait behind its write-lines, and an unlock is never held up by a memory write
(review case HN4). Its write-lines and releases do not wait behind its lock messages either. Lock messages of several agents that wait to be taken are taken in rotation by
agent, so arrival order holds from the lock unit on, and a queue keeps the order in which the unit
took its locks. The data that a lock protects is ordered by coherence, not by the lock.

.. list-table::
   :header-rows: 1

   * - Message from agent *a*
     - Condition
     - Outcome
     - Answer to *a*
   * - lock
     - no node holds or waits for the lock
     - *a*'s new node holds it
     - lock-grant
   * - lock
     - the lock has a queue, *a* has no waiting node in it
     - *a*'s new node waits at the end of the queue
     - lock-grant once the lock is handed to that node
   * - lock
     - outside the window, or *a* already waits for the lock, or all of *a*'s nodes are in use
     - lock error, no node taken
     - lock-grant with ``err`` set
   * - unlock
     - *a* holds the lock
     - *a*'s node is freed, and the next node in the queue holds the lock
     - none. The new holder's agent gets its lock-grant
   * - unlock
     - *a* does not hold the lock (stale)
     - lock error, nothing changes
     - none

A lock-grant is an RSP flit with opcode 12, the ``txn`` of the lock message that it answers, the
lock's line address and ``err``. A waiting node is sent its lock-grant when the node ahead of it is
unlocked. An error answer takes no node and leaves the queues as they were.

A lock from the agent that holds that lock is not an error. It queues behind the agent's own node and
is granted after the agent's unlock of the earlier hold. An agent that releases a lock and takes it
again at once may therefore send the second lock before the unlock, and both are served in the
intended order.

Each lock error is counted. A lock outside the window is logged as ``HFC_RANGE`` and the other lock
errors as ``HFC_LOCK_ERR``, both with the agent as index. Lock-grants without ``err`` are counted
too.

Answers
~~~~~~~

Lock-grants to one agent leave in the order the unit decided them. Each agent has its own answer
queue, and an agent that does not take its RSP flits holds up only its own lock-grants until that
queue is nearly full. From then on the lock messages of all agents wait. A lock-grant is never
dropped for want of space.

Link-down and reset
~~~~~~~~~~~~~~~~~~~

When agent *a*'s link goes down, its lock messages not yet taken are discarded with its other flits
and its unsent lock-grants are dropped. The unit then removes *a*'s nodes one per cycle:

- A lock that *a* holds is handed to the next node in its queue, which holds it at once. That
  node's agent gets its lock-grant unless its own link is down.
- A waiting node of *a* leaves its queue without an answer.

No lock message of any agent is taken while these removals run. A hand-off never waits. If the new
holder's answer queue has no room, its lock-grant is kept with the node and enters that queue as soon
as there is room, ahead of any lock message taken later. No lock message of any agent is taken while
such a grant is kept, and a kept lock-grant is dropped if its agent's link goes down, as unsent
lock-grants are. The lock-grants that link-downs hand on to one agent may reach it in any order
among themselves.

The unit reports the agent's link-down work finished once *a* holds no node. This takes only the
cycles of the removals, whatever the other agents do with their credits, and *a* gets no answer
while its link stays down.

A reset of the home frees all nodes, and all locks are free after it.

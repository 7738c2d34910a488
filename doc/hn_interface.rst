Home node interface specification
=================================

The home node (``ckb_hn``) is the directory home for one range of coherent memory. It serves up to 16
agents, I/O bridges such as Caulker-IOB and CPU clusters, over the credit-based links that the
bridge's fabric port speaks. It keeps the home copy of every line in memory behind an AXI4 master
port, records every cached copy in an inclusive snoop filter, serializes the transactions of each
line, and runs hardware-queued locks. The directory is the full-map write-invalidate scheme of the
CC-NUMA multiprocessor reference (its sections on the directory protocol and on deadlock
avoidance), scaled to 64-byte lines and to the agent count below. The reference's line size, lock
bits and crossbar are not used.

This document states what is seen at the ports and registers. A testbench written from it alone
should be able to predict every response, or know that the order between two events is free. The
flit layouts, parity rules and the link handshake are those of the Caulker-IOB interface
specification (sections Fabric messages, Credits and Link bring-up), with the home on the fabric
side, and are not repeated here.

Clock, reset and parameters
---------------------------

There is one clock, ``clk_i``, at 575 MHz, and one asynchronous active-low reset, ``rst_ni``,
synchronized on deassertion inside the home, so the home leaves reset two rising edges after
``rst_ni`` rises. While ``rst_ni`` is low, and until the internal reset is released, every ready,
valid, credit and acknowledge output is low and no port accepts a transfer.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NumAgents``
     - 4
     - agent links, 1 to 16
   * - request trackers
     - 32
     - acquire-class transactions in progress
   * - eviction trackers
     - 4
     - evictions in progress
   * - write entries
     - 32
     - write-lines and releases between application and write-ack
   * - snoop filter
     - 1,024 sets of 8 ways
     - 8,192 lines, four banks by the low set bits
   * - ``LocksPerAgent``
     - 4
     - lock nodes per agent

Only ``NumAgents`` is a parameter of the top. The other sizes are constants of ``ckb_hn_pkg``.

Ports
-----

Agent links
~~~~~~~~~~~

Each signal below is an array over agents, ``[NumAgents-1:0]``, with the per-agent width shown.
Agent *a*'s link is the mirror of the bridge's fabric port, and the bridge's ``fab_*`` signals
connect to it wire for wire (``fab_req_*`` to ``agent_req_*``, ``fab_dato_*`` to ``agent_dati_*``,
``fab_dati_*`` to ``agent_dato_*``, and so on). The agent number of a message is the link it arrived
on, so flits carry no agent field.

.. list-table::
   :header-rows: 1

   * - Channel
     - Dir
     - Signals (per agent)
     - Credit
   * - REQ
     - in
     - ``agent_req_valid_i``, ``agent_req_flit_i`` (256), ``agent_req_par_i`` (32)
     - ``agent_req_crd_o`` (2): [0] acquire class, [1] release class
   * - DAT in
     - in
     - ``agent_dati_valid_i``, ``agent_dati_hdr_i`` (16), ``agent_dati_hpar_i`` (2),
       ``agent_dati_data_i`` (256), ``agent_dati_dpar_i`` (32)
     - ``agent_dati_crd_o``
   * - SRSP
     - in
     - ``agent_srsp_valid_i``, ``agent_srsp_flit_i`` (256), ``agent_srsp_par_i`` (32)
     - ``agent_srsp_crd_o``
   * - SNP
     - out
     - ``agent_snp_valid_o``, ``agent_snp_flit_o`` (256), ``agent_snp_par_o`` (32)
     - ``agent_snp_crd_i``
   * - RSP
     - out
     - ``agent_rsp_valid_o``, ``agent_rsp_flit_o`` (256), ``agent_rsp_par_o`` (32)
     - ``agent_rsp_crd_i``
   * - DAT out
     - out
     - ``agent_dato_valid_o``, ``agent_dato_hdr_o`` (16), ``agent_dato_hpar_o`` (2),
       ``agent_dato_data_o`` (256), ``agent_dato_dpar_o`` (32)
     - ``agent_dato_crd_i``
   * - link
     - in, out
     - ``agent_link_req_i``, ``agent_link_ack_o``
     -

Memory
~~~~~~

An AXI4 master with 256-bit data, 40-bit addresses and 6-bit IDs, prefix ``m_``, carrying odd byte
parity in the scheme of the bridge's AXI pins: ``m_awaddr_par_o`` and ``m_awctl_par_o`` (5 each, the
same five control bytes), ``m_wdata_par_o`` (32), ``m_wstrb_par_o`` (4), ``m_wlast_par_o``,
``m_bpar_i`` (2), the AR twins of AW, ``m_rdata_par_i`` (32) and ``m_rctl_par_i`` (2). Every burst is
one line: ``LEN`` 1, ``SIZE`` 5, ``BURST`` INCR, an address with bits 5:0 zero, ``LOCK``, ``CACHE``,
``PROT`` and ``QOS`` zero.

- Reads use the request tracker's index as ``ARID`` and may complete in any order across IDs. The two
  R beats of a read must arrive in order with ``RLAST`` on the second.
- Writes use ``AWID`` 0, so memory completes them in issue order. ``WSTRB`` is the write-line's byte
  mask for that half. A write whose mask has no bytes in one half still sends that beat with zero
  strobes.
- W data and its parity are the bytes received on DAT in, carried unchanged. R data and its parity
  leave on DAT out unchanged.
- The home issues AW and W independently and never waits for W before AW or the reverse.

APB4 slave and fault outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``paddr_i`` (12), ``psel_i``, ``penable_i``, ``pwrite_i``, ``pwdata_i`` (32), ``pstrb_i`` (4),
``pprot_i`` (3), ``pready_o``, ``prdata_o`` (32) and ``pslverr_o``, with no wait states. An access to
an unmapped offset, or a write to a read-only register, completes with ``PSLVERR`` and changes
nothing. ``fault_irq_o``, ``fault_fatal_o``, ``fault_event_o`` and ``fault_code_o`` (5) behave as on
the bridge. The register map and fault codes are given under Registers and Errors below.

Messages
--------

The bridge's messages keep their opcodes and meaning. CPU agents add read-shared, read-unique and
the lock messages, in opcodes the bridge does not use. Every REQ flit carries the agent's ``txn``,
which the home echoes in every answer to it. Grant, write-ack and lock-grant flits carry the
request's line address. Beats of read data carry the request's ``txn`` in the DAT header.

.. list-table::
   :header-rows: 1

   * - Message
     - Channel, class
     - Opcode
     - Answer
   * - read-once
     - REQ, acquire
     - 1
     - two beats on DAT out. The home keeps no record of the reader
   * - get-ownership
     - REQ, acquire
     - 2
     - grant (opcode 7) on RSP, no data. The requester becomes owner
   * - write-line
     - REQ, release
     - 3
     - write-ack (opcode 8) on RSP, domain and sequence echoed, in application order
   * - release
     - REQ, release
     - 4
     - none
   * - snoop-invalidate
     - SNP
     - 5
     - snoop-response from the agent, ``txn`` echoing the snoop's tag
   * - read-shared
     - REQ, acquire
     - 9
     - two beats on DAT out. The reader is added to the line's sharers
   * - read-unique
     - REQ, acquire
     - 10
     - two beats on DAT out, which are the grant. The requester becomes owner
   * - lock
     - REQ, acquire
     - 11
     - lock-grant (opcode 12) on RSP once the lock is handed to the requester, or at once with error
       status
   * - unlock
     - REQ, release
     - 13
     - none

An REQ flit with any other opcode, or with ``rel_class`` not matching its opcode's class, is a
protocol fault of the agent (``HFC_NO_CREDIT``, see Errors) and the flit is dropped. The two beats of
read data leave beat 0 first. Beats of different transactions toward one agent may interleave.

A CPU writes back a dirty line with a write-line with a full mask, gives up a clean owned line with a
release, and may drop a shared copy silently. A snoop-invalidate asks the agent to give up every copy
of the line.

Directory state
---------------

Each filter entry holds a line's tag, a presence bit per agent and an owner (valid bit and agent). A
line is uncached (no entry), shared (presence bits, no owner) or owned (an owner, no presence bits).
The filter is inclusive: every copy held by an agent has an entry. A line's set is the low 10 bits
of its line address (address bits 15:6), and its bank the low two bits of the set. A read-once reader is never
recorded. An entry whose line is neither owned nor shared is freed, unless a transaction of that line
is in progress, in which case that transaction frees it when it ends.

Acquire-class requests
----------------------

Transactions of one line are serialized. An acquire-class request is admitted when a request tracker
is free and its agent holds fewer than its cap (``TRK_CAP``) of them. Once admitted it waits behind
every earlier admitted request of the same line and then runs alone on that line (H1). Its outcome,
with *a* the requester:

.. list-table::
   :header-rows: 1

   * - Request
     - Snooped
     - Then
     - Entry afterwards
   * - read-once
     - the owner, if there is one and it is not *a*
     - memory read, data to *a*
     - unchanged, owner cleared if snooped
   * - read-shared
     - the owner, if there is one and it is not *a*
     - memory read, data to *a*
     - owner cleared if snooped, *a* added to the sharers
   * - get-ownership
     - every sharer and the owner except *a*
     - grant
     - owner *a*, no sharers
   * - read-unique
     - every sharer and the owner except *a*
     - memory read, data to *a*
     - owner *a*, no sharers

Waits:

- H5. A read-shared, get-ownership or read-unique from the recorded owner first waits until a
  release-class message from that owner has been applied, and is then decided again on the entry as
  it stands. A read-once never snoops its requester and never waits for it.
- A snoop answered RETURNED removes that agent's copy. A snooped sharer is removed on either
  answer. PENDING from the owner makes the request wait until that agent is no longer the owner,
  which may already be the case when PENDING arrives, because a release-class message from it was
  applied after the request was decided. PENDING from an agent that is not the owner ends that snoop
  at once. The request goes on once every snoop is answered and no wait remains.
- A read-once that snoops nobody leaves the entry as it is, also when the reader is the owner.
- A memory read of a line waits until every write of that line applied before it has its AXI write
  response, so a read returns every write applied at the home before it.

A request that must record *a* on a line with no entry takes a free way of the line's set. A way is
free when it holds no line, or holds a line that no agent holds any more and that no request holds.
If no way is free, a victim is chosen among the ways that no request holds. A request holds a way
from the moment the snoop filter gives it one (a hit, also one that waits under H5, an allocation or
a victim) until it ends. An
eviction tracker then takes the victim line, which from then on counts as a transaction of that line
and runs after any request of that line already admitted. It reads the victim's holders as they
stand once it runs, snoops every one of them, waits for every PENDING owner's release-class message,
and hands the way to the request. The victim's way stays reserved until that hand-over, and nothing
else can take or free it. If every way of the set is held, or no eviction tracker is free, the
request waits until a request holding a way of that set ends. The victim choice among the ways that
no request holds is free.

A read-once, a read-shared and a read-unique are answered with two beats of DAT out. A get-ownership
is answered with a grant on RSP. The answer leaves only after the entry shows the request's outcome.

Release-class messages
----------------------

Release-class messages of one agent are applied in arrival order, never wait behind acquire-class
work (H4), and pass the per-line serialization. A write-line is applied only once both of its data
beats have arrived on its agent's DAT in, paired with write-lines in arrival order. The two beats
of one write-line may arrive in either order, and each is placed by its ``beat`` bit. Applying one
takes a write entry, so a write-line waits while every write entry is busy, and the agent's later
release-class messages wait behind it.

- A write-line from the owner is written to memory with its byte mask as strobes, clears the owner,
  and is acknowledged once memory has answered its write. The line counts as written at the home from
  the cycle it is applied, and every read that is decided after that returns its bytes.
- A write-line from an agent that is not the owner is stale: it is not written, is counted and is
  acknowledged with error status (H4).
- A write-line whose data arrived with a parity error is not written, ends the owner's ownership as
  an applied one would, and is acknowledged with error status (H10). A parity error in a DAT in
  header takes the agent's link down instead (see Errors), because the beat cannot be paired.
- An ordered write-line (``ordered`` set) from an agent that has a refusal for its domain is not
  written, ends ownership as an applied one would, and is acknowledged with error status (H11). The
  home keeps one refusal per agent and domain. Every ordered write-line that is to be acknowledged
  with error status sets it when it is applied, before its write-ack leaves, so no later write-line
  of the domain is written. It is cleared only when that agent's link goes down.
- A release from the owner clears the owner. From another agent it is stale and counted.
- Every message that ends an agent's ownership wakes the request on that line that waits for that
  agent (H3, H5).

A release-class message on a line that has a transaction in progress clears the owner in the entry
and leaves the entry in place. A write-line with ``mask`` all zero from the owner ends ownership,
sends no memory write and is acknowledged once the writes applied before it are acknowledged.

Write-acks to one agent leave in the order its write-lines were applied, error write-acks included
(H7, H9). Memory writes are issued in application order on one write ID.

.. include:: hn_locks.rst

Orders
------

.. list-table::
   :header-rows: 1

   * - Events
     - Order
   * - acquire requests of one line, any agents
     - run one at a time in admission order
   * - acquire requests of one agent, different lines
     - admitted in arrival order, completion order free
   * - admission of requests of different agents in one cycle
     - free
   * - release-class messages of one agent
     - applied in arrival order
   * - release-class messages of different agents
     - order of application free
   * - write-acks to one agent
     - application order
   * - answers of different kinds to one agent
     - free, except that a snoop may overtake any answer (H6)
   * - SNP flits of one transaction to different agents
     - one per cycle, order free
   * - two lock messages of different agents for one lock in one cycle
     - free, then arrival order from the lock's queue on

Credits
-------

The home grants these credits to each agent after its link comes up, one pulse per cycle per pool,
and returns one each time it frees the buffer entry behind it. It holds the agent's credits for
SNP, RSP and DAT out, up to 64 per pool. A credit pulse that would take one past 64 is a protocol
fault of that agent.

.. list-table::
   :header-rows: 1

   * - Pool
     - Count
     - Credit returned when
   * - REQ acquire class
     - 16
     - the flit is admitted to a request tracker, answered with error status or taken by the lock unit
   * - REQ release class
     - 16
     - the flit is applied, or taken by the lock unit
   * - DAT in
     - 32 beats
     - the beat is copied into the write buffer, or discarded with a refused or failed write-line
   * - SRSP
     - 16
     - the response has been applied, 4 cycles after it is on the pins

A flit dropped for a header parity error returns no credit, since its class bit may be the flipped
one. The agent's link goes down, and every credit is granted afresh when it comes back up.

Each loop, at the rates of the Performance section, closes well inside its count: the write-line
stream of one bridge at 0.45 lines per cycle holds about 10 DAT in beats and 4 release-class flits
at the home, and snoop responses are applied at one per agent per cycle.

An agent that holds back its SNP, RSP or DAT out credits delays only the flits to itself, once the
tracker caps (``TRK_CAP``) and write caps (``WR_CAP``) share the request trackers and write entries
out among the agents. At reset one agent may take them all, and an agent that holds back its RSP
credits then keeps the trackers and write entries whose answers wait, which stalls the requests
and write-lines of every agent. With the caps shared out, snoops, answers and read data to the
other agents keep flowing, and requests of the other agents that wait on that agent's snoops, or
behind its grant or read data on a line, end through the snoop response timeout (see Errors). The
lock unit's shared answer room is the one exception (see Answers under Locks).

The home times every wait in which a request can be held up by another agent's credits. Each
wait below is timed like a snoop. Once it has lasted ``SNP_TIMEOUT`` ticks, counted from the first
tick at which all its conditions hold, the home takes the agent named in the list down and logs
``HFC_SNP_TIMEOUT`` with that agent as index, fatal, as for a snoop response timeout. A
``SNP_TIMEOUT`` of 0 never times out. The timed waits are:

- a decided request whose grant or read data waits for room at its agent's port while a later
  request or eviction of the same line waits behind it, or while a request waits for a way of that
  line's set. The agent is the requester, whose request then ends without its answer, as a request of a down
  agent does (see step 3 under Link-down), and the waiting request runs on;
- a request or eviction that waits for a PENDING owner's release-class message while an answer to
  that owner waits at its port for an RSP credit, because the owner's write-line or release may be
  held behind its own write-acks. The agent is the owner, and the wait ends as at any link-down of
  an owner (see step 2 under Link-down);
- a request that waits under H5 for its own requester's release-class message while an answer to
  the requester waits for an RSP credit, and a later request or eviction of its line waits behind
  it or a request waits for a way of its line's set. The agent is the requester, and its request
  ends when its turn comes (see step 3 under Link-down).

Outside these states an answer waits for room without bound and delays only its own agent, and a
wait for a release-class message has no bound of its own, because the message can then wait only
for memory, which the memory response timeout bounds.

Links
-----

Bring-up
~~~~~~~~

Each agent link comes up through the bridge's four-phase handshake with the home on the fabric side.
After the home's own reset every acknowledge stays low until the reset walk has cleared every entry
of the snoop filter. The walk writes one set per cycle, so no acknowledge rises within 1,024 cycles
of the end of reset, and the walk is over 1,040 cycles after it. Once ``agent_link_req_i`` is high and the
agent has no link-down work left, the home raises ``agent_link_ack_o`` and then grants its credits.

Link-down (H8 toward every agent)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The link of agent *a* goes down when ``agent_link_req_i`` falls, or when the home takes it down by
lowering ``agent_link_ack_o`` (containment, the ``AGENT_OFFLINE`` register, or a fatal fault). The home
then:

1. discards what is in flight from *a*: flits not yet applied, half-received write-lines and unpaired
   data beats, and every flit or credit pulse in the two cycles after the acknowledge falls;
2. counts every snoop outstanding at *a* as RETURNED, so an owner that is *a* no longer holds up any
   request;
3. ends *a*'s requests without an answer and without recording *a*. A request of *a* that waits
   behind others on its line, waits under H5, or has not yet been decided ends when its turn comes.
   One that has snoops out still collects their answers and any PENDING owner's release-class
   message, and then writes the entry's new state without *a* (a get-ownership or read-unique still
   clears the sharers). One that waits for memory ends without sending data. Write entries of *a*
   already applied finish their memory writes and their write-acks are dropped. A release-class
   message of *a* that is decided after the link went down is stale: it is counted, logged as
   ``HFC_STALE`` and dropped;
4. walks every set of the snoop filter and clears *a* from every entry. The walk takes idle filter
   slots and at least one slot in every 8 cycles on average however busy the filter is, a slot that
   was held back being paid back by a shorter gap after it, so it ends at most 8,240 cycles after the
   link went down. Until it ends, every lookup ignores *a*'s bits and no update sets
   them;
5. ends *a*'s refusals, hands on the locks *a* holds and removes its waiting lock nodes;
6. raises the acknowledge again once ``agent_link_req_i`` has been seen low and high again (after a
   fall of the request) or seen high after the home's own drop, and grants its credits.

While the link is down the home sends nothing to *a* and answers nothing for it. The bound from the
link going down to the acknowledge rising again, with the agent's request high, is the walk's bound
plus the time *a*'s requests take to reach their turn, which the snoop and memory timeouts bound.
The other agents' traffic runs on throughout. A home that takes a link down keeps it down while
``AGENT_OFFLINE`` holds the agent, and otherwise brings it up again as above.

Reset of the home
~~~~~~~~~~~~~~~~~

A reset of the home lowers every acknowledge, which each agent handles as a lost link. Every
transaction, write entry, lock and refusal is gone, and the snoop filter RAM holds no valid state
until the reset walk ends. Writes applied before the reset may or may not have reached memory.

Agent rules
-----------

The home relies on agents keeping these rules, because a snoop can overtake the data or grant of a
request that the home has already served:

- A1. An agent snooped while its read-shared or read-once of the line is outstanding holds nothing for
  the home to wait on. It answers at once, RETURNED or PENDING, uses the data once when it arrives
  and keeps no copy.
- A2. An agent snooped while its read-unique or get-ownership of the line is outstanding answers
  PENDING, and once the data or grant arrives it ends its ownership with a write-line or a release.
- A3. An agent sends a release-class message for a line only while it owns it, and never holds a copy
  after a snoop it answered RETURNED.
- A4. An agent answers RETURNED only when it holds no copy and has no release-class message for the
  line still to send or in flight. An owner that will write back or release answers PENDING and then
  sends that message. An agent that has sent a release-class message for the line answers PENDING.

Rules toward a bridge
---------------------

The home keeps the rules H1 to H11 of the Caulker-IOB interface specification (section Conditions of
use at the home) toward every agent, bridges and CPUs alike. H2 and H3 are the outcome table and
waits above, H4 and H7 the release-class rules, H5 the owner wait, H6 the separate SNP channel, H8
the link-down steps, H9 the write-ack order, H10 and H11 the error write-lines. H7 and H9 hold because
the home is the single ordering point for its range.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - two acquire requests of one line
     - the later waits until the earlier has answered its requester
   * - an acquire request and a release-class message of one line, the sender being the owner
     - if the message is applied before the request is decided, the request sees no owner and snoops
       nobody for it. Otherwise the request snoops the owner, who answers PENDING (A4), and waits for
       the message
   * - a snoop response and a release-class message of one agent and line
     - the request waits until both have arrived, in either order
   * - a read and a write-line of one line whose memory write is not yet answered
     - the read's memory read waits for the write's response and returns its bytes
   * - a request of line V not yet decided and the choice of V as a victim for another request
     - the eviction of V runs after the request of V, and snoops the holders that request left
   * - a release-class message and an eviction of its line
     - the message clears the owner, the way stays reserved for the eviction's requester (review
       case HN1)
   * - a get-ownership of line Z needing a way in a set whose every way has a transaction in progress
     - waits until one of those transactions ends
   * - a snoop and the data or grant of an earlier request of the same agent
     - the snoop may arrive first, and A1 or A2 applies (review case HN2)
   * - two release-class messages of different agents for one line
     - applied in either order. At most one comes from the owner and the other is stale
   * - a lookup and the link-down walk in one set
     - the lookup sees the down agent's bits masked, before or after the walk clears them
   * - an unlock and a write-line of one agent
     - the unlock does not wait for the write-line (review case HN4)
   * - a lock from the holder of that lock
     - queued behind the holder's own node, served after the holder's unlock
   * - a memory write error
     - fatal. Later writes may already be issued and may become visible (review case HN5)

Performance
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
   * - full-line writes of the one-port bridge on agent 0, one ID, memory answering 40 cycles after
       each address at one beat per cycle
     - the bridge's W channel sustains at least 90% of 32 bytes per cycle after the first 200 lines
   * - full-line reads, the same set-up
     - the bridge's R channel sustains at least 90% of 32 bytes per cycle after the first 200 lines
   * - get-ownership needing no snoop
     - grant on the RSP pins at most 12 cycles after the request flit is on the REQ pins
   * - get-ownership that invalidates every other agent
     - one SNP flit per cycle
   * - lock with no holder, or hand-off on the holder's unlock
     - lock-grant at most 8 cycles after the lock flit or the unlock flit when no other lock message
       is taken ahead of it, one cycle more for each that is, also while every write entry is busy
   * - fault report
     - at most 16 cycles after the flit, beat or RAM read that carries it

The rates assume that the agent returns SNP, RSP and DAT out credits as fast as it takes the flits,
and that memory accepts one W beat per cycle. At most one DAT out beat and one memory W beat leave the
home per cycle across all agents, so the aggregate data rate is 32 bytes per cycle in each direction.

Errors
------

The fault codes, fault log and error injection are given in the register map. Parity is odd per byte
everywhere, as on the bridge. Data parity is carried from DAT in to the memory W pins and from the
memory R pins to DAT out, and never regenerated. Headers are checked at every ingress and generated
at every egress.

.. list-table::
   :header-rows: 1

   * - Fault
     - Action
   * - inbound REQ, SRSP or DAT in header parity, flit without a credit, credit overflow, unknown
       opcode
     - flit dropped, agent's link taken down, fatal in the log
   * - snoop response with an unknown tag, or for a snoop not outstanding at that agent
     - agent's link taken down, fatal in the log
   * - DAT in data parity on a write-line's beat
     - H10
   * - snoop response timeout, or a timed wait of Credits that lasts ``SNP_TIMEOUT`` ticks
     - agent's link taken down, fatal in the log
   * - memory ``RRESP`` not OKAY
     - data sent with error status, logged. The directory is updated as if the read had
       succeeded, so the requester holds the line
   * - memory R data parity
     - data sent with its parity as received, logged
   * - memory R control parity, an R beat that answers no read or has the wrong ``RLAST``, memory
       response timeout
     - fatal, the R beat is dropped
   * - memory ``BRESP`` not OKAY, B control parity, or a B that answers no write
     - fatal: no memory write is issued after the ones already on their way to the pins (at most one
       AW and the W beats of the writes before it), every write-line not yet written is
       acknowledged with error status, and every link is taken down and kept down until the home is
       reset
   * - snoop filter or buffer RAM read parity
     - fatal
   * - stale release-class message, lock error
     - counted and logged
   * - request outside the served range, coherent request inside the lock window, lock outside it
     - answered with error status, logged

Once memory writes have stopped, a B may still answer a write that was on its way to the pins. Such
a B is taken, and it is logged as above, with index 0xFF, only when it fails its checks.

A request answered with error status gets two data beats of zeros with ``err`` set (read-once,
read-shared, read-unique), a grant with ``err`` set (get-ownership), or a lock-grant with ``err``
set, and leaves the directory unchanged. Such a request is still admitted in order and counts
against the agent's tracker cap until it is answered.

.. include:: hn_registers.rst

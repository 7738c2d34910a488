Home node design notes
======================

These notes describe how ``ckb_hn`` is built: its units, the signals between them and the pipelines
that read and write the directory. What is seen at the ports is in the home node interface
specification. Types and sizes come from ``ckb_hn_pkg`` and the fabric message package ``ckb_pkg``.

Units
-----

.. code-block:: text

    agent links          +-------------+ acquire  +-----+ admit +--------------+ op   +--------------+
    REQ DAT SRSP ------->| ckb_hn_port |--------->| arb |------>| ckb_hn_trk   |----->| ckb_hn_sf    |
    SNP RSP DAT <--------| per agent   | release  |     |       | trackers,    |<-----| 4 banks, 1RW |
    link req/ack         |             |--------->|     |       | write entries| hold | walk         |
                         |             | lock     |     |       | CAM, chains  |----->|              |
                         |             |--------->|     |--+    +--+--------+--+      +--------------+
                         +--+-----+----+          +-----+  |       |rd      |wr
                            |     ^ SNP RSP DAT out        |    +--v--------v--+
                            |     +------------------------+----| ckb_hn_mem   |<--> AXI4 master
                            +-- write data beats -------------->| buffers      |
                                                           |    +--------------+
                                                           +--> ckb_hn_lock (nodes, queues)
    APB --> ckb_hn_regs        ckb_hn_safety (fault log, containment, timeouts, injection)

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - agent port
     - ``ckb_hn_port``
     - link handshake, inbound queues and credits, parity checks, write-line pairing, outbound queues
       under the agent's credits, flit and parity generation
   * - ingress scheduler
     - ``ckb_hn_arb``
     - one release-class admission and one acquire-class admission per cycle, lock messages to the
       lock unit, range and lock-window classification
   * - transaction table
     - ``ckb_hn_trk``
     - request trackers, eviction trackers, write entries, line CAM, per-line chains, snoop issue,
       waits, memory requests, grants and write-acks
   * - snoop filter
     - ``ckb_hn_sf``
     - banked single-port tag and state RAM, lookup and update pipeline, victim choice, walks
   * - memory port
     - ``ckb_hn_mem``
     - AXI4 master, read and write data buffers, DAT out data, write order
   * - lock unit
     - ``ckb_hn_lock``
     - lock nodes, per-lock queues, hand-off
   * - safety unit
     - ``ckb_hn_safety``
     - fault collection and log, containment, timeout tick, error injection
   * - registers
     - ``ckb_hn_regs``
     - APB4 register file

Agent port
----------

One ``ckb_hn_port`` serves one agent. The pins are registered on the way in and on the way out.

Inbound, each REQ flit is checked (header parity, credit, opcode and class) and reduced to a
``ckb_hn_req_t`` or ``ckb_hn_lock_msg_t``. Acquire-class requests go into the acquire queue (16
entries), write-lines and releases into the release queue (16 entries), and locks and unlocks into
the lock queue (32 entries) in arrival order across both classes. DAT in beats are checked and
written into the data buffer (32 beats, RAM wrapper), paired with write-lines in arrival order. The
release queue's head is offered only when it is a release or a write-line whose two beats are in the
buffer. Snoop responses are checked and passed on at once.

Outbound, SNP and RSP requests go into small queues (four snoops, two answers per source) and leave
as flits under the agent's credits. DAT out beats are taken on a valid/ready handshake when a credit
is held. The snoop picker and the memory port serve all agents through one stage each, so the port
tells them in a register per channel whether a snoop or a beat picked in the current cycle will be
taken, and they pick only agents that show room. An agent that holds back its credits therefore
stalls neither stage.

- The transaction table registers SNP room once more before its pick, so a snoop picked on the room
  of one cycle arrives two cycles later. SNP room is high while the snoop queue, after the current
  cycle, has more free entries than the room of the current and the previous cycle may still bring.
  With four entries one agent still takes a snoop every cycle.
- A DAT out beat takes its credit when the memory port picks it. The port keeps a count of free
  credits, raised by each credit pulse and lowered by each pick (``dato_rsv_i``, one cycle after the
  pick). The memory port reads DAT out room directly, so the count lacks only the pick of the cycle
  before. DAT out room is high while two credits are free, or one and the room was low in the cycle
  before.
- The memory port picks one beat per cycle among the request trackers whose agent shows room, and
  reads it from the read buffer into a four-beat queue shared by all agents. Every beat in that
  queue holds a credit, so the queue's head leaves in the cycle it is offered.
- While the link is not up, both rooms are high, and the port takes and drops what arrives.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``acq_valid_o``, ``acq_o``, ``acq_ready_i``
     - out, out, in
     - ``ckb_hn_req_t``
     - acquire queue head
   * - ``rel_valid_o``, ``rel_o``, ``rel_ready_i``, ``rel_entry_i``
     - out, out, in, in
     - ``ckb_hn_req_t``
     - release queue head. When a write-line is taken, ``rel_entry_i`` names its write entry
   * - ``wdata_valid_o``, ``wdata_o``
     - out
     - ``ckb_hn_wbeat_t``
     - the two beats of a taken write-line, beat 0 then beat 1 in consecutive cycles, starting
       ``WdataLatency`` (2) cycles after the take. Never stalled
   * - ``lock_valid_o``, ``lock_o``, ``lock_ready_i``
     - out, out, in
     - ``ckb_hn_lock_msg_t``
     - lock queue head
   * - ``srsp_valid_o``, ``srsp_o``
     - out
     - ``ckb_hn_srsp_t``
     - a checked snoop response, never stalled
   * - ``snp_valid_i``, ``snp_i``, ``snp_ready_o``
     - in, in, out
     - ``ckb_hn_snp_t``
     - a snoop to send
   * - ``snp_room_o``
     - out
     - 
     - a snoop picked on this value, one cycle later, will be taken. A register, forced high while
       the link is not up
   * - ``rsp_valid_i``, ``rsp_i``, ``rsp_ready_o``
     - in, in, out
     - ``[NumRspSrc]`` of ``ckb_hn_rsp_t``
     - answers to send. Source 0 is the transaction table, source 1 the lock unit. Each source's
       answers leave in the order taken
   * - ``grant_sent_o``, ``rsp_stall_o``
     - out
     - 
     - a grant of source 0 left for the pins in the cycle before (a register), and the link is up
       with no RSP credit
   * - ``dato_valid_i``, ``dato_i``, ``dato_ready_o``
     - in, in, out
     - ``ckb_hn_beat_t``
     - a data beat to send
   * - ``dato_rsv_i``, ``dato_room_o``
     - in, out
     - 
     - a beat for this agent was picked in the cycle before and takes a credit. A beat picked in this
       cycle has a credit, forced high while the link is not up
   * - ``take_down_i``
     - in
     - 
     - hold the link down (containment, offline, fatal)
   * - ``down_done_i``
     - in
     - 
     - the rest of the home has finished the agent's link-down work
   * - ``up_o``, ``down_o``
     - out
     - 
     - link up, traffic flows. Link down or going down, from the first cycle of a drop until the
       acknowledge rises again
   * - ``fault_o``
     - out
     - ``ckb_hn_fault_t``
     - one fault per cycle, agent as index, ``lost`` when a repeat merged
   * - ``inj_i``, ``inj_fire_o``
     - in, out
     - ``ckb_hn_inj_t``
     - injection arm and fire

Ingress scheduler
-----------------

``ckb_hn_arb`` takes at most one release-class message and one acquire-class request per cycle from
agents whose link is up. A write-line is taken only when a write entry is free and no write-line was
taken in the cycle before, so the write data of two write-lines never overlap on the way to the
write buffer. Each class goes to the waiting agent that was served least recently, so a head that
waits goes before every agent served after it. A plain rotation could pass a head in every cycle in
which it could be taken if it cannot be taken in the cycles between, as a write-line that finds a
write entry free only in every second cycle, or an acquire whose cap is lowered and raised again. An
acquire request is taken only when a request tracker is free and its agent holds fewer trackers than
its cap. The caps come from the register file a cycle ahead, so a cap applies to the requests taken
from the cycle after its write, and a tracker or write entry freed in a cycle serves its agent from
the next cycle on. Lock messages are passed to the lock unit in rotation. The scheduler marks each
request whose address is outside the served range, or which is coherent and inside the lock window,
with ``range_err``. Both admissions go into registers, and the transaction table must take them.

A write-line is also taken only while its agent holds fewer write entries than its write cap. The
table counts the entries of each agent in registers, from admission until the write-ack leaves, and
the scheduler adds the write-line in its own register, as it does for the trackers. A write-line
that waits for its cap stops only its own agent's release class. This cannot deadlock the agent,
because the entries it holds drain through their memory writes and their write-acks, and these
wait on nothing but memory and that agent's own RSP credits.

Transaction table
-----------------

Request trackers (32), eviction trackers (4) and write entries (32) each hold a line address. The line
CAM compares a new line with every valid entry of all three in one cycle.

An admitted acquire request takes the lowest free request tracker. If the CAM finds a request or
eviction tracker of the same line that is the line's tail, the new tracker links behind it and waits.
Otherwise it is active at once. When a tracker ends, its successor becomes active in the next cycle.

An active request tracker sends ``SF_ACQ``. On ``SFR_DONE`` it goes on to memory or to its answer.
On ``SFR_SNOOP`` it records the holders to snoop (sharers and owner, without the requester, and only
the owner for reads), and the snoop picker sends one SNP per cycle over all trackers, with the
tracker index as tag. It picks only agents whose port shows SNP room, so a snoop to an agent that
holds back its SNP credits waits in its tracker while snoops to the other agents go on. The picker
is a round robin built in two halves of the trackers, and its output stage holds only agent and tag.
The line address is read from the tracker at the output, so a tracker counts as busy until its
snoop has left that stage, also when its agent answers early. A tracker's snoops age from the cycle its holders are recorded, sent or not. Past the snoop response timeout,
every agent with a snoop of that tracker out, or still to send while its port shows no room, is
reported. Each snoop response clears its agent's bit. PENDING from the recorded owner sets the owner
wait, which ends when a release-class message from that agent is applied on the line. Once nothing
is waited on, the tracker sends ``SF_FINAL`` with the agents that answered RETURNED. On ``SFR_WAIT``
(H5) it waits for the owner's release-class message and then sends ``SF_ACQ`` again. On
``SFR_VICTIM`` it takes an eviction tracker, which enters the CAM with the victim line, and the way
stays held by the request tracker. On ``SFR_FULL``, or with no eviction tracker free, it sends
``SF_ACQ`` again after a tracker with a way in that set ends.

Each request tracker that holds a way shows it on ``way_hold_o``, from the cycle after the filter's
answer until it ends. The filter treats these ways as busy.

An eviction tracker is active once no other request or eviction tracker of its line is ahead of it.
It sends ``SF_EVICT`` to read the victim's holders at the held way, snoops every holder, waits for the
PENDING owner's release-class message, and then sends ``SF_FINAL`` on the requester's behalf, which
writes the requester's line and state into the way. The request tracker then goes on.

An admitted release-class message takes the write entry that the scheduler named and sends
``SF_REL``. ``SFR_APPLIED`` and ``SFR_STALE`` decide whether a write-line is written. The result,
the H10 and H11 checks and the refusal bits decide ``skip``, and the entry is passed to the memory
port in the order of the filter's answers, which is the application order. A release takes no
write entry. Every
``SFR_APPLIED`` clears that agent from the owner view of the active tracker of that line, whether it
waits yet or not, ends its owner wait, and wakes a tracker of that line waiting under H5 for that
agent. A later PENDING from that agent then ends its snoop at once. Completions come back in order and become write-acks (write-lines only).

A request tracker that needs memory data sends its read only when the CAM finds no write entry of
its line that is waiting for its memory response. Its answer leaves after its data has left.
A get-ownership's tracker ends when its agent's port reports the grant sent to the pins, so the next
tracker of its line stays linked behind it until then. The grants of one agent leave in the order
they were given, so the tracker keeps a 3-bit number of its grant and each port report is counted.
A decided tracker is held up by its agent when its grant waits for room in its agent's answer
queue, or waits in the queues toward the pins while the port holds no RSP credit, or when its read
data waits at the memory port for its agent's DAT out credit. A tracker waiting under H5 is held up
by its agent while the port reports that an answer to that agent waits for an RSP credit. A held-up
tracker ages on its own snoop age, which is otherwise idle then, while another tracker is linked
behind it or a request waits for a way of its set. It is reported with the snoop timeouts, so its
agent's link goes down. The H5 wait is timed for a request waiting on its set as well, although the
list of timed waits in the home node interface specification (section Credits) names only the
later request of its line there.

A request waits for a way from the result that sends it to retry until a result gives it one, over
the lookups in between. The set fields of every pair of request trackers are compared, and each
tracker is marked a cycle later when another one of its set waits for a way.

An owner wait has a tick count of its own, because the tracker's snoop age may still be running for
its other snoops. The count runs while the port reports that an answer to the owner waits for an
RSP credit, and restarts from zero in any cycle in which either the report or the wait is absent.
Past the snoop response timeout the owner is reported one cycle later than a late snoop would be,
and its link-down ends the wait as it does for every owner. The port's report is a register, set
while the link is up, an answer of either source is offered or queued, and the RSP credit count
is zero.

Snoop filter
------------

The filter holds 1,024 sets of 8 ways in four banks by the low two set bits. Each bank is a single-port
RAM behind ``ckb_ram_1rw``, 256 rows of one whole set. An entry is valid, tag (24 bits), presence
(``NumAgents`` bits), owner valid and owner (4 bits), with odd parity per byte of the entry.

Operations pass a five-stage pipeline:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - S0
     - pick one operation: the reset walk, else a forced walk slot, else the table's offer, else an
       idle walk slot. Hold it if its set matches an operation in S1 to S3
   * - S1
     - read the set from its bank, and build the busy ways of the set from ``way_hold_i``. Hold here
       in a cycle where S4 writes the same bank
   * - S2
     - check parity, mask the bits of agents under link-down, compare the tags, pick the free way and
       the victim
   * - S3
     - decide the result and build the new set and its parity
   * - S4
     - write the set back when it changed and held no parity error, and present the result

An operation taken in cycle *t* has its result in cycle *t* + 4, later only by bank holds. An
operation on a set therefore reads it only after every earlier operation on that set has written it.
The next operation of the set reads its busy ways in S1 no earlier than the cycle after the result,
which is the first cycle in which the table shows the hold, so the table must show every hold from
the cycle after the result that gives it.

The table picks its next operation by priority (``SF_REL``, then ``SF_FINAL`` or ``SF_EVICT``, then
``SF_ACQ``) into a two-entry queue whose head is offered until the filter takes it. This is the
release-class bypass. A release-class operation can therefore wait behind one held operation, for at
most the set hold of three cycles, the walk's reserve of four and one forced walk slot.

The walk keeps a budget that is set to 7 when a walk starts, drops by one each cycle, and gains 7 at
each walk slot from the lower of its value and zero. The slot is forced while the budget is zero or
less, and from a budget of 4 the table's operations on the walk's next set are refused, so the set
hold never delays the forced slot. A slot that a bank hold delays is paid back by a shorter next gap,
so 1,024 walk slots take at most 1,024 times 8 cycles and a few more.

``SF_ACQ`` of agent *a* for line *L*:

- hit, and the request needs no snoop and no wait: the final state is written, ``SFR_DONE``, way held;
- hit, and holders to snoop: ``SFR_SNOOP`` with the holders, nothing written, way held;
- hit, *a* is the owner and the request is not a read-once: ``SFR_WAIT``, nothing written, way held;
- miss, read-once: ``SFR_DONE``, no way;
- miss, a free way: the way is written with *L* and the final state, ``SFR_DONE``, way held;
- miss, no free way, an idle way: ``SFR_VICTIM`` with that way's line and holders, way held;
- miss, no idle way: ``SFR_FULL``.

``SF_REL`` of agent *a*: if the line hits and its owner is *a*, the owner is cleared, the way is freed
when it then has no holders and no request tracker holds it, and the result is ``SFR_APPLIED``.
Otherwise ``SFR_STALE``. ``SF_FINAL`` writes the final state of its kind at the given way, clears the
``returned`` agents, and frees the way when nothing is left and no other tracker holds it. A final
state of a hand-over also writes the tag. ``SF_EVICT`` returns the holders at the given way.

The walk visits sets in order. An agent whose link goes down joins the walk and is cleared from every
set it passes. The agent is done once the walk has passed every set since it joined, so at most
1,024 walk slots after it joined. The reset walk writes every set with no valid way before any link
comes up.

Lock unit
---------

The lock unit keeps ``LocksPerAgent`` nodes per agent in flops. A node holds its lock's line address,
whether it holds the lock, whether it is the last of its queue, and the index of the node behind it.
A message is compared with every node in the cycle it is taken and decided in the next, and its
answer is offered to the agent's port from the answer queue (four entries) one cycle later. A new message is
taken only while every answer queue has room for it, so a decided answer is never dropped.

Under link-down, the removals of the agent's nodes take the place of messages, one node per cycle,
lowest node first, and a removal never waits. A hand-off to an agent whose link is up goes to that
agent's answer queue when a register of the queue shows room, and otherwise sets a kept flag on the
new holder's node. Each agent's queue takes one kept lock-grant per cycle, lowest node of that agent
first, once that register shows room, in a cycle without a decided message or a removal that hands a
lock to the same agent. The queues of different agents take theirs side by side. No message is
taken while any flag is set. An agent's link-down clears the flags of its nodes. The unit's done output for
each agent is a register. It is low while reset is held, and from the first clock edge after reset
it is high for every agent whose link is up, and for a down agent once that agent holds no node and
none of its nodes is being removed.

Fault reports
-------------

Every unit and every agent port sends at most one ``ckb_hn_fault_t`` per cycle to the safety unit,
registered on both sides. Where a unit has several sources of faults, each source keeps one waiting
fault, and the sources take turns on the single report:

- the agent port keeps one bit per source, and a repeat of a waiting source merges into it
- the transaction table keeps one snoop tag bit and one snoop timeout bit per agent, which merge in
  the same way, and a queue for stale messages
- the ingress scheduler keeps one waiting range error per class, and a new one of that class keeps
  only the agent of the waiting one
- the memory port keeps one waiting fault for each of its eight sources, and a source that fires
  while its fault waits drops the new one

The snoop filter and the lock unit report each fault in the cycle after it is found and keep
nothing.

A merged or dropped fault sets ``lost`` on the report that the unit sends in the same cycle. There
is always such a report, because the waiting fault that caused the loss is itself a candidate.
The report also carries ``seen``, one bit per code of the faults dropped with it, so that a source
with more than one code loses no status bit either. The safety unit sets the status bits of ``seen``, stops memory writes for a stop code in it, and sets
``FAULT_FIRST`` [30] on ``lost`` as it does for its own queue overflow. A merge in the agent port or
the transaction table keeps the code and agent, so neither a status bit nor a containment is lost
there. The status bit of a dropped fault is set in the cycle its unit's report reaches the safety
unit, the same as for a fault that is reported.

Signals between units
---------------------

Arrays over agents are ``[NumAgents-1:0]``. Where one unit sends to one agent at a time, it drives a
single valid, an agent number and a payload, and the transfer happens when the named agent's ready is
high (``snp_*`` and ``dato_*`` below). Every admission and answer listed as never stalled must be
taken in the cycle it is offered.

.. list-table::
   :header-rows: 1

   * - From, to
     - Signals
     - Meaning
   * - ports to arb
     - ``acq_valid``, ``acq`` (``ckb_hn_req_t``), ``acq_ready``; ``rel_valid``, ``rel``, ``rel_ready``,
       ``rel_entry``; ``lock_valid``, ``lock`` (``ckb_hn_lock_msg_t``), ``lock_ready``; ``up``
     - queue heads per agent, as at the agent port
   * - arb to trk
     - ``adm_acq_valid``, ``adm_acq`` (``ckb_hn_req_t``); ``adm_rel_valid``, ``adm_rel``,
       ``adm_rel_entry`` (``WrEntW``)
     - one admission of each class per cycle, never stalled. ``adm_rel_entry`` is the write entry of a
       write-line
   * - trk to arb
     - ``trk_free`` (``ReqTrkW+1``), ``trk_count`` (per agent, ``ReqTrkW+1``), ``wr_free``,
       ``wr_free_entry``
     - free request trackers, trackers held per agent (answered or not), a write entry is free and
       its index. Each is a register of the table and does not yet count the admission the scheduler
       made in the cycle before, so the scheduler counts that one itself
   * - regs to arb
     - ``cfg`` (``ckb_hn_cfg_t``), ``trk_cap_next`` (per agent, ``ReqTrkW+1``), ``wr_cap_next``
       (per agent, ``WrEntW+1``)
     - range, lock window, and the tracker and write caps that the registers hold from the next
       cycle on
   * - arb to lock
     - ``lock_msg_valid``, ``lock_msg``, ``lock_msg_ready``
     - one lock message per cycle
   * - trk to sf
     - ``sf_req_valid``, ``sf_req`` (``ckb_hn_sf_req_t``), ``sf_req_ready``
     - one operation per cycle
   * - sf to trk
     - ``sf_rsp_valid``, ``sf_rsp`` (``ckb_hn_sf_rsp_t``)
     - results in operation order, never stalled
   * - trk to sf
     - ``way_hold`` (``[NumReqTrk]`` of ``ckb_hn_way_hold_t``)
     - ways held by request trackers
   * - trk to ports
     - ``snp_valid``, ``snp_agent``, ``snp`` (``ckb_hn_snp_t``); ``snp_ready`` per agent
     - one snoop per cycle
   * - ports to trk
     - ``snp_room`` per agent
     - the agent's port will take a snoop picked on this value, which the table registers first
   * - ports to trk
     - ``srsp_valid``, ``srsp`` (``ckb_hn_srsp_t``) per agent
     - every agent's snoop response each cycle, never stalled
   * - trk to ports
     - ``rsp_valid``, ``rsp`` (``ckb_hn_rsp_t``), ``rsp_ready`` per agent
     - grants, error grants and write-acks, source 0 of the port
   * - ports to trk
     - ``grant_sent``, ``rsp_stall``, ``rsp_wait`` per agent
     - a grant of source 0 left for the pins a cycle ago, the port is up with no RSP credit, and an
       answer of either source waited at the port for an RSP credit a cycle ago
   * - lock to ports
     - ``lrsp_valid``, ``lrsp`` (``ckb_hn_rsp_t``), ``lrsp_ready`` per agent
     - lock-grants, source 1 of the port
   * - trk to mem
     - ``mrd_valid``, ``mrd`` (``ckb_hn_mem_rd_t``), ``mrd_ready``
     - a line read, or an error answer with ``err`` set
   * - mem to trk
     - ``mrd_done_valid``, ``mrd_done_trk`` (``ReqTrkW``)
     - both beats of the tracker's data have left, or were dropped for a down agent
   * - trk to mem
     - ``mwr_valid``, ``mwr`` (``ckb_hn_mem_wr_t``), ``mwr_ready``
     - write entries in application order
   * - mem to trk
     - ``mwr_done_valid``, ``mwr_done`` (``ckb_hn_mem_wdone_t``)
     - completions in application order, never stalled
   * - ports to mem
     - ``wdata_valid``, ``wdata`` (``ckb_hn_wbeat_t``), OR of the ports
     - write data into the write buffer, never stalled
   * - mem to ports
     - ``dato_valid``, ``dato_agent``, ``dato`` (``ckb_hn_beat_t``); ``dato_ready`` per agent
     - one data beat per cycle
   * - mem to ports, ports to mem
     - ``dato_rsv``, ``dato_room`` per agent
     - a beat picked for the agent in the cycle before, and the agent's port has a credit for a beat
       picked in this cycle
   * - ports to trk, sf, mem, lock
     - ``down`` per agent
     - link-down work in progress for the agent
   * - trk, sf, lock to ports
     - ``trk_drained``, ``walk_done``, ``lock_done`` per agent, ANDed into ``down_done``
     - the unit has finished the agent's link-down work
   * - sf to ports
     - ``init_done``
     - the reset walk has ended, links may come up
   * - units to safety
     - ``fault`` (``ckb_hn_fault_t``), one per unit and per port
     - fault events
   * - safety to units
     - ``tick``, ``inj`` (``ckb_hn_inj_t``); ``inj_fire`` back
     - prescaler tick, injection arm
   * - safety to ports
     - ``take_down`` per agent
     - take the agent's link down (containment until the port shows its link-down work, the
       ``AGENT_OFFLINE`` register, or a memory write error until reset)
   * - units to regs
     - ``stale_event``, ``evict_event``, ``refuse_event``, ``lgrant_event``, ``lock_err_event``
     - counter increments

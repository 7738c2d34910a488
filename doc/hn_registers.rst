Registers
---------

The registers sit behind the APB4 slave port. Every register is 32 bits wide at a word-aligned byte
offset in a 4 KiB space. The port never inserts a wait state. ``pready_o`` is high in every access
phase once the home is out of reset, and low while it is in reset. The address is decoded in the
setup phase, and ``prdata_o`` carries the register's value in the access phase. A write takes effect
at the end of its access phase, so a read that directly follows a write sees it. That also holds for
a cleared bit after a write to ``FAULT_STATUS``, a cleared counter, and the armed flag after an arm
in ``INJ_CTRL``.

We use four access types:

- RO: read-only. A write completes with ``PSLVERR`` and changes nothing.
- RW: read and write. ``pstrb_i`` selects the byte lanes that are written.
- RW1C: a read returns the status, and writing 1 to a bit clears it. Byte lanes without a strobe
  clear nothing.
- RWC: a read returns the count, and any write clears it, whatever its data and strobes.

An access to an unmapped offset completes with ``PSLVERR``, reads as zero and changes nothing. That
includes an offset that is not a multiple of 4, the gaps in the map below, and the tracker and write
caps of agents that the instance does not have. Reserved bits read as zero and ignore writes.
``pprot_i`` is not checked.

Register map
~~~~~~~~~~~~

*N* stands for ``NumAgents``. Per-agent fields have one bit per agent, agent 0 in the lowest bit,
and the bits of agents that the instance does not have are reserved.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0xCB20_0401 (four agents)
     - [31:16] magic 0xCB20, [15:8] *N*, [7:0] version 0x01
   * - 0x004
     - ``STATUS``
     - RO
     - 0x0000_0000
     - [0] reset walk over, [1] links held down after a memory write error
   * - 0x008
     - ``LINK_STATUS``
     - RO
     - 0x0000_0000
     - [15:0] link up per agent, [31:16] link-down work in progress per agent
   * - 0x00C
     - ``AGENT_OFFLINE``
     - RW
     - 0x0000_0000
     - [15:0] one bit per agent, which takes that agent's link down and keeps it down
   * - 0x010
     - ``RANGE_BASE``
     - RW
     - 0x0000_0000
     - [27:0] first served page, address bits 39:12
   * - 0x014
     - ``RANGE_LIMIT``
     - RW
     - 0x0FFF_FFFF
     - [27:0] last served page
   * - 0x018
     - ``LOCK_BASE``
     - RW
     - 0x0FFF_FFFF
     - [27:0] first page of the lock window
   * - 0x01C
     - ``LOCK_LIMIT``
     - RW
     - 0x0000_0000
     - [27:0] last page of the lock window
   * - 0x020
     - ``SNP_TIMEOUT``
     - RW
     - 0x0000_0040
     - [7:0] prescaler ticks before an unanswered snoop, or a timed wait of the interface
       specification's Credits section, times out, 0 for never
   * - 0x024
     - ``MEM_TIMEOUT``
     - RW
     - 0x0000_0040
     - [7:0] prescaler ticks before a memory read or write without a response times out, 0 for never
   * - 0x028
     - ``TICK_DIV``
     - RW
     - 0x0000_0100
     - [15:0] cycles per prescaler tick
   * - 0x030
     - ``FAULT_STATUS``
     - RW1C
     - 0x0000_0000
     - bit c is the sticky status of fault code c
   * - 0x034
     - ``FAULT_PROMOTE``
     - RW
     - 0x0000_0000
     - bit c makes fault code c fatal in addition to the fatal classes
   * - 0x038
     - ``FAULT_IRQ_EN``
     - RW
     - 0xFFFF_FFFF
     - bit c lets status bit c raise ``fault_irq_o``
   * - 0x03C
     - ``FAULT_FIRST``
     - RO
     - 0x0000_0000
     - [4:0] code, [15:8] index, [30] events lost, [31] valid
   * - 0x040
     - ``INJ_CTRL``
     - RW
     - 0x0000_0000
     - [3:0] injection point, [16:8] bit, [27:24] agent, [31] arm
   * - 0x050
     - ``STALE_COUNT``
     - RWC
     - 0x0000_0000
     - stale write-lines and releases
   * - 0x054
     - ``EVICT_COUNT``
     - RWC
     - 0x0000_0000
     - evictions started
   * - 0x058
     - ``REFUSE_COUNT``
     - RWC
     - 0x0000_0000
     - ordered write-lines refused under a refusal (H11)
   * - 0x05C
     - ``LOCK_GRANT_COUNT``
     - RWC
     - 0x0000_0000
     - lock-grants sent without error status
   * - 0x060
     - ``LOCK_ERR_COUNT``
     - RWC
     - 0x0000_0000
     - lock errors, stale unlocks included
   * - 0x100 + 4 *a*
     - ``TRK_CAP`` of agent *a*
     - RW
     - 0x0000_0020
     - [5:0] request trackers that agent *a* may hold, 0 to 32
   * - 0x140 + 4 *a*
     - ``WR_CAP`` of agent *a*
     - RW
     - 0x0000_0020
     - [5:0] write entries that agent *a* may hold, 0 to 32

Offsets 0x02C, 0x044 to 0x04C, 0x064 to 0x0FC, 0x100 + 4 *N* to 0x13C and everything from
0x140 + 4 *N* up are unmapped.

Identification and status
~~~~~~~~~~~~~~~~~~~~~~~~~

``ID`` gives the magic 0xCB20, which tells the home from the bridge, the agent count of the instance
and the version of the home node, 0x01 for this first version.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``STATUS``
     - [0]
     - reset walk over
     - the snoop filter's reset walk has ended, so links may come up
   * - ``STATUS``
     - [1]
     - memory stop
     - a memory write error was reported, every link is held down until reset
   * - ``LINK_STATUS``
     - [15:0]
     - up
     - the agent's link is up and traffic flows
   * - ``LINK_STATUS``
     - [31:16]
     - down
     - the agent's link is down or going down, from the first cycle of a drop until the
       acknowledge rises again

Configuration
~~~~~~~~~~~~~

Each configuration register is read by the units in the cycle after its write.

- A request is inside the served range when its page lies between ``RANGE_BASE`` and
  ``RANGE_LIMIT``, both included. At reset every page is served.
- The lock window covers the pages from ``LOCK_BASE`` to ``LOCK_LIMIT``, both included, and is empty
  while ``LOCK_LIMIT`` is below ``LOCK_BASE``, as it is at reset.
- The prescaler ticks once every ``TICK_DIV`` cycles, and a value of 0 or 1 ticks every cycle. A new
  value takes effect after the next tick.
- ``TRK_CAP`` limits the request trackers that one agent holds, answered or not. A written value
  above 32 is stored as 32, and 0 stops the agent's acquire requests. Out of reset one agent may
  hold every tracker, because a read-once lives about 61 cycles from its flit to its last beat and
  a full-rate read stream of one agent needs about 30 trackers. Lower caps share the trackers out. Lowering a cap below the
  trackers an agent holds takes none of them back, and its next request waits until it holds fewer
  than the new cap.
- ``WR_CAP`` limits the write entries that one agent holds, from the admission of its write-line
  until its write-ack moves on to the agent's own answer queue. That queue and the port behind it
  hold five answers, so an agent that holds back its RSP credits can have up to ``WR_CAP`` + 5
  write-lines applied whose write-acks have not left. A written value above 32 is stored as 32, and 0 stops the agent's
  write-lines and the releases queued behind them. Out of reset one agent may hold every write
  entry, which keeps the bridge's full write rate. Lower caps share the entries out, so that an
  agent that holds back its write-acks keeps only its own entries. Lowering a cap takes no entry
  back, as for ``TRK_CAP``.
- Setting an ``AGENT_OFFLINE`` bit takes that agent's link down as the home's own drop does, and
  keeps it down. Clearing it lets the link come up again through the handshake once the link-down
  work is done.

Counters
~~~~~~~~

Each counter is 32 bits wide, counts one event per cycle at most and stops at 0xFFFF_FFFF. An event
in the cycle of the clearing write is counted after the clear, so the counter then reads 1.

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
   * - ``STALE_COUNT``
     - write-lines and releases from an agent that is not the owner (H4)
   * - ``EVICT_COUNT``
     - eviction trackers taken for a victim line
   * - ``REFUSE_COUNT``
     - ordered write-lines not written because their agent has a refusal for the domain (H11)
   * - ``LOCK_GRANT_COUNT``
     - lock-grants without error status, at once or on a hand-off
   * - ``LOCK_ERR_COUNT``
     - lock requests answered with error status, and unlocks from an agent that does not hold the
       lock

Fault log and fault outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``FAULT_STATUS`` holds one sticky bit per fault code, with the codes listed under Fault codes below.
Writing 1 to a bit clears it, unless the same fault recurs in that cycle.

``FAULT_FIRST`` records the first fault found after ``FAULT_STATUS`` was last all zero. When several
faults are found in the same cycle, the record takes the one of them that leaves first on
``fault_event_o``. The index is the agent, tracker or entry that the code names. The record is
cleared, events lost and valid included, when ``FAULT_STATUS`` becomes zero.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [4:0]
     - code
     - fault code of the first fault
   * - [15:8]
     - index
     - agent, tracker or entry, as listed with each code
   * - [30]
     - events lost
     - at least one fault since the record was made was not reported on ``fault_event_o``
   * - [31]
     - valid
     - the record holds a fault

Every fault raises ``fault_event_o`` for one cycle with its code on ``fault_code_o``, and faults
that meet leave one per cycle. The waiting fault of the lowest-numbered source leaves first. The
agent links are sources 0 to *N* - 1, followed by the ingress scheduler, the transaction table, the
snoop filter, the memory port and the lock unit. A later fault of a lower-numbered source therefore
overtakes a waiting one, and the faults of one source leave in the order found. Each source can hold
four waiting faults. A fault that finds four faults of its source still waiting is not reported on
``fault_event_o``. It still sets its status bit and sets ``FAULT_FIRST`` [30]. The same holds for a
fault that a unit merges into, or drops behind, a fault of its own that is still waiting.

A fault that has nothing ahead of it leaves on ``fault_event_o`` 2 cycles after the unit reports it.
Its status bit, ``fault_fatal_o`` and ``fault_irq_o`` change in that same cycle, also when the
event has to wait. ``fault_fatal_o`` is high while any status bit of a fatal class or
of a ``FAULT_PROMOTE`` bit is set, and ``fault_irq_o`` while any status bit enabled in
``FAULT_IRQ_EN`` is set. Both follow a write to ``FAULT_STATUS``, ``FAULT_PROMOTE`` or
``FAULT_IRQ_EN`` 2 cycles after its access phase.

A containment fault takes the named agent's link down. The drop is held until the link shows its
link-down work, and the link then comes up again through the handshake, unless ``AGENT_OFFLINE``
holds it. A memory write error takes every link down until reset and sets ``STATUS`` [1].

Fault codes
~~~~~~~~~~~

The fatal classes are the codes marked fatal below. Every code sets its ``FAULT_STATUS`` bit and
raises ``fault_event_o``.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Fault
     - Default action
     - Index
   * - 1
     - ``HFC_REQ_HDR_PAR``
     - inbound REQ flit parity
     - flit dropped, agent's link taken down, fatal
     - agent
   * - 2
     - ``HFC_SRSP_HDR_PAR``
     - inbound SRSP flit parity
     - flit dropped, agent's link taken down, fatal
     - agent
   * - 3
     - ``HFC_DATI_HDR_PAR``
     - DAT in header parity
     - beat dropped, agent's link taken down, fatal
     - agent
   * - 4
     - ``HFC_DATI_DATA_PAR``
     - DAT in data parity on a write-line's beat
     - write-line not written, error write-ack (H10), logged
     - agent
   * - 5
     - ``HFC_NO_CREDIT``
     - flit without a credit, credit overflow, unknown opcode or class
     - flit dropped, agent's link taken down, fatal
     - agent
   * - 6
     - ``HFC_SNP_TAG``
     - snoop response with an unknown tag, or for a snoop not outstanding at that agent
     - agent's link taken down, fatal
     - agent
   * - 7
     - ``HFC_SNP_TIMEOUT``
     - snoop unanswered, or a timed wait of the interface specification's Credits section, for
       ``SNP_TIMEOUT`` ticks
     - agent's link taken down, fatal
     - agent
   * - 8
     - ``HFC_MEM_TIMEOUT``
     - memory read or write unanswered for ``MEM_TIMEOUT`` ticks
     - fatal
     - request tracker of a read, 32 + write entry of a write
   * - 9
     - ``HFC_MEM_BRESP``
     - memory ``BRESP`` not OKAY
     - fatal, no further memory write, error write-acks, every link taken down until reset
     - write entry, 0xFF for a B after the writes stopped
   * - 10
     - ``HFC_MEM_RRESP``
     - memory ``RRESP`` not OKAY
     - data sent with error status, logged
     - request tracker
   * - 11
     - ``HFC_MEM_RDATA_PAR``
     - memory R data parity
     - data sent with its parity as received, logged
     - request tracker
   * - 12
     - ``HFC_MEM_RCTL_PAR``
     - memory R control parity, or an R beat that answers no read or has the wrong ``RLAST``
     - fatal
     - ``RID`` as received
   * - 13
     - ``HFC_MEM_BCTL_PAR``
     - memory B control parity, or a B that answers no write
     - fatal, memory writes stop and every link is taken down, as for ``HFC_MEM_BRESP``
     - write entry, 0xFF for a B that answers no write or comes after the writes stopped
   * - 14
     - ``HFC_SF_PAR``
     - snoop filter RAM read parity
     - fatal, entry not written
     - set, low 8 bits
   * - 15
     - ``HFC_BUF_PAR``
     - DAT in, write or read buffer RAM read parity
     - fatal
     - agent (DAT in buffer), request tracker (read buffer), 32 + write entry (write buffer)
   * - 16
     - ``HFC_EGR_PAR``
     - outbound header failed its check after the output register
     - fatal, agent's link taken down
     - agent
   * - 17
     - ``HFC_STALE``
     - write-line or release from an agent that is not the owner
     - not written, error write-ack for a write-line, counted, logged
     - agent
   * - 18
     - ``HFC_LOCK_ERR``
     - lock request answered with error status, or unlock from an agent that does not hold the lock
     - counted, logged
     - agent
   * - 19
     - ``HFC_RANGE``
     - request outside the served range, coherent request inside the lock window, lock outside it
     - error answer, logged
     - agent

Codes 0 and 20 to 31 are not used, and their status bits stay zero.

Error injection
~~~~~~~~~~~~~~~

``INJ_CTRL`` arms a one-shot single-bit flip that acts on the next transfer at the chosen point and
changes the real traffic. Writing 1 to bit 31 with byte lane 3 strobed arms the flip with the point,
bit and agent of that same write. Bit 31 reads 1 while the flip is armed and 0 once it has acted.
Writing 0 to bit 31 does not disarm it, and the other fields then read back the last written values
while the armed flip keeps those of its arm. The flip can act on a transfer from the third cycle
after the write's access phase, and the cycle before it shows no arm to the units. An arm written
while an earlier flip acts is kept, and acts on a later transfer.

The agent field selects the agent link for points 0 to 5 and 11. The other points ignore it. An arm
that names an agent the instance does not have, or point 14 or 15, never acts and stays armed until
the next arm.

.. list-table::
   :header-rows: 1

   * - Point
     - Name
     - Where the bit flips
   * - 0 to 2
     - ``HINJ_REQ``, ``HINJ_DATI``, ``HINJ_SRSP``
     - the inbound flit or beat or its parity at the agent's pins, before the check
   * - 3 to 5
     - ``HINJ_SNP``, ``HINJ_RSP``, ``HINJ_DATO``
     - the outbound flit or beat after parity generation, before the egress check
   * - 6, 7
     - ``HINJ_MEM_R``, ``HINJ_MEM_B``
     - the memory R beat or B response at the pins, before the check
   * - 8, 9
     - ``HINJ_MEM_W``, ``HINJ_MEM_AX``
     - the memory W beat, or the next AW or AR address transfer, after parity generation
   * - 10
     - ``HINJ_SF``
     - the next set read from the snoop filter RAM
   * - 11 to 13
     - ``HINJ_DBUF``, ``HINJ_WBUF``, ``HINJ_RBUF``
     - the next row read from the agent's DAT in buffer, the write buffer or the read buffer

``INJ_CTRL.bit`` counts from bit 0 of the transfer or row, its payload first and then its parity
bits, with the fields in the order of the Caulker-IOB interface specification (section Errors and
safety) where a channel is the same. A bit number past the end flips nothing.

Registers
---------

The registers sit behind the APB4 slave port. Every register is 32 bits wide at a word-aligned byte
offset in a 4 KiB space. The port never inserts a wait state: ``pready_o`` is high in every access
phase once the bridge is out of reset, and low while it is in reset. The address is decoded in the
setup phase, and ``prdata_o`` carries the register's value in the access phase. A write takes effect
at the end of its access phase. A read that directly follows a write therefore sees the write, and
also the outcome of a command that the write issued: the apply status in ``STATE`` after
``CMD.apply``, the armed flag after an arm in ``INJ_CTRL``, and a cleared bit after a write to
``FAULT_STATUS``.

We use four access types:

- RO: read-only. A write completes with ``PSLVERR`` and changes nothing.
- RW: read and write. ``pstrb_i`` selects the byte lanes that are written.
- WO: write-only command bits. A read returns zero without an error.
- RW1C: a read returns the status, and writing 1 to a bit clears it. Byte lanes without a strobe
  clear nothing.

An access to an unmapped offset completes with ``PSLVERR``, reads as zero and changes nothing. That
includes an offset that is not a multiple of 4, the gaps in the tables below, and the blocks of ports
that the variant does not have. A write to a mapped register with no strobe set completes normally
and changes nothing, except that a write to a port's shadow block always marks the port as written.
Reserved bits read as zero and ignore writes. ``pprot_i`` is not checked.

Register map
~~~~~~~~~~~~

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
     - 0xCB10_0110 (one port), 0xCB10_0410 (four ports)
     - [31:16] magic 0xCB10, [15:8] number of AXI ports, [7:0] release, major in [7:4] and minor
       in [3:0] (0x10 for release 1.0)
   * - 0x004
     - ``STATE``
     - RO
     - 0x0000_0000
     - [1:0] controller state, [2] link up, [3] forced end, [6:4] apply status, [7] injection armed
   * - 0x008
     - ``CMD``
     - WO
     - 0x0000_0000
     - [0] apply, [1] flush, [2] resume
   * - 0x00C
     - ``RETRY_MAX``
     - RW
     - 0x0000_0004
     - [3:0] give-ups before a tracker waits to be head for its final get-ownership
   * - 0x010
     - ``FLUSH_LIMIT``
     - RW
     - 0x0000_0400
     - [15:0] cycles of flush before outstanding transactions are ended by force (see Flush and safe
       state in the interface specification for the time the flush takes)
   * - 0x014
     - ``TIMEOUT``
     - RW
     - 0x0000_0040
     - [7:0] prescaler ticks before a grant, write-ack or read data times out
   * - 0x018
     - ``TICK_DIV``
     - RW
     - 0x0000_0100
     - [15:0] cycles per prescaler tick
   * - 0x020
     - ``FAULT_STATUS``
     - RW1C
     - 0x0000_0000
     - bit c is the sticky status of fault code c
   * - 0x024
     - ``FAULT_PROMOTE``
     - RW
     - 0x0000_0000
     - bit c makes fault code c fatal in addition to the fatal classes
   * - 0x028
     - ``FAULT_IRQ_EN``
     - RW
     - 0xFFFF_FFFF
     - bit c lets status bit c raise ``fault_irq_o``
   * - 0x02C
     - ``FAULT_FIRST``
     - RO
     - 0x0000_0000
     - [4:0] code, [15:8] index, [31] valid
   * - 0x030
     - ``INJ_CTRL``
     - RW
     - 0x0000_0000
     - [3:0] injection point, [16:8] bit, [31] arm
   * - 0x040
     - ``DOM_FAILED_LO``
     - RW1C
     - 0x0000_0000
     - bit d is the failed flag of ordering domain d, for domains 0 to 31
   * - 0x044
     - ``DOM_FAILED_HI``
     - RW1C
     - 0x0000_0000
     - bit d is the failed flag of ordering domain 32 + d
   * - 0x100 + 0x40 p
     - shadow block of port p
     - RW
     - see below
     - written freely, taken by the next transfer
   * - 0x200 + 0x40 p
     - active block of port p
     - RO
     - see below
     - the configuration in use

Offsets 0x01C, 0x034 to 0x03C and 0x048 to 0x0FC are unmapped, as is everything from 0x300 up.

Status and commands
~~~~~~~~~~~~~~~~~~~

``STATE`` shows the controller and the link.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
     - Meaning
   * - [1:0] state
     - 0 ``RUN``, 1 ``FLUSH``, 2 ``SAFE``
     - controller state
   * - [2] link up
     - 1
     - the fabric link is up
   * - [3] forced end
     - 1
     - a forced end has occurred since reset, so resume is refused until reset (a flush that reached
       ``FLUSH_LIMIT`` counts as one)
   * - [6:4] apply status
     - 0 ``IDLE``, 1 ``BUSY``, 2 ``DONE``, 3 ``REJECTED``, 4 ``ABORTED``
     - outcome of the latest apply request
   * - [7] injection armed
     - 1
     - an injected flip is armed and has not acted yet

Writing 1 to a ``CMD`` bit issues that command once. The bits act only when byte lane 0 is strobed,
and several bits may be set in one write.

- Apply starts a transfer for every port whose shadow block was written since the port's last
  transfer, and the apply status becomes ``BUSY``. With no such port it becomes ``DONE`` at once.
  An apply written while a transfer runs adds the ports written since to the running transfer. All
  ports of one transfer are copied in the same cycle, so a transfer is applied whole or not at all.
- Flush starts a flush from ``RUN``. In ``FLUSH`` and ``SAFE`` it has no effect.
- Resume leaves ``SAFE`` for ``RUN`` if no fatal fault status bit is set and no forced end has
  occurred since reset. Otherwise it is refused and the state stays ``SAFE``. Outside ``SAFE`` it has
  no effect.

An apply written in ``FLUSH`` or ``SAFE``, or in the cycle in which a flush starts, sets the apply
status to ``REJECTED`` and changes nothing. A flush that starts while the status is ``BUSY`` sets it to
``ABORTED``. No port of an aborted transfer is copied, and each keeps its written mark, so the next
apply after resume takes it again.

A shadow write in the cycle in which its port is copied is not part of that copy. The port stays
marked as written.

Fault log and injection
~~~~~~~~~~~~~~~~~~~~~~~

``FAULT_STATUS`` holds one sticky bit per fault code, with the codes as listed under Errors and
safety. Writing 1 to a bit clears it, unless the same fault recurs in that cycle. ``FAULT_FIRST`` records the first fault reported after ``FAULT_STATUS`` was last all
zero. The index is the tracker, slot or port that the code names. The record is cleared, valid
included, when ``FAULT_STATUS`` becomes zero.

``INJ_CTRL`` selects an injection point (0 to 14, as listed under Errors and safety) and a bit of the
transfer and its parity at that point. Point 15 is reserved and must not be used. Writing 1 to bit 31
with byte lane 3 strobed arms a one-shot flip with the point and bit in the register after that
write, so one write can set all three. Bit 31 reads 1 while the flip is armed and 0 once it has
acted. Writing 0 to bit 31 does not disarm it. A flip can act on a transfer from the cycle after the
write. An arm written in the cycle in which the previous flip acts is kept, but a transfer in the
cycle after that write may pass unchanged, so its flip acts on the next transfer from the second
cycle after the write.

``DOM_FAILED_LO`` and ``DOM_FAILED_HI`` hold the failed flag of each ordering domain, numbered as
under Ordering domains. Writing 1 to a bit clears that domain's flag.

Port configuration
~~~~~~~~~~~~~~~~~~

Each port has a shadow block that software writes and an active block that shows the configuration
in use. Both have the same layout, and both reset to the same values. Window w (0 to 3) has its
three registers at 0x10 + 0x0C w, 0x14 + 0x0C w and 0x18 + 0x0C w.

.. list-table::
   :header-rows: 1

   * - Offset in block
     - Name
     - Reset
     - Fields
   * - 0x00
     - ``DMODE``
     - 0x0000_0000
     - [1:0] domain mode
   * - 0x04
     - ``QOS``
     - 0x4060_C301 (one port), 0x1018_30C1 (four ports)
     - [3:0] weight, [9:4] write tracker cap, [15:10] read tracker cap, [22:16] write slot cap,
       [30:24] read slot cap
   * - 0x10 + 0x0C w
     - ``WIN_BASE``
     - 0x0000_0000
     - [27:0] base, address bits 39:12
   * - 0x14 + 0x0C w
     - ``WIN_TARGET``
     - 0x0000_0000
     - [27:0] target, address bits 39:12
   * - 0x18 + 0x0C w
     - ``WIN_CFG``
     - 0x0000_2801 (window 0), 0x0000_0000 (windows 1 to 3)
     - [0] enable, [13:8] size as log2 of bytes

Offsets 0x08 and 0x0C of a block are unmapped.

The domain modes are 0 (per ID), 1 (per port, strict) and 2 (relaxed). Mode 3 is reserved, and a
write of 3 leaves the field unchanged.

The reset caps split each engine pool evenly between the ports. On the one-port variant the weight is
1 and the caps are 48 write trackers, 48 read trackers, 96 write burst slots and 64 read burst slots.
On the four-port variant each port has weight 1 and caps of 12, 12, 24 and 16.

At reset window 0 is enabled with base 0, target 0 and size 2^40 bytes, which maps the whole address
space to itself. The other windows are disabled. Software must write a window size between 12 and 40.
The register stores any value without a check.

Caulker-IOB interface specification
===================================

Caulker-IOB carries writes and reads from non-coherent AXI4 DMA masters into a directory-based
coherent fabric. Each write line acquires ownership at the home in parallel with the others and is
made visible strictly in the order that its ordering domain requires. Reads use read-once requests
and return through a reorder buffer. Every path carries odd byte parity, an ordering watchdog checks
what leaves the bridge, and a controller can apply new configuration to a port or flush the whole
bridge to a safe state while traffic runs.

This document states what is seen at the ports and registers. A testbench written from it alone
should be able to predict every response, or know that the order between two events is free.

Clock, reset and variants
-------------------------

There is one clock, ``clk_i``, at 575 MHz, and one asynchronous active-low reset, ``rst_ni``. The
reset is synchronized on deassertion inside the bridge, so the bridge leaves reset two rising edges
after ``rst_ni`` rises. The APB port runs on the same clock.

.. list-table::
   :header-rows: 1

   * - Variant
     - Top
     - AXI4 ports
     - Data
     - IDs per port
     - Address
   * - PCIe and Ethernet DMA
     - ``ckb_iob_x1``
     - 1
     - 256 bit
     - 64
     - 40 bit
   * - Sensor DMA
     - ``ckb_iob_x4``
     - 4
     - 128 bit
     - 16
     - 40 bit

Both variants share the fabric port, the engines and the safety logic. The four-port variant repeats
the AXI port signals with prefixes ``s0_`` to ``s3_`` in place of ``s_``. Its ports carry 128 data
bits, 16 strobes, 16 data parity bits, 2 strobe parity bits and 4-bit IDs, and a line takes four
beats. Its APB, fabric and fault signals are those of the one-port variant. One port alone can carry
at most 16 bytes per cycle, half of the fabric's rate.

While ``rst_ni`` is low, and until the internal reset is released, every ready, valid and credit
output is low and no port accepts a transfer. These outputs are gated by ``rst_ni`` itself, so
while it is low they do not depend on the state of any flop. A transfer presented in the first cycle
after reset is accepted normally once the port raises its ready, and waits for fabric credits as
usual.

Ports of the one-port variant
-----------------------------

AXI4 slave port
~~~~~~~~~~~~~~~

The AXI4 signals follow the AXI4 protocol with the widths below. ``AWLOCK`` and ``ARLOCK`` are
carried for parity only and exclusive access is not supported, so an exclusive write gets OKAY, never
EXOKAY. ``AWCACHE``, ``AWPROT`` and ``AWQOS`` (and their AR twins) are accepted and ignored.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``s_awvalid_i``, ``s_awready_o``
     - in, out
     - 1
     - AW handshake
   * - ``s_awid_i``
     - in
     - 6
     - write ID
   * - ``s_awaddr_i``
     - in
     - 40
     - byte address
   * - ``s_awlen_i``, ``s_awsize_i``, ``s_awburst_i``
     - in
     - 8, 3, 2
     - burst shape (FIXED, INCR, WRAP)
   * - ``s_awlock_i``, ``s_awcache_i``, ``s_awprot_i``, ``s_awqos_i``
     - in
     - 1, 4, 3, 4
     - attributes
   * - ``s_awaddr_par_i``
     - in
     - 5
     - odd parity per address byte
   * - ``s_awctl_par_i``
     - in
     - 5
     - odd parity per control byte (below)
   * - ``s_wvalid_i``, ``s_wready_o``
     - in, out
     - 1
     - W handshake
   * - ``s_wdata_i``, ``s_wstrb_i``, ``s_wlast_i``
     - in
     - 256, 32, 1
     - write data
   * - ``s_wdata_par_i``
     - in
     - 32
     - odd parity per data byte
   * - ``s_wstrb_par_i``
     - in
     - 4
     - odd parity per byte of ``WSTRB``
   * - ``s_wlast_par_i``
     - in
     - 1
     - odd parity over ``{7'b0, WLAST}``
   * - ``s_bvalid_o``, ``s_bready_i``
     - out, in
     - 1
     - B handshake
   * - ``s_bid_o``, ``s_bresp_o``
     - out
     - 6, 2
     - write response
   * - ``s_bpar_o``
     - out
     - 2
     - [0] over the BID byte, [1] over ``{6'b0, BRESP}``
   * - ``s_ar*``
     - 
     - 
     - as AW, with ``s_araddr_par_i`` and ``s_arctl_par_i``
   * - ``s_rvalid_o``, ``s_rready_i``
     - out, in
     - 1
     - R handshake
   * - ``s_rid_o``, ``s_rdata_o``, ``s_rresp_o``, ``s_rlast_o``
     - out
     - 6, 256, 2, 1
     - read data
   * - ``s_rdata_par_o``
     - out
     - 32
     - odd parity per data byte, as received from the fabric
   * - ``s_rctl_par_o``
     - out
     - 2
     - [0] over the RID byte, [1] over ``{5'b0, RLAST, RRESP}``

Every parity bit is odd: a byte and its parity bit together hold an odd number of ones. An ID is
zero-extended to 8 bits before its parity is taken. The five control bytes of AW and AR are:

.. list-table::
   :header-rows: 1

   * - Byte
     - Contents
     - A parity error here
   * - 0
     - ID, zero-extended
     - fatal, burst gets no response
   * - 1
     - LEN
     - fatal, burst gets no response
   * - 2
     - ``{2'b0, LOCK, SIZE, BURST}``
     - fatal, burst gets no response
   * - 3
     - ``{CACHE, QOS}``
     - burst not performed, SLVERR
   * - 4
     - ``{5'b0, PROT}``
     - burst not performed, SLVERR

A parity error in an address byte also means the burst is not performed and is answered SLVERR. A
burst with a fatal control parity error gets no response at all, because a response on a corrupted
ID or length would be taken by the wrong transaction. The master must then be reset. The W beats of
such a write burst are still consumed up to ``WLAST``.

APB4 slave port
~~~~~~~~~~~~~~~

``paddr_i`` (12 bits), ``psel_i``, ``penable_i``, ``pwrite_i``, ``pwdata_i`` (32), ``pstrb_i`` (4),
``pprot_i`` (3), ``pready_o``, ``prdata_o`` (32) and ``pslverr_o``. The port never inserts wait
states. An access to an unmapped offset, or a write to a read-only register, completes with
``PSLVERR`` and changes nothing. The register map is given under Registers below.

Fault outputs
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``fault_irq_o``
     - 1
     - high while any fault status bit enabled in ``FAULT_IRQ_EN`` is set, one cycle after the bit
   * - ``fault_fatal_o``
     - 1
     - high while any fatal fault status bit is set, one cycle after the bit
   * - ``fault_event_o``
     - 1
     - one-cycle pulse for each cycle in which a fault is reported
   * - ``fault_code_o``
     - 5
     - code of the reported fault, valid with ``fault_event_o``

Fabric port
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Channel
     - Dir
     - Signals
     - Credit
   * - REQ
     - out
     - ``fab_req_valid_o``, ``fab_req_flit_o`` (256), ``fab_req_par_o`` (32)
     - ``fab_req_crd_i[0]`` acquire class, ``[1]`` release class
   * - DAT out
     - out
     - ``fab_dato_valid_o``, ``fab_dato_hdr_o`` (16), ``fab_dato_hpar_o`` (2),
       ``fab_dato_data_o`` (256), ``fab_dato_dpar_o`` (32)
     - ``fab_dato_crd_i``
   * - SRSP
     - out
     - ``fab_srsp_valid_o``, ``fab_srsp_flit_o`` (256), ``fab_srsp_par_o`` (32)
     - ``fab_srsp_crd_i``
   * - SNP
     - in
     - ``fab_snp_valid_i``, ``fab_snp_flit_i``, ``fab_snp_par_i``
     - ``fab_snp_crd_o``
   * - RSP
     - in
     - ``fab_rsp_valid_i``, ``fab_rsp_flit_i``, ``fab_rsp_par_i``
     - ``fab_rsp_crd_o``
   * - DAT in
     - in
     - ``fab_dati_valid_i``, ``fab_dati_hdr_i``, ``fab_dati_hpar_i``, ``fab_dati_data_i``,
       ``fab_dati_dpar_i``
     - ``fab_dati_crd_o``
   * - link
     - out, in
     - ``fab_link_req_o``, ``fab_link_ack_i``
     - 

Write path
----------

Windows and translation
~~~~~~~~~~~~~~~~~~~~~~~

Each port has four address windows. Window *w* hits when it is enabled and the top bits of the
burst's start address, from bit ``size_log2`` up, equal those of its base. Base and target are given
in 4 KiB units and ``size_log2`` runs from 12 to 40. A hit replaces those top bits with the target's,
so translation needs no adder. The lowest-numbered window that hits is used. A burst is matched by its
start address only, which is enough because an AXI burst never crosses a 4 KiB boundary. Out of reset
window 0 maps the whole 40-bit space to itself and the other windows are disabled.

A burst that hits no window is not performed. It is answered DECERR without fabric traffic, its W
data is consumed, and the fault ``FC_WIN_MISS`` is logged.

Bursts and lines
~~~~~~~~~~~~~~~~

The front end splits each write burst into 64-byte lines. INCR and WRAP bursts split at line
boundaries. A WRAP burst whose wrap point falls inside a line yields two separate pieces of that
line, written one after the other. Every beat of a FIXED burst merges into one line in beat order, so
a later strobe wins. Narrow and unaligned beats merge under their strobes. A line is handed on only
when all of its beats have arrived, so a parity error on any of its beats is known first.

Each line becomes one of three entries for the write engine:

- written, when its merged byte mask is nonzero. It is written at the home with exactly those bytes.
- empty, when its mask is zero. It is resolved without fabric traffic, so a burst crossing a line
  boundary with zero strobes on one side writes only the other line.
- dropped, when it is not performed. It is resolved with SLVERR or DECERR.

A burst that is not performed at all (address or attribute parity error, window miss, a shape the
bridge does not perform, or the safe state) becomes a single dropped entry. After a W parity error
the faulty line and every later line of the burst become one dropped entry, the remaining beats are
consumed, and lines handed on earlier stay written.

Bursts of a shape the bridge does not perform are answered SLVERR without fabric traffic and without
a fault: a reserved BURST code, a WRAP length other than 2, 4, 8 or 16 beats, a WRAP start address not
aligned to SIZE, and a SIZE wider than the bus. A burst ends after LEN + 1 beats, except a burst
with a corrupted ID, LEN or shape byte, whose beats are taken up to ``WLAST``.

``WLAST`` must agree with LEN. A ``WLAST`` on any beat but the last of the burst, or a last beat
without ``WLAST``, is the fatal fault ``FC_WLAST`` with the port as index. The burst still ends after
LEN + 1 beats. The line that holds the disagreeing beat and every later line of the burst become one
dropped entry, so a performed burst is answered SLVERR and lines handed on earlier stay written. A
burst that is not performed keeps its response. The port's W beats can no longer be paired with
their bursts, so from then on until reset every later line of the port is dropped in the same way
and no further write of the port reaches the fabric, also after a resume. Only the first disagreement of a port is
reported. A beat whose ``WLAST`` parity is wrong is reported as ``FC_W_PAR`` and its ``WLAST`` is
not compared, and the beats of a burst with a corrupted ID, LEN or shape byte are never compared.

An AW or AR reports at most one fault, in this order of priority: control parity, then address or
attribute parity, then window miss. In the safe state a window miss is still logged but the burst is
answered SLVERR.

A port accepts at least 4 bursts ahead of their W data and may hold further AWs until W data
arrives. A port accepts a new AW only while fewer than 64 of its lines wait for W data, and only while the W
beats still owed by accepted bursts, plus the new burst's length, stay at or below 512. It accepts a
new AR only while the R beats still owed by accepted read bursts, plus the new one's, stay at or below
512. These limits bound the time to drain a port. In the cycle after an AW handshake the line limit
counts that burst as many lines as it has beats, an upper bound, and its exact line count from the
next cycle on.

Byte parity is carried from the W pins to the DAT out pins and never regenerated. Inside the bridge
each byte lane keeps one parity bit over its data byte and its mask bit (the pin's data parity XOR
the strobe). The data parity sent on DAT out is that lane parity XOR the mask bit, so a mask bit
flipped inside the bridge shows up as a data parity error at the home and at the bridge's own egress
check. Address parity is carried from the AW pins to the REQ pins. Translation and line alignment
adjust it by the parity of the bits they change.

Ordering domains
~~~~~~~~~~~~~~~~

Each port has one domain mode, set through its shadow registers.

.. list-table::
   :header-rows: 1

   * - Mode
     - Domain of a written line
     - What is ordered
   * - per-ID (reset)
     - the AXI ID (one-port), ``{port, ID[3:0]}`` (four-port)
     - writes with one ID become visible in AW order
   * - per-port strict
     - 0 (one-port), ``{port, 4'b0}`` (four-port)
     - every write of the port becomes visible in AW order
   * - relaxed
     - none
     - nothing, lines commit as soon as they are owned

Each domain has an 8-bit sequence number that advances by one per write-line sent, so the numbers
on the fabric are consecutive per domain. A line merged into another takes no number. A line in relaxed
mode still carries its per-ID domain number and sequence number, with ``ordered`` clear. There are at
most 64 domains. A change of a port's mode takes effect only after that port is quiet, so no chain
spans two modes.

B responses are returned in AW order per ID in every mode. B responses of different IDs may come in
any order.

Write engine behaviour seen at the fabric
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each written line takes one of 48 write trackers and issues get-ownership at once, in parallel with
every other tracker. A tracker commits when it owns its line, is at the head of its domain's chain,
and the bridge's outbound queues have room for its messages. Commit sends the write-line on REQ and
its two data beats on DAT out, each as soon as a credit of its pool is free. The write-line ends the bridge's ownership of the line, because the
bridge never holds dirty data. The head token passes to the next line of the chain one cycle after a
commit, so one chain commits a line every two cycles. At most 127 write-lines await their write-ack
at once, and commit stalls at that limit.

At most one tracker requests or holds ownership of a line. A new line of a per-ID or per-port strict
domain that matches the domain's tail tracker, before that tracker is selected for commit, is merged
into it under the new mask. No line is merged into a tracker that is being committed, is on its
final attempt, or has answered PENDING, and the tracker being merged into is held out of commit
selection in that cycle, so merged bytes are never lost. A tail that was ready for commit selection in
the cycle before takes no merge and is not held. The new line waits until the tail is selected or
no longer ready, so a stream of merges never keeps a ready line from commit. Any other new line that matches a busy tracker waits until that tracker
has committed before it issues get-ownership. In relaxed mode this wait stalls only that line.

A B response is sent when the burst's last entry has been seen and every written line of it is
acknowledged. Its response is:

- DECERR for a window miss.
- SLVERR if any entry was dropped, any line ended without being written, or any grant or write-ack
  carried the error status.
- OKAY otherwise.

A burst whose line was merged into an older burst's tracker completes that older burst when the
merged line is resolved, with that line's status. The older burst never waits for the rest of the
newer one.

Failed ordered domains
~~~~~~~~~~~~~~~~~~~~~~

A per-ID or per-port strict domain is marked failed when one of its entries is dropped, or one of its
lines ends without being written (buffer parity error, grant with error status, flush). The decision
is made in the commit stage, so no later line of the domain slips out first. A failed domain stays
failed until software writes 1 to its bit of ``DOM_FAILED``. It is not cleared by the failed burst's
B handshake, because the master may already have issued later writes that it cannot withdraw. While a
domain is failed, each of its lines ends without being written (with a release if it was owned) and
its burst is answered SLVERR. Lines committed before the failure stay. A failure covers the failing
line and every younger line of its domain, while older lines of the domain are still written.
Software should clear a failed domain only after every open burst of that domain has had its B
response, because a burst still open at the clear may be partly written. A burst of a failed domain that
writes no byte (every strobe zero) is answered OKAY, because nothing of it can become visible.

A write-ack with error status ends its line unwritten, makes its burst SLVERR and logs
``FC_WACK_ERR``, but does not mark the domain failed, because the lines behind it may already have
left the bridge. The home keeps the order instead. Under H11 it refuses every later write-line of
that domain and acknowledges each with error status, in write-line order. Each refused line
therefore also ends unwritten, its burst is answered SLVERR and ``FC_WACK_ERR`` is logged again, so
no write of the domain becomes visible behind the lost line.

A refusal covers only the refused domain. Other domains, relaxed lines and reads go on, and in
per-port strict mode the domain is the whole port. The home knows a domain only by its number, so
the refusal also holds for lines that carry that number after a change of the port's mode. It lasts
until the bridge's link goes down, so neither a flush with resume nor a write to ``DOM_FAILED``
ends it. Software recovers with a flush and a link restart. It writes ``CMD.flush``, waits until
every open burst has had its B response, and resets the bridge. The reset drops the link request,
and the home clears the refusal with the rest of H8. A flush that ends by force cycles the link
itself and so clears the refusal too, but a reset is then still needed to leave the safe state.

Read path
---------

The front end splits each read burst into line pieces in the same way as writes. Each piece takes a
read tracker and two reorder-buffer rows and issues read-once. Data beats may arrive in any order.
R beats are returned per ID in AR order. Bursts of different IDs may interleave only at piece
boundaries. No beat of another burst goes out between the beats of one piece, and on the four-port
variant idle cycles can come between them. Narrow and unaligned beats take their lanes from the line
as AXI places them. Read data keeps the parity it arrived with.

.. list-table::
   :header-rows: 1

   * - Condition
     - RRESP
     - Data
   * - normal
     - OKAY
     - from the home
   * - DAT in data parity error or DAT in error status
     - SLVERR
     - as received, with its parity
   * - reorder-buffer parity error
     - SLVERR for the beats read from the failing row, the rest of the piece keeps its response
     - as stored, with its parity
   * - window miss
     - DECERR
     - zero, correct parity
   * - address or attribute parity error, or safe state
     - SLVERR
     - zero, correct parity

Each line piece is read from the home with one read-once, so the bytes it returns are one whole state
of the line at the home, even while writes to that line race the read.

A read that is not performed is answered with every beat of the burst, in order with the other
bursts of its ID. When a flush ends a read by force, each piece still waiting returns SLVERR with zero
data and correct parity, in per-ID order, and late data for it is dropped without a fault. A piece
whose data arrived before a forced end returns it OKAY, also after pieces of its burst that ended by
force.

Fabric messages
---------------

Flit format
~~~~~~~~~~~

REQ, SNP, SRSP and RSP flits share one 256-bit layout (``ckb_flit_t``). Every field is byte aligned,
and reserved bits are zero.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0, bits 3:0
     - opcode
   * - 0, bit 4
     - ``err`` (error status)
   * - 0, bit 5
     - ``pending`` (snoop-response state)
   * - 0, bit 6
     - ``rel_class`` (release class on REQ)
   * - 0, bit 7
     - ``ordered`` (write-line of an ordered domain)
   * - 1
     - ``txn``
   * - 2 to 6
     - line address, bits 5:0 zero
   * - 7 to 14
     - byte mask, bit *i* for line byte *i*
   * - 15, bits 5:0
     - ordering domain
   * - 16
     - sequence number
   * - 17 to 31
     - reserved

DAT flits carry 256 data bits with 32 parity bits and a 16-bit header (``ckb_dat_hdr_t``) with two
parity bits: byte 0 is ``txn`` and byte 1 is ``{6'b0, err, beat}``. Beat 0 holds line bytes 0 to 31
and beat 1 holds bytes 32 to 63.

.. list-table::
   :header-rows: 1

   * - Message
     - Channel
     - Opcode
     - ``txn``
     - Other fields
   * - read-once
     - REQ, acquire
     - 1
     - read tracker
     - address
   * - get-ownership
     - REQ, acquire
     - 2
     - write tracker
     - address
   * - write-line
     - REQ, release
     - 3
     - write burst slot
     - address, mask, domain, sequence, ordered
   * - release
     - REQ, release
     - 4
     - write tracker
     - address
   * - snoop-invalidate
     - SNP
     - 5
     - home's snoop tag
     - address
   * - snoop-response
     - SRSP
     - 6
     - snoop tag, echoed
     - address, ``pending`` (1 PENDING, 0 RETURNED)
   * - grant
     - RSP
     - 7
     - write tracker
     - ``err``
   * - write-ack
     - RSP
     - 8
     - write burst slot
     - domain and sequence echoed, ``err``
   * - write data
     - DAT out
     - 
     - write burst slot
     - two beats, in write-line order
   * - read data
     - DAT in
     - 
     - read tracker
     - two beats in any order, ``err``

The home pairs write data with write-lines by order, as AXI pairs W with AW.

Parity on the fabric is odd per byte. In a REQ flit the address bytes carry the parity from the AXI
pins. Every other header byte gets parity generated at egress, and DAT out data parity is derived
from the lane parity as described above. The bridge checks every outbound flit against its parity
after the output register, and every inbound header before use.

Credits
~~~~~~~

A sender may send a flit only while it holds a credit for it. Each pulse of a credit return grants
exactly one credit. The receiver grants its credits after link bring-up and again each time it frees
a buffer entry. A credit is a promise that the flit will be consumed without waiting on anything.

.. list-table::
   :header-rows: 1

   * - Pool
     - Direction
     - Granted by
     - Counts up to
   * - REQ acquire class
     - out
     - fabric
     - 64
   * - REQ release class
     - out
     - fabric
     - 64
   * - DAT out
     - out
     - fabric
     - 64
   * - SRSP
     - out
     - fabric
     - 64
   * - SNP
     - in
     - bridge
     - 8
   * - RSP
     - in
     - bridge
     - 16
   * - DAT in
     - in
     - bridge
     - 16 beats

A credit pulse that would take an outbound pool past 64, or an inbound flit sent without a credit, is
a protocol fault, and the flit is dropped. Credit pulses while the link is down are ignored. After
link-up the bridge grants its inbound credits one pulse per cycle.

Release-class messages go first on REQ. After 8 release-class flits in a row while an acquire flit
waited with a credit, that acquire flit goes next. The acquire class alternates between get-ownership
and read-once. SRSP has its own pool, so snoop responses never wait behind requests.

Link bring-up
~~~~~~~~~~~~~

The link comes up with a four-phase handshake. After reset the bridge waits until
``fab_link_ack_i`` is low and then raises ``fab_link_req_o``. The fabric raises the acknowledge once
it has discarded everything in flight to and from the bridge, zeroed its credits toward the bridge
and applied H8. Each side then grants its inbound credits and traffic starts. A request that falls
(bridge reset, or the bridge cycling its link after a lost message) or an acknowledge that falls
(fabric reset) takes the link down. Both sides then discard what is in flight from the other, zero
their outbound credits and come up again through the same handshake.

After ``fab_link_ack_i`` falls the bridge may still show a flit or a credit pulse in the next two
cycles, and the fabric must discard them. A grant, write-ack or DAT in beat on the pins in the last
cycle before the acknowledge falls is taken. A snoop in that cycle is dropped unanswered, because its
answer would go out on the next link. After a fabric-side drop the bridge lowers
``fab_link_req_o`` before it raises it again, so every bring-up is a full four-phase handshake.

Grant and write-ack flits may carry the line address or zero there, and the bridge ignores it. A
grant with error status means the bridge did not get ownership. It sends nothing more for that
request, the line ends unwritten, and its burst is answered SLVERR. A write-ack with error status
means the line's bytes were not written, and its burst is answered SLVERR. For a line of an ordered
domain the home also refuses the rest of that domain under H11. A domain's sequence number is kept
across a change of its port's mode.

Conditions of use at the home
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bridge relies on the home keeping these rules. They follow the full-map write-invalidate
directory of the CC-NUMA multiprocessor reference (its sections on the directory protocol and on
deadlock avoidance), scaled to 64-byte lines.

- H1. Transactions to one line are serialized at the home, and requesters are served in rotation.
- H2. Get-ownership snoops every sharer and the owner except the requester, then grants and records
  the requester as owner.
- H3. On RETURNED the owner is cleared. On PENDING the home waits until the bridge is no longer the
  owner, which may already be the case.
- H4. Release-class messages and snoop-responses are consumed unconditionally and never wait behind
  acquire-class messages. A write-line merges its masked bytes and is then acknowledged. A release
  clears the owner and has no response. A release-class message from an agent that is not the line's
  owner is stale. It is discarded and counted, and a stale write-line is acknowledged with error
  status.
- H5. A get-ownership from the recorded owner waits for that owner's release-class message first. A
  read-once never snoops its requester. The bridge relies on this when it requests a line again right
  after its own release, because the new request can reach the home first.
- H6. Snoops travel at higher priority than responses and may overtake a grant for the same line.
- H7. Requests from one agent are applied in the order sent within each class, and a write-line from
  the owner is applied on arrival, so write-lines become visible in the order the bridge sends them.
- H8. When the bridge's link goes down, the home discards half-received write-lines and unpaired data
  beats, treats every snoop outstanding at the bridge as RETURNED, clears the bridge as owner
  everywhere, and ends every refusal of H11.
- H9. Write-acks to the bridge are returned in the order its write-lines were applied or refused.
- H10. A write-line whose data or data header arrives with a parity error is not merged, ends the
  bridge's ownership of its line as an applied one would, and is acknowledged with error status.
- H11. Once the home acknowledges an ordered write-line of the bridge (``ordered`` set) with error
  status, whether stale under H4, refused under H10 or failed at the home, it refuses every later
  ordered write-line from the bridge with the same domain. A refused write-line is not merged, ends
  the bridge's ownership of its line as an applied one would, and is acknowledged with error status.
  The refusal lasts until the bridge's link goes down. Write-lines with ``ordered`` clear neither
  start a refusal nor are refused.

H7 and H9 assume that the bridge's requests meet one ordering point, as with a single home. A fabric
that interleaves addresses over several homes must keep that order across them, and H11 then
applies across them too.

The bridge sends the write-lines of a domain without waiting for their write-acks, so once a
write-line has been refused the ones behind it are already on their way. H11 is what keeps writes
of an ordered domain visible in AW order when the home refuses a line. With a home that does not
keep H11, that order holds only as long as no write-line of the domain is refused.

Snoops
~~~~~~

A snoop is answered on SRSP within 6 cycles of its SNP flit whenever an SRSP credit is free,
counted from the cycle the SNP flit is valid on the pins to the cycle the SRSP flit is valid there. The
answer never waits for a commit or a request credit.

.. list-table::
   :header-rows: 1

   * - Bridge state for the line
     - Response
     - Action
   * - no tracker, or a tracker that does not own the line
     - PENDING
     - an outstanding get-ownership notes that it was snooped
   * - owned by the head of its chain, also while being merged into
     - PENDING
     - the line commits with top priority
   * - owned, not the head, waiting behind an older write or being merged into
     - RETURNED
     - the tracker gives the line up, counts a retry and requests it again

Only a tracker that requests or holds ownership of the line is matched. A tracker that has already
committed the line, or one that waits for an older tracker of the same line, is not matched, so the
snoop then finds no tracker.
A second snoop on a tracker whose get-ownership was already snooped answers PENDING again. The snoop
is decided on the tracker's state after that cycle's grant.

A tracker that answered PENDING always ends its ownership with a release-class message. A grant that
arrives after its get-ownership was snooped is ended at once: the line commits if its tracker is the
head, and is released with a retry counted otherwise. After ``RETRY_MAX`` give-ups (register, reset
4) a tracker issues its final get-ownership only when it is the head of its chain. A head tracker is
never given up, so every write completes after at most ``RETRY_MAX + 1`` grants, with ``RETRY_MAX``
the largest value it has held since the line's first get-ownership.

Performance
-----------

Full-line writes to unshared lines on one ID, with a 60-cycle home round trip, sustain at least 90%
of 32 bytes per cycle, which is 0.45 lines per cycle. One chain commits a line every two cycles and
DAT out carries two beats per line, so 0.5 lines per cycle is the ceiling. The figures below were
measured by ``test_x1_perf`` and ``test_x4_perf`` (``make test``) with the testbench's home granting
32 credits per REQ class and 64 on DAT out, with its round trip and credit loop both set to 60 cycles
and no jitter. The sustained rate is taken from the end of the 200th line's W data to the end of the
last line's, and the whole-run rate from the first W beat to the last.

.. list-table::
   :header-rows: 1

   * - Build and ports
     - Lines
     - Sustained
     - First to last W
     - Ports finish within
   * - one-port
     - 1,200
     - 0.978
     - 0.981
     - 
   * - four-port, four ports at weight 1
     - 1,280
     - 0.979
     - 0.990
     - 62 cycles (2.4% of the run)
   * - four-port, two ports at weight 1
     - 1,280
     - 0.978
     - 0.980
     - 49 cycles (1.9% of the run)

Rates are fractions of 32 bytes per cycle. A 128-bit port carries at most 16 bytes per cycle, so the
four-port figure is taken over two or four ports. Ports with equal weights and equal work finish
within 3% of the run of each other, and ports whose caps leave them lines to send take shares of the
lines in proportion to their weights, each within a tenth of its share.

Write tracker budget
~~~~~~~~~~~~~~~~~~~~

A write tracker is busy from its allocation to the cycle after its commit decision. At 0.45 lines per
cycle the 48 trackers allow 107 cycles per line. Each stage below is counted between the cycles in
which its two events are seen, at the fabric pins where named. The four-port column is the run with
four ports.

.. list-table::
   :header-rows: 1

   * - Stage
     - One-port, mean
     - Four-port, mean
     - Least seen
   * - allocation to get-ownership at the pins
     - 3.0
     - 4.1
     - 3
   * - get-ownership to grant, both at the pins (the home's round trip)
     - 62.0
     - 62.0
     - 61
   * - grant at the pins to commit pick
     - 25.1
     - 20.8
     - 4
   * - commit pick to commit decision
     - 4.0
     - 4.0
     - 4
   * - decision to free tracker
     - 1
     - 1
     - 1
   * - tracker lifetime
     - 95.1
     - 92.0
     - 75
   * - decision to write-line at the pins
     - 2.0
     - 2.0
     - 2
   * - decision to the line's last data beat at the pins
     - 3.0
     - 3.0
     - 3

A line spends at least 12 cycles in the bridge besides the home's round trip. The rest of the mean is
the wait for the head of the chain, because one ID commits at most one line every two cycles and
lines arrive nearly as fast. Acquire flits wait a cycle more on the four-port build because they
share REQ with the write-lines of four chains.

Outbound credit loops
~~~~~~~~~~~~~~~~~~~~~

A pool of *C* credits whose credits come back *L* cycles after their flit was on the pins sustains
*C* / (*L* + 3) flits per cycle. The 3 cycles are the bridge's own share of the loop: a credit pulse
on the pins in cycle *c* is counted in the pool's counter at the end of cycle *c* + 1, a pick in cycle
*c* + 2 can spend it, and the flit is on the pins in cycle *c* + 3. The write engine's commit pick
takes no credit. It reserves room in the outbound queues, and each flit waits there for its credit.

.. list-table::
   :header-rows: 1

   * - Pool
     - Flits per line
     - Needed at 0.45 lines per cycle
     - Credits in the test
     - Loop *L* + 3 in the test
     - Sustains, flits per cycle
     - Mean credits idle at the bridge
   * - REQ acquire class
     - 1
     - 0.45
     - 32
     - 64
     - 0.50
     - 3.0
   * - REQ release class
     - 1
     - 0.45
     - 32
     - 64
     - 0.50
     - 2.4
   * - DAT out
     - 2
     - 0.9
     - 64
     - 64
     - 1.0
     - 3.8

The idle means are from the one-port run. The rest of each pool, 29 to 60 credits, is in flight
between the bridge and the fabric, so none of the three pools ran dry in the sustained window.

Conditions of use for the write rate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

To sustain 0.45 lines per cycle, the fabric must grant at least 0.45 (*L* + 3) credits in each REQ
class and 0.9 (*L* + 3) credits on DAT out, rounded up, where *L* is its own credit loop in cycles
from a flit on the bridge's pins to the credit pulse that returns it. A loop of 61 cycles, as in the
test, needs 29 and 58. Because a pool counts at most 64 credits, DAT out holds the rate only for
*L* up to 68 cycles and each REQ class for *L* up to 139. These counts leave no margin. With exactly
these counts at a 61-cycle loop and the test's round trip, full-line writes sustain at least 0.88 of
32 bytes per cycle, so the counts alone do not promise 0.90 (``make test``, ``test_x1_perf`` and
``test_x4_perf`` measure 0.889 on the one-port variant and 0.902 on the four-port variant over four
ports). To reach the ceiling of 0.5 lines per cycle the pools need 0.5 (*L* + 3) and *L* + 3
credits.

The home's round trip *R*, from get-ownership on the pins to grant on the pins, must stay at or below
93 cycles on the one-port variant and 88 cycles on the four-port variant, so that the 48 trackers
cover 0.45 lines per cycle. With the credits of the performance test, a 61-cycle credit loop and
*R* at its bound, full-line writes sustain 0.905 of 32 bytes per cycle on the one-port variant and
0.913 on the four-port variant over four ports (``make test``, ``test_x1_perf`` and
``test_x4_perf``). Time that lines of one chain wait for each other counts against the same budget.

A write burst slot is held from the burst's first line until its B enters the port's two-entry
output buffer, so its number can be used again up to two B responses before their handshake on the
pins. The port's slot cap counts the burst until the B handshake, which adds the write-ack's round
trip to the tracker's lifetime. In a run of the four-port weight test (``test_x4_perf``) with
the port at weight 2 limited to 24 slots, that port carried 0.153 one-line bursts per cycle, so a slot
was held about 157 cycles. A port's share of full-line writes therefore needs about 157 slots per line
per cycle, and with the reset cap of 24 slots one port carries at most about 0.15 lines per cycle
whatever its weight. The weight test now gives that port 36 slots.

Errors and safety
-----------------

Every check registers its result, so a fault reaches the fault outputs within 8 cycles of the flit
that carries it. The requirement is 16. A fault that lies in a RAM row is reported when the row is
read.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Fault
     - Default action
   * - 1
     - ``FC_AW_ADDR_PAR``
     - AW parity in an address or attribute byte
     - burst not performed, SLVERR, logged
   * - 2
     - ``FC_AW_CTL_PAR``
     - AW parity in ID, LEN, SIZE or BURST
     - fatal, no response
   * - 3
     - ``FC_AR_ADDR_PAR``
     - AR parity in an address or attribute byte
     - burst not performed, SLVERR, logged
   * - 4
     - ``FC_AR_CTL_PAR``
     - AR parity in ID, LEN, SIZE or BURST
     - fatal, no response
   * - 5
     - ``FC_W_PAR``
     - W data, strobe or last parity
     - rest of the burst dropped, SLVERR, logged
   * - 6
     - ``FC_WBUF_PAR``
     - write buffer read parity
     - release instead of write-line, SLVERR, logged
   * - 7
     - ``FC_ROB_PAR``
     - reorder buffer read parity
     - RRESP SLVERR with the data as stored, logged
   * - 8
     - ``FC_DATI_PAR``
     - DAT in data parity
     - RRESP SLVERR for that piece, logged
   * - 9 to 11
     - ``FC_SNP_HDR_PAR``, ``FC_RSP_HDR_PAR``, ``FC_DATI_HDR_PAR``
     - inbound header parity
     - flit dropped, fatal, forced end
   * - 12, 13, 15
     - ``FC_REQ_EGR_PAR``, ``FC_DATO_HDR_PAR``, ``FC_SRSP_EGR_PAR``
     - outbound header parity
     - fatal, forced end
   * - 14
     - ``FC_DATO_DATA_PAR``
     - outbound data parity
     - logged
   * - 16, 17
     - ``FC_B_EGR_PAR``, ``FC_R_HDR_PAR``
     - B or R header parity at the pins
     - fatal
   * - 18
     - ``FC_R_DATA_PAR``
     - R data parity at the pins
     - logged
   * - 19 to 21
     - ``FC_TO_GRANT``, ``FC_TO_WACK``, ``FC_TO_RDATA``
     - transaction timeout
     - fatal
   * - 22
     - ``FC_WDOG``
     - ordering watchdog violation
     - fatal
   * - 23
     - ``FC_PROTO``
     - response to an idle tracker or unknown slot, credit overflow, flit without a credit
     - fatal
   * - 24
     - ``FC_LINK_LOST``
     - fabric acknowledge fell while the link was up
     - fatal, forced end
   * - 25
     - ``FC_WIN_MISS``
     - window miss
     - DECERR, logged
   * - 26, 27
     - ``FC_GRANT_ERR``, ``FC_WACK_ERR``
     - grant or write-ack with error status
     - SLVERR, logged
   * - 28
     - ``FC_WLAST``
     - ``WLAST`` disagrees with LEN
     - fatal, rest of the burst and later lines of the port dropped, SLVERR

W parity errors on the beats of a burst that is not performed are still reported (``FC_W_PAR``), and
the burst keeps its DECERR or SLVERR. The 16-cycle bound holds for every fault code, window misses
included. For ``FC_WLAST`` it counts from the cycle in which the beat is paired with its place in the
burst, because that pairing waits for the burst's AW and for room in the line assembly.

The R egress checks the data parity of every beat that leaves OKAY and reports a mismatch as
``FC_R_DATA_PAR``, with the port as index. The beat leaves as it is. A beat answered SLVERR because
its data was known bad upstream (``FC_DATI_PAR``, ``FC_ROB_PAR``) carries its data as received or
stored and is not reported again, and no other error beat is checked either. A beat whose header
parity is wrong reports ``FC_R_HDR_PAR`` alone, because its response cannot be trusted.

``FAULT_PROMOTE`` makes any logged class fatal. Each fault sets its sticky status bit. The first fault
after the status was last all clear is recorded with its code and index (tracker, slot or port). In a
cycle with several faults every status bit is set and the fault of the lowest-numbered source is
reported on ``fault_code_o``. The others set only their status bits. The sources are numbered in
this order: per port, its AW, W, AR, B egress, R egress and WLAST checks; then the write engine,
the read engine, the fabric port, the controller, the watchdog and a forced timeout.

Timeouts count in ticks of a free-running prescaler of ``TICK_DIV`` cycles. A grant, write-ack or
read data still missing after ``TIMEOUT`` ticks is a fatal timeout. The detection time therefore
varies by up to one tick. A ``TIMEOUT`` of zero turns the timeouts off. A new ``TICK_DIV`` takes
effect after the next tick, and 0 or 1 ticks every cycle. A grant's age counts from the issue of its
get-ownership inside the bridge and a read's age from the allocation of its tracker, so time spent
waiting for an acquire credit is included in both.

A DAT in beat whose ``txn`` is 48 or more, names an idle tracker, repeats a beat already received,
or arrives before its read-once was sent is a protocol fault, and the beat is dropped. A grant to a
tracker that has no get-ownership outstanding, and a write-ack for a slot with no write-line
awaiting it, are protocol faults too.

The ordering watchdog watches only the fabric and B boundaries. Per domain it checks that ordered
write-lines leave with consecutive sequence numbers, that write-acks return in write-line order and
never ahead of their write-line, and that no B response leaves while a write-line of its burst is
unacknowledged. The first ordered write-line of a domain after reset sets its starting point. After
a forced end the write-ack and B checks stop, because write-acks may have been lost, and the
write-line order check stays on.

When a newer burst's line merges into the tracker that holds an older burst's line, the write-line
carries only the newer burst's slot. The write engine therefore reports every such merge with both
slots, and the watchdog then checks that the older burst's B leaves only after the next write-line
sent for the newer slot is acknowledged. If a third burst's line later merges into the same tracker,
the check passes on to the third burst's slot. If the merged line ends unwritten, the newer slot's B
ends the check. The watchdog does not check that a B waits for a write-line that has not yet been
sent.

Error injection arms a one-shot single-bit flip through ``INJ_CTRL``. The flip acts on the next
transfer at the chosen point and changes the real traffic.

On the four-port variant each port has its own AW, W, AR, B and R points. When several ports
present a transfer at the armed point in the same cycle, the flip acts on the transfer of the
lowest-numbered port and the other ports' transfers pass unchanged. The flip is disarmed for every
port from the cycle after the fire, so exactly one transfer changes per arm.

Points 9 and 10 lie where a B or an R beat enters the port's two-entry output buffer, because a
transfer already shown on the pins must stay stable until its handshake. A B or R beat that waits in
the buffer for BREADY or RREADY when the flip is armed has passed the point, so the flip acts on the
next one that enters. With RREADY low, up to two beats of a read can be ahead of the flipped one.

.. list-table::
   :header-rows: 1

   * - Point
     - Where the bit flips
   * - 0 to 2 (AW, W, AR)
     - the ingress transfer or its parity, before the check
   * - 3 to 5 (SNP, RSP, DAT in)
     - the inbound flit or its parity, before the check
   * - 6 to 8 (REQ, DAT out, SRSP)
     - the outbound flit after parity generation, before the egress check
   * - 9 (B)
     - the outgoing AXI header after parity generation
   * - 10 (R)
     - the outgoing AXI header after parity generation, and the beat's data and data parity
   * - 11, 12 (write buffer, reorder buffer)
     - the next row read from the RAM
   * - 13
     - a forced grant timeout
   * - 14
     - a forced watchdog sequence error, on the next ordered write-line of a domain whose starting
       point is already set. The flip stays armed until one comes.

``INJ_CTRL.bit`` counts from bit 0 of the transfer as listed below, least significant field first.
A bit number past the end of the transfer flips nothing.

.. list-table::
   :header-rows: 1

   * - Point
     - Bits, from bit 0 upward
   * - AW, AR
     - address (40), the five control bytes (40, byte 0 lowest), address parity (5), control parity (5)
   * - W
     - data, strobes, last, data parity, strobe parity, last parity
   * - B
     - ID, response (2), header parity (2)
   * - R
     - ID, response (2), last, header parity (2), data (port width), data parity (one bit per byte)
   * - SNP, RSP, REQ, SRSP
     - flit (256), flit parity (32)
   * - DAT in, DAT out
     - data (256), data parity (32), header (16), header parity (2)
   * - write buffer
     - data (256), lane parity (32), mask (32)
   * - reorder buffer
     - data (256), data parity (32)

Reconfiguration
---------------

Windows, domain modes and QoS have a shadow copy that software writes freely. Writing 1 to
``CMD.apply`` starts a transfer for every port whose shadow was written since the last transfer. The
controller stops AW and AR acceptance on those ports only. W data of accepted bursts still flows. It
waits until every burst of those ports has been answered and no line or read piece of theirs is left
in the engines, copies shadow to active, and reopens them. Other ports keep running. A window change
with 48 writes in flight completes within 2,000 cycles. A shadow write made during a transfer but
before its copy is taken by that copy and leaves no mark. One made in the copy cycle or later marks
the port for the next transfer.

- The ports of a transfer close in the second cycle after the ``CMD.apply`` write's access phase. A
  request taken in the cycle before uses the old configuration. All of them are copied in the same
  cycle, at least 4 cycles later and once every one of them is idle, so a transfer applies whole or
  not at all.
- An apply while a transfer runs adds the newly written ports to it. An apply that takes effect in
  the copy cycle of a running transfer starts a new transfer for the ports still marked. An apply
  with no written port is DONE at once.
- A flush during a transfer aborts it, and the aborted ports stay marked as written.

The QoS weight and caps act in the port arbiter of the four-port variant. On the one-port variant
the QOS register is kept and transferred like the others, but the single port may use every tracker
and slot.

The port arbiter takes write lines and read pieces from the four ports by weighted round robin. A
port's weight is the number of entries it may send per turn, and a weight of 0 acts as 1. A port keeps
its turn only while it has an entry that its caps allow. The entries of one burst keep their order,
and entries of different ports interleave. The write engine's commit pick gives the ports turns by the same
weights, among the trackers that are ready to commit.

.. list-table::
   :header-rows: 1

   * - Cap
     - An entry counts from
     - until
   * - write trackers
     - the arbiter sends the write line
     - the engine resolves it without a tracker, or its tracker ends
   * - write burst slots
     - the burst's first line is sent
     - the B handshake (the slot number is freed when the B enters the port's output buffer)
   * - read trackers
     - the arbiter sends the read piece
     - the piece's last R beat leaves
   * - read burst slots
     - the burst's first piece is sent
     - the RLAST handshake

A cap of 0 stops that kind of traffic on the port until a flush. From the start of a flush until
resume a cap of 0 acts as 1, so the bursts it held reach the engines and are answered SLVERR. The
reset caps are each pool divided by the number of ports, so a port whose master holds BREADY or
RREADY low cannot stop the others. Caps that sum to more than a pool are accepted, but then no
longer protect the other ports.

An apply requested during a flush or in the safe state is rejected (``APPLY_REJECTED``) and changes
nothing. A flush that starts during a transfer aborts it (``APPLY_ABORTED``) and no port's active
configuration changes.

Flush and safe state
--------------------

A fatal fault or ``CMD.flush`` starts a flush:

1. From the second cycle after the ``CMD.flush`` write's access phase, or after the
   ``fault_event_o`` pulse of a fatal fault, every port stops accepting AW and AR. A request taken
   before then counts as accepted before the flush. W data of accepted bursts is still taken, and
   its lines end SLVERR without taking a tracker. Lines already in the commit pipeline are still
   written. A read
   piece that has not taken a read tracker ends SLVERR without a read-once, because the front end
   can still be splitting a burst accepted earlier, and on the four-port variant a cap can hold a
   piece back, until after the flush is complete. Such a burst can return OKAY beats and then
   SLVERR beats, but never OKAY beats after them. Once a piece of a burst has ended SLVERR in this
   way, every later piece of that burst also ends SLVERR without a read-once, even if it takes its
   tracker after resume, because a burst whose data was partly replaced cannot be trusted. A
   burst accepted before the flush whose first piece takes its tracker after resume is read
   normally. W data of a burst accepted before the flush that arrives after resume is written
   normally, unless its domain is failed.
2. Trackers that have not committed end without writing. Owned lines are released, outstanding
   get-ownerships are released once granted, and lines not yet requested are dropped. A
   get-ownership already queued for its acquire credit counts as requested. It is still sent once
   the credit comes back, also after the forced end, and is then handled as outstanding. Committed
   lines wait for their write-ack and read trackers wait for their data. Releases and write-lines
   waiting for credits are never ended by force.
3. Snoops are answered throughout.
4. After ``FLUSH_LIMIT`` cycles (reset 1,024) a write-ack or read data still outstanding is ended by
   force and its late arrival is dropped. A burst whose write-lines or data beats have not all left
   the bridge by then gets its B only once they have. A tracker whose get-ownership is still
   outstanding is parked with its line address, and a late grant to it is answered with a release
   unless the grant carries error status. Reaching the limit is a forced end, so the link restart
   after the flush clears the parked lines at the home and frees the parked trackers.
5. Every affected burst is answered SLVERR unless all its lines were written and acknowledged.

The flush limit is counted from the cycle the bridge enters the flush, and a limit of zero forces the
end at once. The flush is complete when no write tracker but a parked one is busy, no read tracker
waits for data, no ownership is held and nothing is outstanding on the fabric. Read data and pieces
that wait for RREADY do not hold it open. The bridge is then in the safe state.
Ports accept requests again and answer each with SLVERR (every R beat, and one B per write burst after
its W data) without fabric traffic, and snoops are still answered. Remaining W beats of earlier bursts
are consumed and those bursts are answered at the pace the master sets.

After the flush starts, every write tracker that is busy ends once through the commit pipeline,
which takes one tracker every second cycle: a line not yet requested ends there without a message, an
owned line with its release, and a tracker whose get-ownership is outstanding once its grant comes,
also a parked one after the forced end. Cycles are counted from the ``CMD.flush`` write's access
phase or from the fatal fault's ``fault_event_o`` pulse. The flush completes within the latest of:

- ``FLUSH_LIMIT`` + 9 cycles (1,033 cycles at the reset limit);
- 2 *N* + 12 cycles, *N* being the write trackers that end through the commit pipeline after the
  flush starts, where one whose release with a retry counted is in the pipeline as the flush starts
  counts twice (*N* is at most 50, so this is at most 112 cycles). Up to four of these cycles are
  for a merge of W data into a tracker that is under way as the flush starts;
- 2 *M* + 10 cycles after a grant that a write tracker takes during the flush, *M* being the write
  trackers that end through the commit pipeline from that grant on;
- 4 cycles after the last REQ or DAT out flit that the bridge sends after the forced end.

After the forced end the bridge sends only the messages already due: get-ownerships queued for their
credit, releases and write-lines waiting for credits, the release that answers a grant taken just
before the forced end, which leaves some 10 cycles after it, and the release that answers a late
grant to a parked tracker. These messages leave as the fabric returns their credits, so they hold
the flush open for as long as the fabric keeps those credits, and a late grant holds it open until
its tracker has ended. Where those messages have all left within 3,996 cycles and every grant taken
during the flush has come within 3,894 cycles, the flush completes within 4,000 cycles for a
``FLUSH_LIMIT`` of at most 3,991.

Software clears the faults and writes ``CMD.resume`` to leave the safe state. Resume is refused while
a fatal fault status bit is set, and after a forced end of any kind. A forced end is a forced flush
end, a dropped inbound header, a faulty outbound header or a lost link, each of which may have lost a
message that the home waits for. After a flush that saw a forced end the bridge drops its link request
and brings the link up again, so the home clears the bridge's ownership and outstanding snoops under
H8. It waits for the link to go down, holds the request low for 8 cycles and raises it again. Only a
reset then leaves the safe state.

If the fabric's acknowledge falls while trackers are busy, every tracker ends at once without sending
releases or write-lines, because the home clears the bridge's ownership under H8 and no credit would
come back. Lines and read pieces that reach the engines after the fall end in the same way, without
a get-ownership or read-once. Their bursts and read pieces are answered SLVERR, the ordered domains
of those lines are marked failed, and write-acks still outstanding are ended with SLVERR. This is a fatal link fault with a forced
end.

Reset of one side
~~~~~~~~~~~~~~~~~

A reset of the bridge alone drops ``fab_link_req_o``, so the home applies H8. Nothing the bridge owned
had been acknowledged, so no acknowledged write is lost. AXI masters must be reset with the bridge,
because bursts accepted before the reset are never answered. A reset of the fabric alone drops
``fab_link_ack_i``, which the bridge handles as a lost link.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - two writes of one ordered domain to any addresses
     - visible at the home in AW order
   * - two writes of different domains, or in relaxed mode, to one line
     - order at the home is free; each write's bytes are applied whole
   * - two writes of one domain to one line, back to back
     - merged into one write-line while the first is not yet selected for commit, else written in
       order
   * - a write and a read to one address, in flight together
     - order free, as in AXI; a read issued after the write's B sees the write
   * - a DMA write and a CPU write to one line
     - serialized at the home (H1); the later one's bytes win
   * - a snoop and a commit of one line in the same cycle
     - as the snoop table, with the snoop decided on the state after that cycle's grant
   * - B responses of one ID
     - AW order
   * - R bursts of different IDs
     - interleaved at piece boundaries only
   * - ``CMD.apply`` and a flush in the same cycle
     - the flush wins and the apply is rejected
   * - several faults in one cycle
     - every status bit is set; the lowest-numbered source is reported first

.. include:: registers.rst

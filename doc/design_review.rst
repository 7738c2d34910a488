Caulker-IOB design review
=========================

The parts of the bridge that decide correctness are the write path (burst slots, ordering chains,
ownership, commit in domain order), the snoop rules with their retry bound, the fault and flush
handling around them, and the credit and flow budgets. Each was worked through the architecture as
concrete cases before design work started: operations meeting on one line or one resource, full
queues, faults and resets in mid-operation, and the budgets recomputed. Every fault below was shown
with a failing case and the architecture was changed. A second pass over the changed architecture
found six more cases, a top-level test found a seventh, and the two protocol models added their
own.

The test column names the test or run that exercises the case. A test's result is in the test
summary, and a failing one is in the known-issues list. "Planned" marks a test that the
verification plan names but that is not yet in the suite.

Architecture review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - R1. A burst of two lines: the first line is written and acknowledged while the second still
       waits for its W beats or a free tracker. The slot count drops to zero after WLAST, B OKAY
       leaves, and a flag written next can become visible ahead of the second line.
     - high
     - A burst slot counts a line as soon as it opens in the line buffer, and the front end marks
       the burst's last line (or a drop token). B waits until every line is resolved and every
       written line is acknowledged.
     - ``test_x1_stress`` backpressure_on_every_channel, with the B visibility check on every B
   * - R2. In a per-ID domain a 64-line buffer write is followed by a flag write. A W parity error
       drops the buffer's later lines, and the flag, linked behind the last good line, commits over
       stale data. A buffer read parity error or a grant with error status does the same.
     - high
     - A line of an ordered domain that ends unwritten fails its domain, decided in the commit
       stage. Later lines of that domain end with a release and SLVERR.
     - ``test_x1_errors`` w_parity_after_committed_lines, ``test_x1_fabric`` home_error_status
   * - R3. A reset falls between the two data beats of a write-line and the home pairs the next
       write-line with the leftover beat. A release that arrives after the link went down clears a
       CPU's ownership. An old grant reaches a reused tracker, and credit counters overflow after a
       link drop.
     - high
     - A four-phase link handshake, in-flight messages dropped and credits zeroed on both sides at
       link-down, rule H8 at the home, stale release-class messages discarded (H4), and link
       bring-up repeated after the fabric's link returns.
     - ``test_x1_reset`` reset_in_mid_traffic, ``test_x1_fabric`` fabric_link_drop, message model
       (one link-down and bring-up)
   * - R4. A flush ends a tracker whose get-ownership is still outstanding. The late grant is
       dropped, the home keeps the bridge as owner, and every later access to the line waits on a
       PENDING that never resolves. A SNP flit dropped for header parity stays unanswered after a
       clean flush.
     - high
     - A force-ended get-ownership parks its tracker with the line address and a late grant is
       answered with a release. Releases waiting for credits are never force-ended. A dropped
       inbound or faulty outbound header counts as a forced end, and resume is then refused.
     - ``test_x1_fabric_faults`` flush_parks_outstanding_get_ownership,
       rsp_header_parity_forces_an_end, snp_header_parity_forces_an_end
   * - R5. A flipped byte-mask bit in the write buffer passes the data parity check, gets fresh
       header parity at REQ egress, and merges a wrong byte at the home with B OKAY. The line address
       has the same gap.
     - high
     - Strobe parity is taken at the W pins, each byte lane keeps one parity bit over its data byte
       and mask bit, and DAT out parity is derived from it. Address parity is carried from the AW
       and AR pins to REQ and adjusted by translation.
     - ``test_x1_inject`` injected_flip_is_reported flips a data bit of a write buffer row and of
       the AW address. A flipped mask bit is not yet covered
   * - R6. A window change on a port with eight accepted 4 KiB bursts waits for 2,048 W beats, over
       the 2,000-cycle limit. A flush that waits for every accepted burst to be answered depends on
       the masters' pace.
     - high
     - A port takes a new AW only while fewer than 64 of its lines wait for W data. The flush ends
       on the fabric side, and the AXI side finishes afterwards at the masters' pace. The worst case
       under heavy snooping is stated in the interface specification.
     - ``test_x1_stress`` flow_limits_stop_aw_and_ar, ``test_x1_config``
       window_change_with_writes_in_flight
   * - R7. With 16 credits DAT out holds 0.9 flits per cycle only for a credit loop of 18 cycles or
       less. A home that frees data at merge time has a loop near 60 cycles and reaches about a
       quarter of the write target. A 128-bit port cannot pass 50% on one ID.
     - high
     - Pools count up to 64 credits, the home model grants 64 on DAT out and 32 per REQ class, and
       the throughput test runs with a 60-cycle loop. The four-port figure is taken over two or more
       ports and the single-port ceiling is stated.
     - ``test_x1_perf`` full_line_write_throughput
   * - R8. Trackers are freed at commit and nothing limits committed but unacknowledged lines. With
       slow write-acks one domain passes 128 lines in flight and the watchdog's 8-bit sequence
       comparisons alias.
     - medium
     - At most 127 write-lines wait for their write-ack, and commit stalls at that count.
     - an assertion in the write engine. No test reaches the limit yet
   * - R9. On the four-port variant one master that holds BREADY low and keeps sending AW takes all
       96 write burst slots and stops the other ports. RREADY low does the same to read slots and
       reorder-buffer rows.
     - medium
     - Per-port caps on write and read burst slots in the QoS registers. A read line counts against
       its port until its last R beat leaves, and the reset caps add up to no more than each pool.
     - ``test_x4_qos``
   * - R10. An AR with a flipped bit in its ID byte is answered SLVERR on the wrong ID, so another
       burst takes the beats and the real ID never gets an answer. A flipped LEN gives a wrong
       RLAST.
     - medium
     - A parity error in a byte that holds ID, LEN, SIZE or BURST is fatal and that burst gets no
       response. Errors in the other header bytes give SLVERR.
     - ``test_x1_errors`` ar_control_parity_is_fatal, aw_control_parity_is_fatal
   * - R11. One ID writes 32-byte pieces to consecutive addresses, or unaligned bursts that share a
       line at each boundary. The second tracker of each line waits for the first to commit and then
       a full round trip, and the chain behind it waits too, so the rate falls to 3% to 12% of the
       target.
     - medium
     - A new line that matches the tail tracker of its own ordered domain, not yet selected for
       commit, is merged into it. The intake keeps a register copy of the line it wrote last, so
       a merge into that line writes only the rows that get new bytes, one per cycle, without a
       buffer read. A merge into any other tail writes the rows it replaces whole in the same way,
       and reads the buffer, merges and writes back when a row keeps old bytes. The write-ack
       completes every burst that merged into the line.
     - ``test_x1_write`` partial_narrow_unaligned_writes, ``test_x1_sweep`` merge_stream_rate
       (the rate is reported, not checked)
   * - R12. A snoop hits an owned head tracker and its answer waits until the write-line has left,
       behind other commits and a credit return. The in-order snoop pipeline stalls every later
       snoop meanwhile.
     - medium
     - PENDING is sent at once and the tracker commits with top priority. The final attempt of the
       retry bound reserves no credits, because a head tracker is never given up.
     - ``test_x1_fabric`` snoop_response_time_and_retry_bound, cycle model run
   * - R13. The home applies write-lines A and B in that order but acknowledges B first, because
       A's merge is slower. The watchdog raises a fatal ordering fault under normal traffic.
     - medium
     - Home rule H9 returns write-acks in the order the write-lines were applied. H7 and H9 assume
       a single ordering point, which the interface specification states as a condition of use.
     - home model unit test test_write_line_applies_masked_bytes_and_acks_in_order

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - S1. A burst dropped at the front end for an AW address parity error or a window miss never
       reaches the ordering tracker, so a flag written behind it in the same domain still commits.
     - high
     - The front end hands on a WL_DROP entry for the dropped burst, and that entry fails the
       ordered domain like any line that ends unwritten.
     - ``test_x1_review`` aw_parity_drop_fails_the_domain
   * - S2. A failed domain opened again at the failed burst's B handshake, while writes issued
       before the master saw the error were still arriving, so one of them could commit after the
       lost data.
     - high
     - A failed domain stays failed until software clears its bit in DOM_FAILED.
     - ``test_x1_review`` failed_domain_stays_failed_after_b, ``test_x1_errors``
       w_parity_after_committed_lines
   * - S3. After a grant or snoop header was dropped for corruption, the flush reached the safe
       state while the home still recorded the bridge as owner, so the line stayed blocked.
     - high
     - After a flush that saw such a forced end, the bridge drops its link request and brings the
       link up again, so H8 clears its ownership and outstanding snoops at the home.
     - ``test_x1_fabric_faults`` forced_end_cycles_the_link
   * - S4. The B of an older burst merged into a newer one waited for the whole newer burst. A
       master that holds the newer burst's W until it sees the older B deadlocks.
     - high
     - The older slot completes as soon as the merged line is resolved, with that line's status.
     - ``test_x1_review`` merged_burst_b_before_next_burst_w
   * - S5. A window change could take more than 2,000 cycles when a port's accepted bursts carry
       one-byte beats, or when reads are in flight, because the 64-line limit does not bound beats.
     - medium
     - A port accepts AW only while its owed W beats stay at or below 512, and AR only while its
       owed R beats stay at or below 512.
     - ``test_x1_stress`` flow_limits_stop_aw_and_ar, ``test_x1_review`` drain_with_one_byte_beats
   * - S6. A flush after the fabric link was lost waited for credits that can never return.
     - high
     - Every tracker ends at once on link loss, sending nothing, and H8 at the home clears what it
       owned.
     - ``test_x1_fabric`` fabric_link_drop, ``test_x1_fabric_faults`` link_down_long_flush,
       message model run
   * - S7. A four-line write on one ID in per-ID mode has lines 0 and 1 at the home when line 2
       comes back with a write-ack error, or its DAT out data arrives with a parity error and the
       home refuses it under H10. Line 3 and a one-byte flag written right behind have already left
       the bridge and are applied, so the flag gets B OKAY and becomes visible over the lost line.
     - high
     - Home rule H11. After it refuses an ordered write-line the home refuses every later
       write-line of that domain, with error status and in order, until the bridge's link goes
       down. Each of those lines ends unwritten with SLVERR, other domains go on, and software
       recovers with a flush and a link restart. The bridge is unchanged, because holding each
       write-line until the previous write-ack returns would cost the throughput target.
     - ``test_x1_corner`` write_ack_error_in_mid_burst_then_flag,
       dat_out_data_parity_in_mid_burst_then_flag, home model unit tests
       test_refused_write_line_refuses_the_rest_of_its_domain_until_link_down and
       test_poisoned_and_stale_write_lines_start_a_refusal

Checks added after the first top-level runs
-------------------------------------------

These cases were found after the RTL ran at the top level. Each row's test failed, or could not
detect the case, before the fix.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - C1. A master drives WLAST on beat 3 of an 8-beat burst, or on no beat at all. The front end
       counts beats by LEN alone, so the burst is answered OKAY, no fault is reported, and after a
       master that really ends its bursts early the W beats of later bursts are written under the
       wrong AW.
     - high
     - WLAST is compared with the place counted from LEN. A disagreement is the fatal fault
       ``FC_WLAST``, the burst is dropped from that line on, and every later line of the port is
       dropped until reset.
     - ``test_x1_checks`` and ``test_x4_checks`` early_wlast_in_traffic, missing_wlast_in_traffic,
       ``unit_fe``
   * - C2. A newer burst's line merges into the tracker of an older burst's line, and the older
       burst's B leaves before that line's write-ack. The write-line carries only the newer slot, so
       the watchdog saw no write-line of the older slot and stayed silent.
     - medium
     - The write engine reports each merge with both slots and the tracker. The watchdog checks the
       older B against the acks of the newer slot up to the next write-line sent for it.
     - ``unit_safety`` (merged slots), ``test_x1_checks`` and ``test_x4_checks``
       heavy_same_line_merging
   * - C3. On Verilator from a random start, ``rst_ni`` can be low from time 0, so no flop sees a
       falling reset edge before the first clock edge. If the synchronizer starts low, a port's ready
       keeps its random value there and the check that no port accepts in reset fails. If it starts
       high, the internal reset looks released and the assertions of every unit check random state.
     - low
     - The synchronizer's output and every ready, valid and credit output are also gated by
       ``rst_ni``, so the internal reset asserts at once and the outputs are low whatever the flops
       hold. The four-port environment no longer presets the synchronizer.
     - ``test_x4_*`` on Verilator from a random start, seeds 1 to 4
   * - C4. A data bit or data parity bit of an R beat flips between the reorder buffer and the pins.
       The beat leaves OKAY with bad parity and no fault is reported, because only the R header was
       checked at egress. Code 18 was defined but nothing raised it, and injection point 10 reached
       only the header bits.
     - medium
     - The R egress checks the lane parity of every OKAY beat in its first cycle on the pins and
       logs ``FC_R_DATA_PAR``. SLVERR beats that carry known-bad data are not reported again.
       Point 10 now also flips the data and data parity bits, numbered after the header parity.
     - ``test_x1_rpar``, ``test_x1_points`` (point 10, every bit), ``unit_fe``
   * - C5. Four ports each with reads queued, and a flip armed at point 10 while R data flows. R
       beats of two ports changed in one cycle. Every port took the flip from the same armed state,
       and a port's fire was registered before the safety unit disarmed, so a port handing off in
       the same cycle or the next one flipped too. Points 0 to 2 and 9 behaved the same.
     - medium
     - Ports that present a transfer at the armed point in the same cycle yield to the
       lowest-numbered one. The armed state seen by the ports drops in the cycle after any port
       fires. Both terms come from registered state.
     - ``test_x4_rpar`` one_flip_with_reads_on_every_port, ``test_x4_inject``
   * - C6. Several ports each hold a B or an R beat on the pins with BREADY or RREADY low, a flip
       is armed at point 9 or 10, and ready rises on every port in one cycle. At point 9 no B
       changed and the flip stayed armed. At point 10 beat 2 of the lowest port's read changed.
       The specification did not say where the two points lie relative to the port's output
       buffer.
     - low
     - The specification places points 9 and 10 at the entry of the port's two-entry output
       buffer, because AXI requires a transfer shown on the pins to stay stable until its
       handshake. The flip acts on the first B or R beat that enters after the arm. The test now
       ties the ports at that entry.
     - ``test_x4_inject`` one_flip_when_ports_tie, points 9 and 10

Protocol models
---------------

Two Murphi models check the ownership, data, ordering and progress rules of the write engine
against the home rules H1 to H11 of the interface specification. The home in both is a full-map
write-invalidate directory of the kind described in the "CC-NUMA multiprocessor" reference
(section "Coherent Shared Memory"), reduced to one CPU cache and the bridge. ``make model`` builds
and runs both under rumur. A run passes only if the verifier reports no error within five minutes,
so a time-out, a crash or an exhausted memory fails.

The message model has the bridge, the home and one CPU cache on two lines, with two trackers of one
ordered domain. It carries get-ownership, grant, write-line with a data version per line,
write-ack, release, snoop-invalidate, snoop-response (RETURNED or PENDING), and the CPU's own
get-ownership, read, write and eviction. REQ keeps order within each class, snoops may overtake
grants, and release-class messages and snoop-responses are always taken. Any message that arrives
in a state that does not expect it stops the run. One link-down and bring-up event is included.
The home may take one write-line as arriving with a data parity error (H10). It then refuses every
later write-line of the domain until the link goes down (H11). A refused write-line is not merged,
ends the bridge's ownership and is acknowledged with error status. The bridge ends that line
unwritten with a SLVERR B and does not fail the domain. Each write carries the B it was answered
with.

The cycle model has the tracker table, the snoop pipeline (register, compare, reduce, decide,
respond), the commit pipeline (select, two buffer reads, send) and the release-class out queue at
two trackers and two lines, with four writes of one domain. Each step is one clock cycle in which
every event of the cycle is merged into the next state, and the snoop decision sees the state after
that cycle's grant. The home and the CPU act between cycles, so every fabric latency from zero
cycles up is covered. Commit select and a release reserve room in the out queue, and a flit takes
its release-class credit when it leaves the queue. A get-ownership waits in a cycle when a
release-class flit leaves, because release-class flits go first on REQ. The home refuses write-lines
under H10 and H11 as in the message model. Write-acks are not modelled, so there a refusal changes
only which writes become visible.

Both models check:

- at most one owner per line, and the bridge holding a line only while the home records it as the
  bridge's,
- data (the current copy is the newest version, no write lost),
- write-lines visible at the home in domain order, also when the home refuses one,
- at most ``RETRY_MAX + 1`` grants per write,
- that the all-idle state, with every write visible or refused, can always be reached (rumur's
  liveness property), with the deadlock check on.

The message model also checks that every write gets exactly one B once it has ended, that a B is
OKAY only for a write that is visible, and that a later write of the domain gets B OKAY only if the
earlier one did (rule R2). A write allocated after the link came back up starts a new order, because
a lost link is a fatal fault that only a reset leaves.

The cycle model also checks that a snoop is answered within 6 cycles of entering the engine, that
the home, once it waits after a PENDING answer, always has a release-class message for that line
coming, and that no release-class credit is lost or made up. Every model carries cover statements
for the states it must reach (a RETURNED answer, a release after a grant with snoop-seen, a spent
retry budget, a same-line wait, two lines in the commit pipeline, a refusal under H11, a write-line
waiting in the out queue for its credit), and an unreached cover fails the run.

.. list-table::
   :header-rows: 1

   * - Model
     - Size
     - States
     - Rules fired
     - Time
     - Result
   * - message
     - 2 lines, 2 trackers, ``RETRY_MAX`` 2, 2 merges, 2 CPU writes per line, 1 link drop, 1 data
       parity error
     - 1,970,091
     - 9,485,163
     - 50 s
     - no error, every cover reached
   * - cycle
     - 2 lines, 2 trackers, 4 writes, ``RETRY_MAX`` 2, 2 acquire credits, 1 release credit, out queue
       of 2, 1 data parity error
     - 1,859,661
     - 7,522,287
     - 229 s
     - no error, every cover reached

The times are from one ``make model RUMUR="rumur --threads 2"`` run, with two verifier threads on
an 8-thread host that other jobs kept loaded, and vary with that load. Before H10, H11 and the out
queue were added, the two models explored 1,278,837 and 687,040 states, in 25 s and 103 s on the
same host.

The models leave out the following, to stay inside the time limit or because another check covers
it:

- the read engine and read-once, error status on grants, parity faults inside the bridge and the
  failed domains they cause, flush and parked trackers (both models),
- write-lines failed at the home for other reasons, stale write-lines and relaxed lines, since one
  refused ordered write-line stands for every kind that starts a refusal, and the models have one
  domain (both models),
- the CPU's request and response channels, whose transfers are taken in the same step as the home
  action that serves them (both models),
- write-acks and the burst table, the DAT out queue and its credits, SRSP credits (always free), the
  write buffer port that merges and commit reads share, the limit of 8 release-class flits ahead of
  a waiting get-ownership, link-down and CPU data versions (cycle model),
- the fabric port's own registers, so the snoop figure of the cycle model counts the engine's stages
  only. The 6-cycle limit at the pins is checked by ``test_x1_fabric``
  snoop_response_time_and_retry_bound.

Removing snoop-seen from the message model leaves every property true. The bridge still answers
PENDING, and the tracker commits or releases once it reaches the head, so snoop-seen bounds how long
the home holds a CPU request rather than preventing a fault. Its test has to measure that time.

With H11 removed from the home, both models break domain order. The home refuses the first of two
committed write-lines for bad data and applies the second, which is case S7. The message model
reaches this in 14 steps and the cycle model in 15. H11 is therefore the rule that keeps the order
when the home refuses a line, and no change to the bridge is needed while the home keeps it.

Model findings
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - M1. An older write of line A is committed and its write-line is still in flight when a newer
       tracker of A sends get-ownership. A CPU snoop on A sets snoop-seen on the newer tracker, and a
       second snoop arrives while its grant is in flight. The snoop table does not say what a
       snoop on a tracker with snoop-seen already set does.
     - low
     - Decision: the bridge answers PENDING and snoop-seen stays set. A snoop caused by the older
       write can cost the newer tracker one retry, which still counts within the bound.
     - message model run. Top level not yet covered
   * - M2. The owned head tracker is being merged into when a snoop arrives, so the snoop table
       gives RETURNED. The head gives the line up, and with further merges and snoops it needs more
       than ``RETRY_MAX + 1`` grants. The message model reaches this in 17 steps at ``RETRY_MAX``
       1.
     - high
     - An owned head answers PENDING even while being merged into, and commits at top priority once
       the merge finishes. RETURNED for a line being merged into applies to trackers that are not
       head. In addition, a tracker on its final attempt or one that has answered PENDING takes no
       merge. The cycle model shows that either rule alone keeps the bound, and the design uses
       both.
     - message and cycle model runs. Top level not yet covered
   * - M3. A tracker that is not head gets its grant after snoop-seen, sends a release and at once
       a new get-ownership for the same line. The get-ownership travels in the acquire class and can
       reach the home first.
     - medium
     - None in the bridge. It relies on H5 (a get-ownership from the recorded owner waits for that
       owner's release-class message). With H5 removed the message model breaks ownership, so the
       interface specification must state that the bridge depends on it.
     - message model run, home model unit test
       test_get_ownership_from_owner_waits_for_its_release
   * - P1. A new write of line A arrives in the cycle that A's tail tracker is selected for commit.
       The tracker was not selected at the start of the cycle, so the merge starts, writes the rows
       back after the first buffer read, and the write-line leaves without the new bytes while its
       burst gets B OKAY.
     - high
     - Decision: the merge wins unless commit could select the tail in that cycle. A tracker that
       a new line merges into is held out of commit selection in that cycle. A tracker already in
       the commit pipeline, merging, urgent or on its final attempt takes no merge, and the new line
       takes its own tracker and waits. A tail ready for commit takes no merge either, and the new
       line waits in the intake until the tail is selected, so one-cycle merges cannot starve it.
     - cycle model run. Top level not yet covered
   * - P2. Writes to line A merge into one tracker, a third write of A arrives while it commits and
       waits behind it, and a snoop on A is compared in that cycle. Both trackers carry A, so the
       reduce stage sees two hits.
     - medium
     - Decision: the compare counts only a tracker that requests or holds ownership (get-ownership
       to send or outstanding, owned, release to send). There is at most one per line, and a
       waiting or committing tracker counts as no tracker, which answers PENDING.
     - cycle model run. Top level not yet covered
   * - P3. A grant and a snoop decision for one tracker fall in the same cycle. Decided on the
       registered state, the snoop sets snoop-seen on a tracker that the grant has just made owner,
       and the home waits for a release that a tracker behind an older write sends only at the head.
     - medium
     - None needed. The architecture already decides the snoop on the state after that cycle's
       grant, and the cycle model confirms that this closes the case.
     - cycle model run. Top level not yet covered
   * - P4. The decide stage acts on the tracker index found two cycles earlier without comparing
       the line again. A tracker freed and reused in between would be given up or marked for a
       snoop on another line.
     - low
     - None needed at the planned lengths. A tracker is freed at least three cycles after it is
       selected, so the index cannot change before decide. The RTL should assert this or clear a
       freed tracker's bit in the snoop registers.
     - cycle model run (checked on every decide)
   * - P5. The cycle model had to fix three rules the architecture leaves open. A write-line in the
       send stage and a release or get-ownership want the REQ slot in the same cycle. A release can
       take the release-class credit between commit select and send. A stream of same-line merges
       can hold off an urgent commit.
     - low
     - Decision: the send stage always wins the REQ slot, and a tracker that has answered PENDING
       takes no merge. The release credit was at first taken at commit select. T1 replaced that,
       and the model now reserves room in the out queue at commit select and takes the credit as
       the flit leaves.
     - cycle model run
   * - P6. Four writes of one line: the first commits, the second takes a tracker that waits
       behind it and the third merges into that tracker. The fourth arrives during the merge, takes
       the first tracker once it is freed, and waits too. If a same-line wait counts every other
       tracker of the line, the two waiting trackers wait for each other and nothing commits.
     - medium
     - None needed. The architecture already makes every wait point to an older tracker, and the
       cycle model's liveness check fails as soon as a wait also counts a younger one.
     - cycle model run. Top level not yet covered
   * - M4. A CPU read of line A is answered PENDING, and the home waits for the bridge's
       release-class message. The bridge's write-line of A arrives with a data parity error and is
       refused under H10. H10 does not say that the refused write-line ends the bridge's ownership.
       If the home keeps the bridge as owner, it waits for a release that the bridge, whose tracker
       has ended, never sends. The message model's liveness check fails in this way.
     - medium
     - H10 now states that a refused write-line ends the bridge's ownership, as H11 does for its
       refusals. The models and the testbench's home already behaved that way.
     - message model run, home model unit test
       test_poisoned_and_stale_write_lines_start_a_refusal (no line owned after the refusal). Top
       level not covered with a waiting snoop
   * - P7. With two lines, at most one release-class flit per line is under way, because a new
       grant of the line waits for that flit under H5. With 2 release-class credits no flit ever
       waits for a credit, so taking the credit as the flit leaves is never exercised.
     - low
     - The cycle model runs with 1 release-class credit and an out queue of 2 entries.
     - cycle model run (a write-line waiting in the out queue for its credit is a cover)

Four-port tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - F1. One of a port's caps is 0 and bursts of that kind wait in front of the engines when a
       flush starts. The flush completes, but the bursts stay behind the cap and are never
       answered, so the flush neither ends nor errors them.
     - high
     - From the start of a flush until resume a cap of 0 acts as 1 in the port arbiter. A read
       piece that it lets through can reach the read engine after the engine has reported the flush
       done, and the engine ends it SLVERR without a read-once (O1).
     - ``test_x4_corner`` zero_cap_then_flush (each of the four caps), unit test ``port_arb``
       (zero-cap phases)
   * - F2. Verilator stopped at the burst table's B stability check of port 3 while BREADY was
       low, although the B at the pins and inside the table stayed the same. Verilator 5.052 takes
       the past value of a signal declared inside a generate loop from the loop's first pass, so
       ports 1 to 3 were compared with port 0.
     - low
     - The checked payload is declared outside the loop. The check itself is unchanged, and no
       other past-value check in the RTL reads a signal declared inside a generate loop.
     - ``test_x4_stall`` bready_held_with_three_ids and ``test_x4_safety`` on Verilator

One-port tests
--------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - O1. A 16-line AR is taken in the last cycle before ``CMD.flush`` stops acceptance, with the
       engines idle. Its first piece reaches the read engine about seven cycles later, after the
       engine has reported its part of the flush done, and all 16 read-onces leave in the safe
       state. The one-port variant has no port arbiter to mark the pieces.
     - high
     - The read engine ends every piece that it takes from the start of a flush SLVERR without a
       read-once, on both variants. This also covers pieces still being split from a burst taken
       before the flush and pieces waiting for a tracker.
     - ``test_x1_rdflush`` burst_taken_as_the_flush_starts, unit test ``rd`` (flush pieces phase)
   * - O2. Every read tracker holds returned data while the master keeps RREADY low, and pieces of
       taken bursts wait for a tracker when a flush starts. The read engine counted a waiting piece
       as outstanding, so the flush never completed, not even after the flush limit.
     - high
     - A piece that waits for a tracker no longer holds the flush open, because it will end SLVERR
       without fabric traffic. Only read trackers that wait for data do.
     - ``test_x1_rdflush`` flush_with_rready_held_low, unit test ``rd`` (flush pieces phase)
   * - O3. A 64-line read burst while the master holds RREADY low through the flush, the safe state
       and resume. Pieces taken in the flush end SLVERR until every tracker is busy, and the rest
       of the burst takes trackers after resume and returns OKAY after those SLVERR beats. On the
       four-port variant the port arbiter also marked the pieces it sent in the flush, so a first
       piece sent just before resume would end SLVERR and the rest of its burst OKAY (found by
       reading the RTL).
     - high
     - The read engine keeps one mark per port for the burst being taken. Once a piece of a burst
       ends SLVERR in a flush, every later piece of it ends SLVERR, also after resume. The port
       arbiter no longer marks pieces, so a burst that reaches the engine after resume is read.
     - ``test_x1_rdresume``, ``test_x4_rdresume``, unit test ``rd`` (marked burst phase)

Throughput review
-----------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - T1. Full-line writes on one ID with a 60-cycle credit loop. The commit pick took the
       release-class and DAT out credits, so a credit pulse reached the pins again as a flit only 9
       cycles later (pin register, counter, a registered flag, four commit stages, the queue and the
       pin register). 32 release credits then carried 0.45 lines per cycle, exactly the target, and
       the one-port test passed at 0.915 only with the start-up fill in its window.
     - medium
     - The commit pick reserves room in the outbound queues and takes no credit. The fabric port
       checks each flit's credit as it leaves, so the bridge's share of every outbound loop is 3
       cycles. This replaces the P5 decision that the release credit is taken at commit select, and
       the cycle model now follows it.
     - ``test_x1_perf``, ``test_x4_perf``, both with the rate taken after the first 200 lines
   * - T2. Four ports with equal weights and one ID each, every port capped at 12 trackers. The commit
       pick rotated over tracker numbers, so a port whose heads were passed over held its trackers
       longer and took fewer lines. The ports finished up to 245 cycles apart and the four-port
       rate was 0.879.
     - medium
     - Ports take commit turns by their QoS weights. The turn moves in the cycle after a pick, from
       registered state, and its tracker mask is ready for the next pick. When the turn's port has
       nothing ready any other ready tracker is picked. A first version moved the turn in the pick's
       own cycle and missed setup by 2 ns on the four-port build.
     - ``test_x4_perf``, which fails if the ports finish more than 3% of the run apart
   * - T3. A line of a failed domain ending in the commit stage in the same cycle as a dropped entry
       of that domain at the intake. The commit stage's tag was compared with the tag that the intake's
       comparison had just chosen, two comparisons in series, and the one-port netlist missed setup
       by 6.1 ps at nine failed-domain tag registers.
     - low
     - The three comparisons run side by side and the result selects the new tag.
     - ``make synth``, ``test_x1_review``, ``test_x1_errors``

Formal proofs
-------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - P-C1. An owned head is also its domain's tail. One-line entries to its line arrive one per
       cycle and are dropped because the domain failed after the head, or one waits for a free
       tracker while the head has answered a snoop PENDING. The intake held the tail out of commit
       selection in every such cycle, so the head never committed while the stream lasted, and
       with every tracker busy behind it nothing could commit.
     - high
     - An entry that will be dropped takes no merge candidate, and the intake holds the tail only
       while the tail can still take the merge.
     - ``make formal`` (``p_commit_bound``, 30 cycles), ``make unit-wr``

Home node review
----------------

The home node's plan was reviewed before its design work by a reviewer who had only the
requirements, the bridge's fabric protocol and the plan, and who worked concrete cases through it.
Each fault below was shown with a failing case and the plan was changed. The home node's tests
are named by module and test (``test_hn_*``), and its two Murphi models are run by ``make model``
(``hn_msg``, ``hn_pipe``).

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - HN1. The set is full and line V, owned by the bridge, is chosen as victim and snooped
       (PENDING). The bridge's write-line for V is applied, clears the owner and frees the way, a
       CPU's read-shared of line Z takes it, and the eviction then hands the same way to its own
       requester, writing line Y over Z. A later get-ownership of Z snoops nobody.
     - high
     - The victim's way stays valid and reserved until the eviction hands it over. A way that a
       request holds is freed only by that request, and a release-class message clears the owner
       but never frees the way.
     - ``test_hn_review`` hn1_release_during_eviction, ``make unit-hn_sf`` (hn1),
       ``make unit-hn_trk``, both models
   * - HN2. A CPU's read-shared is served and its data waits for DAT out credits. The bridge's
       get-ownership snoops the CPU first, the CPU holds nothing yet and answers, the home grants,
       and the old data then arrives and is cached, so the CPU reads a stale flag for ever. With
       read-unique there are two owners.
     - high
     - Agent rules A1 to A4 in the specification. The message model lets snoops overtake data and
       grants.
     - ``test_hn_review`` hn2_snoop_overtakes_data, ``make model`` (hn_msg)
   * - HN3. Two bridges stream writes and keep a filter lookup waiting every cycle while a CPU agent
       resets. Its walk, below traffic in priority, never gets a slot, and its link stays down.
     - medium
     - The walk takes idle slots and is forced at least once in 8 cycles on average, a late slot
       paid back by a shorter gap, so it ends within 8,240 cycles.
     - ``test_hn_sys_perf`` link_down_under_load, ``test_hn_review`` c3_walk_bound_under_stream,
       ``make unit-hn_sf`` (walk, walkbank)
   * - HN4. A CPU holding a lock writes back a line and unlocks while every write entry is busy. The
       unlock waits behind the write-line, the next waiter misses the 8-cycle hand-off, and the
       CPU's relock, which overtakes its unlock, is refused as a double lock.
     - medium
     - Unlocks go straight to the lock unit in order with the agent's lock messages, not behind its
       write-lines. A lock from the holder queues behind its own node.
     - ``test_hn_lock`` hn4_relock_with_write_entries_busy
   * - HN5. Ordered write-lines D then F of one domain are sent to memory on one write ID. Memory
       answers D with an error after F was issued, so F becomes visible and D never does.
     - medium
     - A memory write error is fatal to the home: memory writes stop, every write-line not yet
       written is answered with error status and every link is taken down. The specification
       states that writes issued after the failed one may be visible.
     - ``test_hn_sys_review`` memory_write_error_behind_ordered_writes

Home node protocol models
-------------------------

The message model (``hn_msg``) has the home with a one-set, one-way filter, two CPU agents and one
bridge-like agent on two lines and one lock, one link-down, snoops that overtake data and grants,
and release-class messages that meet evictions. The cycle model (``hn_pipe``) follows the snoop
filter's five stages cycle by cycle with the table's held ways and owner view, the eviction
tracker's hand-over and the walk with its budget. Each model's header lists what it leaves out. The
last runs explored 2,077,993 and 6,203,764 states with no error, in 138 s and 190 s on two threads.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Finding
     - Severity
     - Fix or reason for none
     - Test or run
   * - C1. The set is full, a request of line V is admitted but not yet decided (or waits under H5)
       and holds no way, and another line's request picks V's way as victim. The plan said a victim
       is chosen only among lines with no transaction in progress, which the filter cannot see.
     - medium
     - The specification now chooses the victim among ways no request holds, and a request waiting
       under H5 holds its way. The eviction of V runs after a request of V admitted but not yet
       decided, and snoops the holders it leaves. The H5 hold was added after the system test
       found a set whose requests all waited under H5 and whose victim then waited behind them.
     - ``test_hn_review`` c1_victim_with_request_in_h5, c1_victim_with_request_not_decided,
       ``make unit-hn_sf`` (victimline)
   * - C2. A read-shared snoops owner 0, agent 0's release is applied first, and agent 0 then
       answers PENDING as A4 requires. A tracker that cleared its owner view only while it already
       waited would wait for a release that has happened.
     - high
     - Every applied release-class message clears that agent from the owner view of the line's
       active tracker, waiting or not, so the later PENDING ends the snoop at once.
     - ``test_hn_review`` c2_release_crosses_snoop, ``make unit-hn_trk``
   * - C3. A forced walk slot can be held by the set hold for up to three cycles, so with a stream
       on the walk's bank each set could take 11 cycles and the walk about 11,270.
     - medium
     - The walk keeps a budget and pays back a late slot with a shorter gap, and from a budget of 4
       the table's operations on the walk's next set are refused.
     - ``test_hn_review`` c3_walk_bound_under_stream, ``make unit-hn_sf`` (walkbank)
   * - The open points of the first model run, decided in the specification: a snooped sharer is
       removed on either answer, a request of an agent whose link went down collects its snoops and
       records nobody, an H11 refusal is set when the error is decided, write entries hold no way,
       and a release-class message decided after its agent's link went down is stale.
     - 
     - Stated in the home node specification (Acquire-class requests, Release-class messages,
       Links).
     - ``make model``, ``make unit-hn_trk``

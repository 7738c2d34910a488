Caulker-IOB verification plan
=============================

We verify the bridge at the top level of both variants with one cocotb testbench, below it with
self-checking SystemVerilog benches for the units that are hard to reach from the pins, and with the
two Murphi models of the write protocol. The testbench, its models and its expected values are
written from the interface specification and the register map. Where a model and the RTL disagree,
the specification decides which one is fixed.

Testbench
---------

The top-level testbench drives the AXI ports with cocotbext-axi and the APB port with
cocotbext-apb, and plays the fabric with a model of the home node and of up to 15 CPU caches. A
monitor samples every handshake on every port and compares it with the bridge model.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Part
     - Files
     - Role
   * - bridge model
     - ``dv/model/bridge.py``
     - expected BRESP and RRESP sets, line pieces, fault codes, domain numbers, failed domains,
       domains refused under H11, windows, and the flush and safe states
   * - home node model
     - ``dv/model/home.py``
     - full-map write-invalidate directory with rules H1 to H11, 16 agents, credit pools,
       round-trip jitter, and injected error status, delays and swapped write-acks
   * - CPU cache model
     - ``dv/model/cpu.py``
     - in-order CPU with a write-back cache and one miss outstanding. It loads with read-shared,
       stores with get-ownership, writes dirty bytes back and polls flags, and answers snoops the
       way the bridge does
   * - write checkers
     - ``dv/model/checkers.py``
     - the three invariants below, fed by the AW and B handshakes and by every write-line the home
       applies
   * - fabric agent
     - ``dv/env/fabric.py``
     - drives and samples the fabric pins, checks parity and credits, runs the link handshake,
       flips flit bits on request and keeps a log of every flit
   * - environments
     - ``dv/env/env.py``, ``dv/env/env_x4.py``
     - stimulus, per-port expectations, the cycle watchdog (no AXI handshake for 15,000 cycles
       with work outstanding fails the test) and the cover points
   * - harnesses
     - ``dv/tb/tb_x1.sv``, ``dv/tb/tb_x4.sv``, ``dv/tb/tb_x4_port.sv``
     - pin parity generation and per-transfer parity flips on AW, W and AR, parity checks on B
       and R, and flags for AXI rule breaks (B or R changed while stalled, busy in reset)

Every test ends in the same way. It waits until every burst is answered. Unless the test expects a
fatal fault, it then waits for the fabric to go idle and checks that the bridge owns no line and has
no request, snoop or release-class message open at the home. It checks that each expected fault code was reported within 16 cycles of its cause and that no
other code was, reads ``FAULT_STATUS`` and ``DOM_FAILED``, reads the harness flags, and runs the
end checks of the write checkers. Assertions are on in both simulators, and an RTL assertion that
fires fails the run of its module.

Running the tests
~~~~~~~~~~~~~~~~~

``make test`` runs the unit benches, the Python model tests, the register header test and every
top-level module of both variants, once on the simulator and once on Verilator. Each top-level module
is also a make rule of its own (``make x4-test_x4_corner``). On Verilator the same rule runs with
``COCOTB_SIM=verilator X4_RESULTS=build/test/verilator``, and likewise for the one-port variant.
Every test has its own fixed seed, and the design starts from a random initial state drawn from the
run's seed. A test that fails today stays in the suite and is listed in
``dv/known_failures.txt``, which the summary reports without failing the run.

Invariants
----------

The write checkers run in every top-level test. They see the AXI side at the AW and B handshakes
and the home side at each write-line the home applies, and they know nothing of the bridge inside.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Invariant
     - How it is checked
   * - writes of one ordering domain become visible at the home in AW order
     - Each AW registers its line pieces, in AW order, under its domain key (port and ID, or port,
       or none in relaxed mode). At the end every domain's pieces must have reached the home in
       that order. A piece may be missing only if its burst was answered with an error before the
       next written piece's AW. Each write-line must carry the domain number that the
       specification gives and the ordered flag of its mode, and an ordered write-line the next
       sequence number of its domain.
   * - no write response is returned before its write is visible
     - At each B handshake with OKAY, every line piece of that burst must already have been applied
       at the home, and applied rather than discarded as stale.
   * - nothing is lost or duplicated, and no ownership is held after release or flush
     - Each write-line must match outstanding pieces with exactly their mask and bytes, alone or as
       one merged group of a domain. A write-line that matches nothing, or matches a piece twice,
       is reported. Every burst must get its B. When the test is idle the home must record the
       bridge as owner of no line, with nothing open.

CPU caches make the first invariant visible as software sees it. A producer writes a buffer and
then a flag, and a consumer CPU that has cached the old buffer polls the flag and then reads the
buffer, which must be new (``test_x1_stress`` cpu_sees_buffer_before_flag, ``test_x4_coherent``
invariants_with_cpus_in_every_mode). The checkers take no shortcut for lines that CPUs also write.
Only ``check_memory``, which compares the final home image with the model, leaves such lines out,
and those tests check the CPUs' own bytes at the end instead.

These tests have CPU caches on the DMA's lines:

- ``test_x1_fabric``, all but home_error_status
- ``test_x1_stress`` cpu_sees_buffer_before_flag, cpus_contend_for_dma_lines and random_soak
- ``test_x1_reset`` reset_with_snoops_outstanding and random_resets
- ``test_x1_fabric_faults`` flush_with_writes_in_flight_and_snoops and forced_end_cycles_the_link
- ``test_x4_coherent``, which runs each port in each of the three domain modes in turn, with four
  CPUs and every port on the same lines
- ``test_x4_corner`` steal_behind_older_write, retry_bound_under_repeated_steals and
  reset_with_snoops_outstanding
- ``test_x4_safety`` flush_with_writes_in_flight_and_snoops and random_resets
- ``test_x1_merge`` snoop_gives_up_a_tail_being_merged_into, no_merge_after_pending,
  no_merge_into_a_final_attempt and cpus_store_into_lines_being_merged

Reads are checked against the home as well. A read with a data check must return, in each line
piece, bytes of one state that the home held from the AR on, because each piece is one read-once
and writes may land while it is in flight. The four-port environment applies this rule to every
read with a data check, and the one-port environment to reads marked as racing writes. Other
one-port reads must return the state at the AR.

The checkers have one known weakness. A line that was never written is counted as written when a
later line of its domain, merged into the same write-line, covers all of its bytes, because the
bytes cannot tell the two cases apart.

Features and rules
------------------

Each row names the section of the interface specification and the tests that exercise it. Module
names are given without their ``test_`` prefix, and the unit benches by their folder under
``dv/unit``.

.. list-table::
   :header-rows: 1
   :widths: 24 28 28 20

   * - Rule
     - One-port tests
     - Four-port tests
     - Unit benches
   * - reset, ports quiet in reset, access in the first cycle after reset (Clock, reset and
       variants)
     - ``x1_reset``
     - ``x4_reset``, ``x4_corner`` reset_with_snoops_outstanding and
       reset_during_transfer_or_flush, ``x4_safety`` random_resets
     - fe, fab, ctrl, rd, wr reset
   * - INCR, WRAP and FIXED bursts, narrow and unaligned beats, lines and pieces (Bursts and lines)
     - ``x1_write``, ``x1_read``
     - ``x4_traffic``
     - fe
   * - zero-strobe lines resolved without fabric traffic
     - ``x1_write`` zero_strobes_across_a_line_boundary
     - ``x4_corner`` zero_strobes_across_a_line_boundary, ``x4_traffic``
       partial_and_narrow_writes_on_every_port
     - fe
   * - unsupported burst shapes answered SLVERR without a fault, the domain failed
     - none
     - ``x4_ports`` unsupported_shapes_on_every_port, with the bridge model's expectations
     - fe
   * - AW, W and AR flow limits
     - ``x1_stress`` flow_limits_stop_aw_and_ar, ``x1_review`` drain_with_one_byte_beats
     - ``x4_ports`` flow_limits_per_port
     - fe
   * - windows, translation and window miss (Windows and translation)
     - ``x1_config`` window_translation, window_miss, window_miss_behind_queued_bursts
     - ``x4_config`` window_change_on_one_port, ``x4_ports`` translation_on_every_port,
       window_miss_on_one_port
     - fe
   * - domain modes, domain numbers and sequence numbers (Ordering domains)
     - ``x1_config`` domain_modes, and the checkers in every test
     - ``x4_config`` domain_numbers_per_port, ``x4_coherent``
     - wr perport, relaxed, chain
   * - parallel ownership, same-line wait and merge into the tail tracker (Write engine behaviour
       seen at the fabric)
     - ``x1_merge``, ``x1_write``, ``x1_review`` merged_burst_b_before_next_burst_w, ``x1_perf``
     - ``x4_coherent`` same_lines_from_every_port, ``x4_perf``
     - wr merge, halfmerge, slots, stress
   * - B response value and per-ID order, B held stable while BREADY is low
     - monitor in every test
     - monitor in every test, ``x4_stall`` bready_held_with_three_ids, ``x4_qos``
     - wr slots
   * - failed ordered domains and ``DOM_FAILED``
     - ``x1_review``, ``x1_errors``
     - ``x4_config`` domain_numbers_per_port, ``x4_corner`` w_parity_after_committed_lines
     - wr drop
   * - a domain refused at the home after a write-ack with error status (H11), in each mode, across
       a mode change, a flush and a reset
     - ``x1_corner`` write_ack_error_in_mid_burst_then_flag (per-ID), ``x1_fabric``
       home_error_status, ``x1_h11`` per_port_strict_domain_refused and
       relaxed_write_ack_error_refuses_nothing
     - ``x4_safety`` write_ack_error_refuses_one_domain
     - none
   * - read pieces, reorder buffer, R order per ID and interleave at piece boundaries (Read path)
     - ``x1_read``
     - ``x4_traffic`` reads_on_every_port
     - rd
   * - a read-once returns one whole state of the line
     - ``x1_read`` reads_race_writes, ``x1_fabric`` read_once_sees_a_dirty_cpu_line
     - ``x4_traffic`` reads_race_writes_on_every_port, ``x4_coherent``
       invariants_with_cpus_in_every_mode
     - rd
   * - flit format, parity at egress and ingress, credits and class priority (Fabric messages)
     - fabric agent in every test, ``x1_fabric`` credit_starvation,
       snoops_answered_while_requests_starve
     - fabric agent in every test
     - fab
   * - link bring-up and link loss (Link bring-up)
     - ``x1_fabric_faults`` fabric_link_drop, link_drops_at_chosen_flits,
       bridge_waits_for_acknowledge_low_after_reset, link_down_long_flush, ``x1_link_loss``
     - ``x4_link_loss``
     - fab
   * - snoop answers, the 6-cycle limit and the retry bound (Snoops)
     - ``x1_fabric``, ``x1_retry_max``
     - ``x4_corner`` steal_behind_older_write, retry_bound_under_repeated_steals
     - wr snoop, retry, retry0, retryswap
   * - fault codes, their actions and the 16-cycle limit (Errors and safety)
     - ``x1_errors``, ``x1_inject``, ``x1_fabric_faults``, ``x1_fault_log``
     - ``x4_inject``, ``x4_corner`` w_parity_after_committed_lines, ``x4_safety``
       fatal_control_parity_on_one_port
     - safety, fe, fab, rd, wr faults, granterr
   * - timeouts and the ordering watchdog
     - ``x1_inject`` points 13 and 14, ``x1_fabric_faults``
       write_acks_out_of_order_trip_the_watchdog
     - none
     - safety, wr timeout
   * - protocol faults
     - ``x1_fabric_faults`` grant_to_an_idle_tracker_is_a_protocol_fault,
       write_ack_to_an_unknown_slot_is_a_protocol_fault, credit_past_64_is_a_protocol_fault
     - none
     - fab, rd, wr proto
   * - error injection through ``INJ_CTRL``, and an arm written just after a fire
     - ``x1_inject``, ``x1_errors`` injection_register_flips_w
     - ``x4_inject``, with several ports at points 0 to 2, 9 and 10 in one_flip_when_ports_tie
     - fe, fab, safety
   * - shadow and active configuration, apply status (Reconfiguration)
     - ``x1_config``
     - ``x4_config``, ``x4_ports`` apply_adds_ports_to_a_running_transfer, ``x4_corner``
       apply_during_flush, apply_and_flush_in_one_write
     - ctrl, regs
   * - port arbiter weights and caps
     - ``x1_config`` small_qos_caps
     - ``x4_config`` weights_share_the_write_engine, ``x4_qos``, ``x4_corner``
       zero_cap_then_flush
     - port_arb
   * - flush, safe state and resume (Flush and safe state)
     - ``x1_config`` flush_under_traffic_and_resume, ``x1_fabric_faults``
       flush_with_writes_in_flight_and_snoops, flush_parks_outstanding_get_ownership
     - ``x4_reset`` flush_under_traffic_and_resume, ``x4_safety``
       flush_with_writes_in_flight_and_snoops and flush_with_masters_stalled, ``x4_corner``
       apply_during_flush
     - ctrl, wr flush, force, waitpark, forcerel, forcedat
   * - forced ends and the link restart
     - ``x1_fabric_faults``, ``x1_forced_end``, ``x1_flush_read_once``
     - ``x4_forced_end``
     - ctrl, wr force, forceerr, linkdown, linklong, linkflush
   * - register access types, reset values and ``PSLVERR`` (Registers)
     - ``x1_config`` register_reset_values
     - ``x4_config`` register_reset_values
     - regs
   * - stated targets: write throughput, window change, flush time, fault report time
     - ``x1_perf``, ``x1_config``, ``x1_inject``
     - ``x4_perf``, ``x4_config`` window_change_on_one_port, ``x4_reset``
       flush_under_traffic_and_resume
     - wr perf

Where requests meet
~~~~~~~~~~~~~~~~~~~

The specification lists the outcome wherever two requests can meet on one address or resource.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Tests
   * - two writes of one ordered domain
     - the checkers in every test, ``x4_coherent``
   * - two writes of different domains, or relaxed, to one line
     - ``x4_coherent`` same_lines_from_every_port, with each write's bytes matched whole,
       ``x1_merge`` merges_by_domain_mode and merge_through_aliased_windows
   * - two writes of one domain to one line, back to back
     - ``x1_merge``, ``x1_write`` partial_narrow_unaligned_writes, ``x1_review``
       merged_burst_b_before_next_burst_w, ``x4_coherent`` same_lines_from_every_port
   * - a write and a read to one address in flight together
     - ``x1_read`` read_after_write and reads_race_writes, ``x4_traffic``
       reads_race_writes_on_every_port
   * - a DMA write and a CPU write to one line
     - ``x1_stress`` cpus_contend_for_dma_lines, ``x1_fabric`` random_coherent_soak,
       ``x4_coherent``
   * - a snoop and a commit of one line in the same cycle
     - cycle model run only
   * - B responses of one ID, R bursts of different IDs
     - monitor in every test
   * - ``CMD.apply`` and a flush in the same cycle
     - ``x1_config`` apply_and_flush_in_one_write, ``x4_corner`` apply_and_flush_in_one_write
   * - several faults in one cycle
     - safety bench. The front-end bench sends B and R egress faults in the same cycles, with a B
       fault every second cycle. ``x4_corner`` w_parity_after_committed_lines raises faults on four
       ports a few cycles apart

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Case
     - One-port
     - Four-port
   * - a snoop that steals a line held behind an older write
     - ``x1_fabric`` steal_behind_older_write, retry_bound_under_repeated_steals, ``x1_merge``
       snoop_gives_up_a_tail_being_merged_into
     - ``x4_corner`` steal_behind_older_write (per-ID and per-port strict),
       retry_bound_under_repeated_steals
   * - a burst crossing a line boundary with zero strobes
     - ``x1_write`` zero_strobes_across_a_line_boundary
     - ``x4_corner`` zero_strobes_across_a_line_boundary (INCR, narrow, unaligned and WRAP, every
       port)
   * - a parity error on a later beat after earlier lines have committed
     - ``x1_errors`` w_parity_after_committed_lines, w_parity_after_earlier_lines_are_visible,
       ``x1_merge`` w_parity_behind_a_merged_line_then_flag
     - ``x4_corner`` w_parity_after_committed_lines (data, strobe and WLAST parity, each domain
       mode), w_parity_after_earlier_lines_are_visible
   * - a reconfiguration request arriving during a flush
     - ``x1_config`` flush_under_traffic_and_resume (apply in the safe state),
       apply_and_flush_in_one_write
     - ``x4_corner`` apply_during_flush (transfer aborted, apply rejected in the flush and in
       the safe state), apply_and_flush_in_one_write
   * - reset with snoops outstanding, and an access in the first cycle after reset
     - ``x1_reset`` reset_with_snoops_outstanding, random_resets
     - ``x4_corner`` reset_with_snoops_outstanding (reset as a snoop arrives and after an answer),
       ``x4_safety`` random_resets

The one-port modules below go after the same cases and the targets at their limits. Each checks
that its collision was reached before it checks the outcome.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Module
     - Cases
   * - ``x1_corner``
     - the model findings M1, M2, P1, P2, P3, P4 and P6 steered at the pins, a snoop just after a
       write-line left, a CPU polling a flag line until the retry bound, commit stalling at 127
       write-lines awaiting their write-ack, and a fault in mid-burst followed by a flag on the
       same ID for every fault class that can hit a burst in flight (W data, strobe and last
       parity, write buffer parity, grant error, flush, fatal fault, write-ack error and DAT out
       data parity under rule H11)
   * - ``x1_flush``
     - a flush with all 48 write and 48 read trackers busy (grants and data held 300 and 3,000
       cycles), a window change with 48 writes in flight while three CPUs write the same lines,
       and a fatal fault in every phase of a write and of a read
   * - ``x1_sweep``
     - every parity bit at the AXI pins and every bit of the SNP, RSP and DAT in flits, each
       reported within 16 cycles, and the rate of 32-byte and unaligned write streams through the
       merge
   * - ``x1_merge``
     - the rate of merged 32-byte and 2-byte-offset streams against a floor, and the same-line merge
       under stress (below)
   * - ``x1_points``
     - every bit of injection points 0 to 12
   * - ``x1_rdflush``
     - read bursts taken as a flush starts, behind busy trackers and behind a low RREADY
   * - ``x1_rdresume``, ``x4_rdresume``
     - read bursts longer than the free trackers with RREADY low through the flush, the safe state
       and resume, where no piece may return OKAY after a piece of its burst ended SLVERR
   * - ``x4_rdrate``
     - full-line reads on three and four ports, streamed from the home and drained from a full
       reorder buffer, with the beats per cycle of each port logged
   * - ``x1_checks``, ``x4_checks``
     - WLAST early and missing in traffic, and heavy same-line merging with the watchdog silent
   * - ``x1_cover``, ``x4_cover``
     - timeouts, a DAT out header flip, an apply during a flush, reset with a snoop unanswered,
       home error status on several ports, and a link drop with every port busy

Cover points
------------

The environments sample cover points with cocotb-coverage and write them to ``coverage.yml`` in each
test's output folder.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Bins
   * - ``top.write.burst``, ``.size``, ``.alignment``, ``.lines``, ``.burst_x_size``
     - burst type, every size, line-aligned, size-aligned or unaligned start, one, two or more lines
   * - ``top.write.zero_strobe_line``, ``.partial_line``
     - a burst with an empty line, a burst with a partial line
   * - ``top.write.dmode``
     - per-ID, per-port and relaxed
   * - ``top.write.resp``, ``top.read.resp``
     - OKAY, SLVERR and DECERR
   * - ``top.read.burst``, ``.size``, ``.alignment``, ``.pieces``
     - as for writes
   * - ``top.snoop.response``
     - PENDING and RETURNED
   * - ``top.fault.code``
     - every fault code from 1 to 27
   * - ``top.fabric.snoop_before_grant``
     - a snoop ahead of the bridge's grant, and with no grant in flight
   * - ``top.fabric.credit_exhausted``
     - each outbound pool (acquire, release, DAT out, SRSP) run dry
   * - ``top.fabric.read_data_first_beat``
     - read data arriving beat 0 first and beat 1 first
   * - ``top.fabric.link_down``
     - the bridge dropped its request, fabric reset, bridge in reset

The cover points are written per test and are not yet merged or checked against a goal by a make
target, so an empty bin does not fail a run today.

Unit benches
------------

The units with a bench of their own are the front end (fe), write engine (wr), read engine (rd),
fabric port (fab), safety unit (safety), registers (regs), controller (ctrl) and the port arbiter of
the four-port variant (port_arb). Each bench is self-checking and starts from a random two-state
value. The write engine bench runs the tests listed in its
``tests.txt``, and the others run one test each.

The write engine bench is built twice from one source. ``wr`` builds the one-port engine, and
``wr4`` builds the four-port engine and runs the same tests. In ``wr4`` every burst goes to a random
port, and the oldest entry of a random port is offered next, so bursts of different ports interleave
at the intake as the port arbiter sends them, and B is checked per port and ID. The commit weights of ports
0 to 3 are 1, 2, 0 and 3, so the commit pick's turns differ in length and a weight of 0 is used.
The bench checks order, data, ownership and every B under these turns, but it does not measure the
ports' shares, because without the port arbiter the entry source and not the weights sets them.
The shares are measured at the top level (``x4_perf``).

The port arbiter bench checks the arbiter rules of the specification. Every entry leaves in the
order its port offered it, no entry is taken over a cap, an eligible port is granted whenever the
engines are ready, each port takes its weight in every run of grants while all ports request (a
weight of 0 acting as 1), and with one port's BREADY or RREADY held low the other ports finish
their traffic while the held port stops at its slot caps. With each of the last port's four caps
set to 0 in turn, the bench checks that no entry of that kind is taken until a flush, and that the
flush lets them through, with every read piece marked SLVERR.

Protocol models
---------------

``make model`` runs the message model and the cycle model of the write protocol under rumur, outside
CI. Their sizes, properties and what they leave out are in the design review document.

Mutants
-------

``make mutants`` applies each deliberate test bug of ``dv/mutants/table.tsv`` to a copy of the tree
and runs the test named in its row. ``dv/mutants/README.rst`` describes the draw, and waivers stand
in ``dv/mutants/waived.txt`` with their reasons. The port arbiter's share (M31 to M34 and M40) runs
against the port arbiter bench. M33 changes an assertion rather than the logic, so M40 was drawn as
the share's design fault in its place.

Line and branch coverage
------------------------

``make coverage`` counts line and branch hits on Verilator. The top-level Verilator runs of ``make
test`` count as they go, and every unit testbench gets a Verilator run of its own. Each variant is
measured over the files of its own file list and must reach 90% of its lines and of its branches. A
branch is an arm of an ``if``, a ``case`` item or an arm of ``?:``. Every exclusion is a line of
``dv/coverage_waivers.txt`` with its reason. The target also fails on a cover property or a cocotb
cover bin that no run hit, unless that file lists it. The figures are in the README.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ordering, exclusive ownership, nothing lost or
duplicated, and progress at four write trackers. ``doc/formal.rst`` lists each property with its
depth, engine and result. Each property is also a concurrent assertion in
``dv/formal/ckb_wr_props.sv``, bound into the write engine in every simulation of the unit
testbench and of both top levels. For the home node it proves the lock unit (mutual exclusion,
hand-off in arrival order, no lock-grant lost or duplicated, answers and link-down done within
bounds) and the ingress scheduler (one take per class, caps, admission, and a bounded wait for each
class), whose checkers run in every home node simulation.

WLAST and merged-burst checks
-----------------------------

A WLAST on any beat but the last, or a last beat without WLAST, is reported as ``FC_WLAST``
(``x1_checks`` and ``x4_checks`` early_wlast_in_traffic and missing_wlast_in_traffic, unit test
``fe``). The watchdog checks the B of a burst merged into a newer burst's line against that line's
write-ack. The safety unit testbench makes such a B arrive early and expects the report, and
heavy_same_line_merging runs over a hundred merges with the watchdog silent.

Same-line merge
---------------

``test_x1_merge`` drives the merge from the pins and counts merges from the home's write-line log.
The write checkers match each write-line to the group of pieces it carries, so a write-line that
holds pieces of several bursts counts one merge per burst after the first. Every test checks that
its situation was reached before it checks the outcome, and every test runs the end checks above.

Unaligned and narrow write streams on one ID should stay near full rate through the merge. We read
that as at least 90% of the W beats that the stream offers per cycle, the same fraction as the
full-line target. The streams run on one ID in per-ID mode with a 60-cycle round trip and credit loop and no
backpressure, and the first quarter of the W beats is left out as the start-up transient. Both
tests fail today and are listed in ``dv/known_failures.txt``.

.. list-table::
   :header-rows: 1
   :widths: 34 16 25 25

   * - Stream (``make test``, ``x1_merge``)
     - Floor
     - W beats per cycle
     - Bytes per cycle, of 32
   * - 600 writes of 32 bytes to consecutive addresses (merge_rate_32_byte_writes)
     - 0.90
     - 0.251
     - 0.251
   * - 300 bursts of 64 bytes at a 2-byte offset, three beats each (merge_rate_offset_bursts)
     - 0.90
     - 0.378
     - 0.253

A burst holds its write burst slot from its first line to its B handshake, about 130 cycles at
these latencies, so the 96 slots carry about 0.74 single-beat bursts per cycle. The 32-byte stream
therefore cannot reach the floor while every burst keeps its own slot that long. The test logs the
mean time from AW to B, 190 cycles on the current RTL, which is an upper bound of the slot's hold.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it checks
   * - interleaved_partial_streams
     - 16 IDs walk their own pages in pieces of 8 to 40 bytes, interleaved at random, so most merges
       go into a tail whose line was not written last (at least 100 such merges)
   * - merge_soak_with_racing_reads
     - eight IDs write short pieces into their own lines while reads race them. Every read beat
       must show one whole state of its line, so a merged write-line appears at once or not at all
   * - narrow_and_fixed_beats_merge
     - narrow INCR, WRAP and FIXED bursts with random strobes, several to each line on one ID
   * - zero_strobe_pieces_in_a_merge_stream
     - a merge stream on one ID in which some beats and whole pieces carry no strobe. Empty pieces
       must not break the merge, and no write-line may carry an empty mask
   * - merges_by_domain_mode
     - four IDs write the quarters of each line. They merge across IDs in per-port strict mode,
       never across IDs in per-ID mode, and never in relaxed mode, where every write leaves as its
       own write-line with ``ordered`` clear
   * - merge_through_aliased_windows
     - two windows map two pages onto one. One ID on both aliases merges, and two IDs on the two
       aliases never share a write-line or hold two trackers on one line
   * - snoop_gives_up_a_tail_being_merged_into
     - an owned tail behind a held head answers RETURNED, requests the line again, and keeps every
       merge made before and after the give-up in one write-line
   * - no_merge_after_pending
     - a head whose get-ownership is outstanding, or that owns its line while DAT out has no
       credit, answers PENDING. No write whose W beats come after the answer may merge into it
   * - pending_head_commits_under_a_merge_stream
     - the same two heads, with 160 writes to the line behind the answer. The head's write-line
       must leave within 16 cycles of its grant or of the DAT out credits' return
   * - no_merge_into_a_final_attempt
     - with ``RETRY_MAX`` 1, no write whose W beats come after the tail's final get-ownership may
       merge into it
   * - cpus_store_into_lines_being_merged
     - three CPUs store into the lines of four IDs' merge streams, in per-ID and per-port strict
       mode. Both snoop answers must be seen, and every DMA byte and each CPU's last store must
       land
   * - w_parity_behind_a_merged_line_then_flag
     - the newer burst's first line merges into the older burst's tracker, then a W parity error
       drops a later line (or the merged half itself). The older burst ends OKAY, the merged bytes
       before the fault are written, and neither the dropped lines, a later write to the merged
       line nor the flag behind them ever reach the home
   * - dropped_burst_between_merges_then_flag
     - a window miss, or an AW address parity error on the same line, falls between two writes of
       one ID to a line whose tracker still waits for its grant. The younger write and the flag
       behind it must never reach the home, and the older write must be written alone
   * - flush_in_a_merge_stream, window_change_in_a_merge_stream
     - a flush and a window change land in a merge stream of two IDs. The flush must end within
       4,000 cycles and the apply within 2,000, and the stream after each must merge and land whole
   * - b_of_bursts_merged_into_one_write_line
     - four bursts merged into one write-line. With OKAY every B follows that write-line's
       write-ack at the pins, in AW order. With a write-ack error every burst ends SLVERR, the
       domain is not marked failed and the home refuses the next write-line. With a grant error
       every burst ends SLVERR, the domain is marked failed and the flag behind is never written.
       The same holds when the merged line's write buffer row is read with a parity error

no_merge_after_pending fails today when the head's get-ownership is outstanding. The two writes
sent after the PENDING answer leave in the same write-line as the two before it. The head still
commits within 11 cycles of its grant under a stream of such writes, so the merges do not hold the
CPU's request at the home.

Not covered
-----------

- The four-port variant shares the fabric port, the engines, the safety unit and the controller with
  the one-port variant. Link loss, forced ends, inbound and outbound header parity, protocol faults,
  timeouts, the watchdog and the credit pools are tested on the one-port top only. The four-port
  tests add what differs: the per-port front ends, domain numbers and caps, the port arbiter and
  injection per port.
- Bursts of an unsupported shape are tested at the top level of the four-port variant only. The
  specification does not say whether a window miss or the shape decides the answer to a burst that
  has both, so the model then takes SLVERR or DECERR, and no test sends one. It does not give the
  read data of such a burst either, and the model expects zero data with correct parity, as for the
  other reads that are not performed.
- Injection points 11 and 12 (the RAM read ports) have no pin transfer. ``x4_inject``
  ram_read_faults_against_fabric_events counts their bound from the fabric event that must come
  before the row read: the line's grant for a write buffer row, and the DAT in beat that filled a
  reorder buffer row. Points 13 and 14 are covered by ``x1_inject`` only.
- Every fatal parity flip of the sweeps is followed by a reset, so no flip was made outside the run
  state.
- Every H11 refusal in the tests is started by a write-ack error that the home model injects. On
  the four-port variant none is started by a DAT out parity error (H10).
- ``x4_inject`` one_flip_when_ports_tie makes several ports reach the armed point in one cycle.
  Points 9 and 10 lie at the entry of the port's output buffer, which the pins do not show. The
  test fills each buffer with two B's or R beats while ready is held low, waits until the home has
  answered everything and 40 more cycles, arms the flip and raises ready on every port in one
  cycle. The tie is then inferred from the pins, where the third transfer of every port must be
  handed over in one cycle with exactly two ahead of it. A tie of transfers that reach empty
  buffers in one cycle under traffic is not steered.
- The merge tests judge the end of a merge window from the pins. A tracker's final attempt is
  taken to start at its final get-ownership, so a merge between its last give-up and that request
  is not flagged. The merge tests run on the one-port variant only.
- Layout, the equivalence check and gate-level simulation run outside CI. The README says what was
  run and on which state of the RTL.

Home node
---------

The home node is verified from its specification alone. The reference model
(``dv/model/hn_home.py``) works from what it sees at the pins and keeps, for each line, every
directory state the home could be in, so an order the specification leaves free is accepted. It
checks the outcome table, H5 and PENDING waits, evictions with the victim choice left free,
stale, H10 and H11 write-lines, write-ack order per agent, memory order and link-down. CPU agents
keep the rules A1 to A4, a bridge-like agent sends ordered write-lines and answers snoops as the
bridge's snoop table does, and the memory model answers with a set latency, random stalls on every
channel and reads out of order. Every credit the agents grant is held back at random. The lock
model (``dv/model/hn_lock.py``) keeps every queue order that messages of one cycle allow.

Checks run every cycle or every event: single writer or many readers over the agents' real copies,
every read returns the last write applied before it was decided, every copy is known to the home,
every request answered once and every write-line acknowledged once, write-acks in application
order, parity of every flit and beat the home sends, no credit overrun, lock exclusion and hand-off
in arrival order.

.. list-table::
   :header-rows: 1

   * - Module
     - What it covers
   * - ``test_hn_traffic``
     - random traffic of three CPUs and a bridge-like agent on few and on many lines, with
       backpressure on every credit and on memory, and with slow memory
   * - ``test_hn_directed``
     - a read behind a write on its way to memory, a write-line crossing a get-ownership (PENDING),
       stale write-lines and releases, H10 and H11, memory read errors
   * - ``test_hn_evict``
     - every way of a set busy, crowded sets
   * - ``test_hn_link``
     - bring-up after reset, the link-down of each agent alone in mid-traffic, ``AGENT_OFFLINE``,
       reset of the home in mid-traffic, each with an access in the first cycle after
   * - ``test_hn_perf``
     - the get-ownership grant latency and one SNP flit per cycle
   * - ``test_hn_lock``
     - contention on one and on several locks, data written under a lock, stale unlock, node
       overflow, window refusals, link-down of holder and waiter, HN4, the lock-grant targets
   * - ``test_hn_safety``
     - parity sweeps at every agent and memory channel, every injection point, containment of an
       agent with the others running on, fault log and outputs
   * - ``test_hn_sweep``
     - every bit of REQ, SRSP and DAT in at the pins (every bit on one agent per channel, one bit of
       every byte on the others), of the memory R and B pins and of every injection point, each
       fault timed to the fault pins and matched to exactly one event
   * - ``test_hn_fault_loss``
     - faults that the memory port drops while one of the same source waits: status bits, event
       count and ``FAULT_FIRST`` [30]
   * - ``test_hn_cover_faults``
     - a fault report merged in an agent port and in the transaction table, a DAT out beat whose
       agent goes offline at the head of the memory port's queue, and the safety unit's queue of one
       source overflowing
   * - ``test_hn_credits``, ``test_hn_credit_depth``
     - one agent holding back its SNP, RSP or DAT out credits, also past the port's snoop queue and
       in the middle of a line, while the others' snoops, grants, write-acks and read data are timed
       against a run without the hold, and the held agent's snoops ending through the timeout
   * - ``test_hn_regs``
     - reset values, strobes, ``PSLVERR``, counters, offline, range and lock window, tracker caps,
       the C header against the map
   * - ``test_hn_corner_faults``
     - the SRSP and DAT in credits of a flit or beat dropped for its header parity, a
       ``FAULT_STATUS`` clear swept from 3 cycles before its fault's event to 2 after, and
       ``TRK_CAP`` and ``WR_CAP`` lowered and raised under traffic with every assertion on
   * - ``test_hn_credit_hold``
     - a grant or read data held back by its agent's credits, with and without a later request of
       its line behind it, and with ``SNP_TIMEOUT`` 0
   * - ``test_hn_owner_hold``, ``test_hn_wait_bounds``
     - a request or eviction waiting for a PENDING owner, or under H5 for its own requester, whose
       write-line sits behind write-acks held by its RSP credits, held answers of eight lines that
       fill a set while another agent needs a way of it, each timing out with the right agent, and
       the same with the credits back in time, with ``SNP_TIMEOUT`` 0 and with ``WR_CAP`` full
   * - ``test_hn_lock_down``
     - the link-down of a lock holder whose waiter holds back its RSP credits with a full answer
       queue
   * - ``test_hn_review``
     - review cases HN1 and HN2, model findings C1 to C3, the corner cases of crossing write-lines,
       stale messages, H10 and H11, and a link-down with snoops out, lines owned and a write-line
       half received
   * - ``test_hn_cover``
     - REQ flits with an unknown opcode, the other class bit or no credit, a 65th outbound credit,
       REQ and SRSP parity faults of one agent in one cycle, snoops, grants and lock-grants queued
       behind held credits, and read data behind a single DAT out credit
   * - ``test_hn_sys_*``
     - the one-port bridge's RTL on agent 0 with CPUs on the other links: the requirements'
       invariants, a flush and link-downs under traffic, the write and read rates, HN3 and HN5, and
       the eviction of a line the bridge owns behind an older write

The transaction table, snoop filter and lock unit have unit testbenches of their own (``make
unit-hn_trk``, ``make unit-hn_sf``, ``make unit-hn_lock``) with behavioural models of their
neighbours. The lock unit's bench also checks its outputs while reset is held, which the top level
cannot see, since the top combines its link-down done with the snoop filter's walk. It binds the lock
unit's checker (``ckb_hn_lock_props``) at four agents, so the checker's properties also meet
overlapping link-downs of two agents and kept lock-grants of several agents.

Coverage of the home node
~~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage`` measures the home node as a third variant over the files of ``rtl/ckb_hn.f``,
with the same 90% limits on lines and branches as the bridge. Its counts come from the Verilator
runs of the top-level and system tests that ``make test`` leaves, and from the home node's unit
testbenches (``hn_*``). ``make coverage-hn`` measures the home node alone, without the bridge's
unit testbenches, whose hits on the common modules make the only difference.

- The system tests also run the bridge's RTL, so the common modules and ``ckb_pkg`` of the home
  node's figures take hits from the bridge's instances as well. Points are counted per source line,
  and Verilator does not keep the two apart.
- The exclusions of the home node are listed in ``dv/coverage_waivers.txt`` with their reasons, as
  for the bridge. They are defaults that no state or select value reaches, arms of a function that
  end in a return, which Verilator 5.052 does not count, and a package function that only a unit
  testbench calls.
- A cover property that no test reaches is listed in the same file with what was tried. Such an
  entry is a gap and not an exclusion. It keeps ``make coverage`` passing while the gap is open,
  and any other cover property that is missed still fails the target.
- The line and branch gaps that remain are listed in ``build/coverage/hn/missed.txt``.
  Most are link-downs of an agent whose request is in a given state of the request tracker, and
  snoop filter parity errors met during an eviction.

# Caulker-IOB

Caulker-IOB is an I/O-coherence bridge between non-coherent AXI4 DMA masters and a directory-based
coherent fabric. It keeps 48 writes and 48 reads in flight, makes writes visible at the home in
AXI order per ordering domain, carries byte parity end to end, checks its own ordering with a
watchdog, and can be reconfigured or flushed to a safe state while traffic runs. The RTL is
hand-written SystemVerilog for one clock at 575 MHz in ASAP7.

This is release 1.0. The version field of the `ID` register reads 0x10 (major 1, minor 0), and the
register header `sw/include/ckb_iob_regs.h` carries the same number. The figures below are from
this release, and the known issues at the end are those open at release.

The repository also holds the directory home node that sits on the other side of the fabric
(`ckb_hn`, described under Home node below). It is usable alone and shares only the common cells
and the fabric message package with the bridge.

```
 AXI4 AW W B AR R        +-----------+  lines   +---------------------+
 with byte parity  ----->| front end |--------->| ordering tracker    |
                   <-----|           |          | write engine        |--- REQ, DAT out --->
                         +-----+-----+          | 48 trackers, buffer |<-- RSP, SNP ------- 
                               |                +---------------------+    |  fabric port  |
                               |  pieces        +---------------------+    |  credits,     |
                               +--------------->| read engine         |--->|  classes,     |<--> fabric
                                                | 48 trackers, ROB    |<---|  parity, link |
                                                +---------------------+
 APB ---> registers ---> reconfiguration and safe-state controller     safety unit (faults,
                                                                         timeouts, watchdog)
```

## Features

- Two variants over one core (`ckb_iob_core`): one 256-bit AXI4 port with 64 IDs (`ckb_iob_x1`),
  and four 128-bit ports with 16 IDs each (`ckb_iob_x4`) behind a port arbiter that serves the ports
  by their QoS weights, with per-port caps on trackers and burst slots.
- INCR, WRAP and FIXED bursts with narrow, unaligned and zero-strobe beats, split into 64-byte lines.
  WLAST is checked against LEN.
- Four power-of-two address windows per port with translation by upper-bit replacement.
- Per-ID, per-port strict and relaxed ordering domains with 8-bit sequence numbers.
- Up to 48 lines acquiring ownership in parallel, snoop give-up with a retry bound, same-line merge
  into the domain's tail (in registers for the line written last, one new line per cycle), and a
  commit pick that gives the ports turns by their weights.
- Read-once reads returned through a reorder buffer in AXI order per ID.
- Credit-based fabric port with two request classes, snoop responses on their own credits, and a
  four-phase link handshake. The conditions the fabric must meet, including the credits it must
  grant for a given credit loop, are stated in the specification.
- Odd byte parity from pin to pin, inbound and outbound header checks, R data parity at the pins,
  RAM read checks, transaction timeouts, an ordering watchdog that also follows merged bursts, error
  injection and a fault log.
- Shadow configuration applied per port under traffic, and a flush to a safe state.
- A C register header, `sw/include/ckb_iob_regs.h`.

The interface and register map are specified in `doc/interface.rst`. The design review and the
protocol model findings are in `doc/design_review.rst`, the test plan in `doc/verification.rst` and
the formal proofs in `doc/formal.rst`.

## Building and testing

```
make lint test elab mutants coverage formal
```

This is the command CI runs (`.ci/run`, which installs the Python packages of
`dv/requirements.txt` first).

- `make lint` runs Verilator -Wall and slang on both variants and on the home node.
- `make test` runs the unit testbenches, the Python model tests, the register header tests and the
  cocotb top-level tests of both variants and of the home node, on the simulator and again on
  Verilator.
- `make elab` checks the elaborated design of both variants and of the home node for latches,
  loops and bad drivers.
- `make mutants` runs the deliberate test bugs of `dv/mutants/table.tsv` against the tests named
  there.
- `make coverage` measures line and branch coverage of the RTL on Verilator, per unit, for both
  variants and the home node, and checks the cover points. It reuses the hits that the Verilator runs of `make test`
  count while they are newer than every source, and adds a Verilator run of every unit testbench.
  Every exclusion is a line of `dv/coverage_waivers.txt` with its reason.
- `make formal` runs the SymbiYosys proofs of the write engine at four trackers and of the home
  node's lock unit and scheduler.

A test that fails today stays in the suite and is listed in `dv/known_failures.txt`, which does not
fail the run.

Outside CI, `make synth` synthesizes and times both variants at the ASAP7 slow corner with their
units kept as modules, `make pnr` lays each variant out whole, with the same units, in the stock
OpenROAD flow scripts for ASAP7 (settings in `syn/pnr/`, constraints in `syn/ckb_iob.sdc`), and
`make model` runs the Murphi protocol models. `make equiv` proves the synthesized netlist against
the RTL level by level (`equiv-hier`: each kept unit at the parameters of its instance, the top with
the units as boxes, the reset synchronizer on its own) and the routed netlist against the netlist it
was laid out from (`equiv-routed`), which closes the chain from the RTL to the routed netlist. The
tools that run each step, with their versions, and how the equivalence proofs fit together are
given in `tools/README.rst`.

## Measured results

Figures from `make test` come from the log of the named test module, on the simulator and, with the
same result, on Verilator.

| Figure | Target | Measured | Source |
|---|---|---|---|
| Full-line writes, one ID, 60-cycle round trip and credit loop, one-port: sustained after the first 200 lines (first W to last) | 0.90 of 32 B/cycle | 0.978 (0.981) | `make test` (`test_x1_perf`) |
| The same on the four-port variant over four ports / over two ports | 0.90 of 32 B/cycle | 0.979 (0.990) / 0.978 (0.980) | `make test` (`test_x4_perf`) |
| Spread of the finish of ports with equal weights and equal work, four / two ports | a few percent (the test allows 3% of the run) | 2.4% / 1.9% | `make test` (`test_x4_perf`) |
| Full-line writes, one ID, the home's round trip at its bound at the pins (93 cycles one-port / 88 four-port over four ports), 61-cycle credit loop: sustained after the first 200 lines (first W to last) | 0.90 of 32 B/cycle | 0.905 (0.906) / 0.913 (0.923) | `make test` (`test_x1_perf`, `test_x4_perf`) |
| Full-line writes, one ID, the specification's least credits at a 61-cycle credit loop (29 per REQ class, 58 on DAT out), one-port / four-port over four ports: sustained (first W to last) | 0.88 of 32 B/cycle, as the specification states for these credits | 0.889 (0.899) / 0.902 (0.910) | `make test` (`test_x1_perf`, `test_x4_perf`) |
| 32-byte writes to consecutive addresses / 64-byte bursts at a 2-byte offset, one ID, through the merge: W beats per cycle after the first quarter (useful bytes of 32 per cycle) | near full rate, read as 0.90 W beats per cycle | 0.643 (0.643), missed / 1.000 (0.669) | `make test` (`test_x1_merge`) |
| Window change with 48 writes in flight (48 get-ownerships outstanding at `CMD.apply`): one-port with three CPUs on the same lines / one-port / four-port with the other ports running | 2,000 cycles | 340 / 293 / 395 | `make test` (`test_x1_flush`, `test_x1_config`, `test_x4_config`) |
| Flush with 48 writes and 48 reads in flight, one-port, fabric answers held 300 / 3,000 cycles | 4,000 cycles | 371 / 1,032 | `make test` (`test_x1_flush`) |
| Flush under random traffic, one-port / four-port | 4,000 cycles | 91 / 88 | `make test` (`test_x1_config`, `test_x4_reset`) |
| Single-bit parity fault to the fault pins, every parity bit at the AXI pins, every bit of the inbound flits and of injection points 0 to 10 | 16 cycles | 2 to 5 | `make test` (`test_x1_sweep`, `test_x1_points`) |
| Single-bit flip at the write buffer / reorder buffer read, counted from the grant / DAT in beat before the row read | 16 cycles | 11 / 12 | `make test` (`test_x4_inject`) |
| Snoop to snoop-response | 6 cycles | met in every checked case | `make test` (`test_x1_fabric`) |
| Setup slack at 575 MHz, slow corner, synthesized netlist with wires by fan-out, one-port / four-port | 0 ps | +153.9 / +37.3 ps | `make synth` |
| Setup slack expected after layout by synthesis, one-port / four-port | 0 ps | +239.0 / +187.0 ps | `make synth` |
| Cells and area after synthesis, one-port / four-port | | 261,877 cells, 40,480 um2 / 365,896 cells, 55,855 um2 | `make synth` |
| After layout, one-port: setup / hold at the slow (WC) corner, setup / hold at the fast (BC) corner | 0 ps | +168.9 / +58.9 / +462.5 / +15.1 ps | `make pnr-x1` |
| After layout, one-port: worst recovery / removal at WC, at BC | 0 ps | +350.1 / +274.9, +1,088.7 / +118.3 ps | `make pnr-x1` |
| After layout, four-port: setup / hold WC, setup / hold BC | 0 ps | +142.6 / +62.0 / +431.4 / +14.0 ps | `make pnr-x4` |
| After layout, four-port: worst recovery / removal at WC, at BC | 0 ps | +480.7 / +252.5, +1,130.6 / +112.3 ps | `make pnr-x4` |
| Router DRC violations / unrouted nets, one-port / four-port | 0 / 0 | 0 / 0, 0 / 0 | `make pnr` |
| Cells and area after layout, one-port / four-port | | 273,009 cells, 40,306 um2 / 386,204 cells, 56,190 um2 | `make pnr` |
| Hold buffers inserted by layout, one-port / four-port (before the port budgets were counted from a clock behind a tree: about 14,200 / 50,500, with 41,122 / 60,422 um2 after layout) | | 3,639 / 5,480 | `make pnr` |
| Equivalence with the RTL of the netlist with kept units, level by level: the top with the units as boxes, each unit and engine part at the parameters of its instance, the reset synchronizer alone, one-port / four-port | proved, 3,600 s each | 18 of 18 proved, slowest 243 s (write trackers) / 28 of 28 proved, slowest 264 s (write trackers) | `make equiv-hier-x1`, `make equiv-hier-x4` |
| Equivalence of the routed netlist with the synthesized netlist it was laid out from, one-port / four-port | proved | proved in 9 s / 15 s | `make equiv-routed` |
| Synthesized and routed netlists run full-line writes, reads and snoops against the RTL's checkers, one-port / four-port | pass | pass / pass | `make gates` |
| Control outputs known after a reset started from X, one-port / four-port | all | 17 of 17 / 32 of 32 | `make gates` |
| Mutants (deliberate test bugs) of the bridge, 40 rows | 30 faults, at most 2 waived | 38 killed, 2 waived as equivalent | `make mutants` |
| Lines / branches reached, one-port RTL, 30 points excluded | 90% / 90% | 99.6% / 99.0% | `make coverage` |
| Lines / branches reached, four-port RTL, 20 points excluded | 90% / 90% | 99.7% / 99.1% | `make coverage` |
| RTL cover properties / cocotb cover points hit | all, or listed | 21 of 21 / 21 of 21 | `make coverage` |
| Write-engine properties at four trackers | all proved | 13 of 13: 3 unbounded, 10 bounded at 12 to 30 cycles | `make formal` |
| Message model / cycle model, states explored | no error, no deadlock | 1,970,091 / 1,859,661 | `make model` |

One 128-bit port carries at most 16 bytes per cycle, half of the fabric's rate, so the four-port
figure is measured over two or more ports. The synthesis, layout, equivalence and gate-level
figures are from the bridge's current RTL, and each laid-out netlist is the one proved.
`doc/formal.rst` gives each property with its depth and time.

## Known issues

Each line is a target missed, a test that fails, a step not fully run, or a weakness found by
reasoning or a probe.

- The pin-edge offset of the macros in `syn/pnr/macros.tcl` comes from one failing and two clean
  layout runs, not from a rule of the macro's LEF, so another die size could still show pin-access
  faults at the macros.
- With wires by fan-out the synthesized netlists move by up to some 250 ps on paths whose logic
  did not change, with a change of the form of a constraint or of another kept unit's RTL, because
  synthesis leaves the buffers of some high-fan-out nets to layout and this timing sees those nets
  unbuffered. The four-port netlist's 37.3 ps (in the write engine) is therefore no firm margin, and
  the layout's figures are the sign-off.
- Layout of the four-port variant inserts 5,480 hold buffers against 3,639 on the one-port variant.
  Where they sit was not examined.
- The port budgets count from a virtual clock 340 ps behind the ideal clock, one figure for both
  builds and both corners. The slow-corner trees reported by layout are 351 to 397 ps (one-port) and
  379 to 444 ps (four-port), and the fast-corner tree is about 200 ps, read from timing paths rather
  than measured in full, and not read again on the current layouts. At 380 ps the one-port layout missed hold at BC by 9.2 ps on outputs such as
  `s_rdata_o[49]`, so 340 ps was kept, and the inputs still take some hold buffers.
- The routed netlist is proved against the synthesized netlist whole, register by register, not
  unit by unit, because the floorplan removes the drivers of module outputs that nothing reads and
  the checker then refuses a routed unit alone.
- The level proofs start each kept module after four reset cycles at its own `rst_ni`, and take an
  x of the RTL as any value (`golden_x: dont_care`) where the RTL has one, which covers defaults that
  no arm leaves (49 such points in the write trackers, one in the four-port burst table). The reset
  synchronizer is proved on its own and is a box at the levels above. Why its second register had
  no partner in the earlier flat flow was not found.
- The register-file macro library has one corner only, and no DRC was run on the merged GDS beyond
  the router's own check.
- 32-byte writes to consecutive addresses on one ID reach 0.643 W beats per cycle against our
  floor of 0.90 for "near full rate" (`test_x1_merge` merge_rate_32_byte_writes, listed in
  `dv/known_failures.txt`). Each single-beat burst holds a write burst slot from AW to B, about 160
  cycles at a 60-cycle round trip and credit loop, and all 96 slots are busy, so the slot count
  sets the rate. 64-byte bursts at a 2-byte offset meet the floor (1.000 W beats per cycle). A merge
  into a tail other than the line the intake wrote last, when a row keeps old bytes, still reads the
  write buffer and takes six cycles, so two IDs writing 2-byte-offset bursts in turn reach 0.289 of
  32 bytes per cycle (a probe run of the same test, not part of `make test`).
- The least credits that the specification states for 0.45 lines per cycle are not sufficient on
  their own for 0.90 of 32 bytes per cycle. With exactly 29 credits per REQ class and 58 on DAT out
  at a 61-cycle credit loop, full-line writes on one ID sustain 0.889 on the one-port variant
  (`test_x1_perf` full_line_write_throughput_at_least_credits, which checks the specification's
  0.88). The four-port variant over four ports sustains 0.902 with the same credits.
- A flipped bit in the intake's copy of the tracker index of the line written last would merge
  bytes into the wrong line without a parity error, as for the other tracker-index registers (found
  by reasoning).
- After a write-ack with error status the home refuses the rest of that ordered domain until the
  link goes down (rule H11, a condition of use). The bridge shows this only as `FC_WACK_ERR`, not in
  `DOM_FAILED`, and software recovers by a flush and a reset. H11 is tested in every domain mode on
  both variants, always started by a write-ack error from the home model. No four-port refusal is
  started by a DAT out parity error (H10).
- After `FC_WLAST` a port drops every write until reset, also after a resume, as the specification
  states, because its W beats can no longer be paired with their bursts. `FC_WLAST` is found when a
  beat is paired with its place in the burst, so it can come more than 16 cycles after the W
  handshake when W runs ahead of AW.
- An arm written in the cycle after a flip is tested at the top level at points 10 and 12 on the
  one-port variant. At point 11 (write buffer) it rests on reasoning, because the write buffer is
  read only at commits, whose cycles the test cannot set. The four-port tie at points 9 and 10 is
  inferred from the pins once the home has answered everything, because the cycle in which a
  transfer enters the output buffer is not seen there.
- Four ports share one reorder-buffer read per cycle, so with three or four ports reading full
  lines each gets 0.667 or 0.500 beats per cycle (`test_x4_rdrate`). That is 32 bytes per cycle in
  all, the rate of DAT in, so it limits only the drain of data already in the buffer. On the
  four-port variant one ID loads a B response at most every second cycle.
- With the reset caps a port's weight cannot raise its share of full-line writes beyond what its 24
  write burst slots carry, about 0.15 lines per cycle. An urgent commit pick counts against the
  turn's port even when it serves another port (found by reasoning, not tested).
- The ordering watchdog does not check that a B waits for a write-line that has not yet left the
  bridge. It sees a line only when the line leaves, and lines that end unwritten never reach the
  fabric, so a burst's remaining lines cannot be counted at the boundaries it watches. After a
  forced end the write engine no longer reports write-acks to unknown slots as protocol faults, and
  a lost link is reported by the fabric port alone.
- After a forced end a burst's B waits until the write engine's REQ and DAT out queues hold no
  write-line or data beat at all, not only its own, so it can also wait for other bursts' lines.
  That wait ends when the fabric returns the credits, which the flush needs anyway. A waiting write
  tracker whose domain has failed outside a flush still waits for the tracker ahead of it (found by
  reasoning).
- The flush bound in the interface specification (Flush and safe state), with its terms for the
  commit pipeline's drain and for grants taken during the flush, was checked by a probe run outside
  `make test` on both variants (the same-line input with 2 to 48 bursts, ordered bursts with owned
  lines behind a held head, a merge into a waiting tracker at each cycle around the flush start,
  grants with and without error status near the forced end, a flush started by a fatal timeout, and
  260 random runs per variant with 1 to 32 acquire credits and limits of 0 to 200 cycles); no test
  in `make test` checks it, and no run reached the term for a release with a retry counted that is
  in the pipeline as the flush starts. A parked tracker's late grant holds the flush open until its
  tracker has ended, also a grant with error status, which sends nothing, so the 4,000-cycle flush
  needs the fabric's late grants in time as well as its credits.
- A design assertion that fires fails the test module on the simulator but not the test that drove
  it, and on Verilator it ends the run, so the module's later tests fail unrun. The seeds of
  flush_completes_while_link_is_down (`test_x1_link_loss`, `test_x4_link_loss`) were chosen among
  those that failed before the lost-link mend, so a change that only shifts timing could pass them.
- The four-port window-change test (`test_x4_config` window_change_on_one_port) starts the other
  ports' traffic only at `CMD.apply`, because port 0 then holds all 48 write trackers, and both
  window-change figures include the rest of the test's fixed grant delay.
- The write checker counts a line as written when a later line of its domain, merged into the same
  write-line, covers all of its bytes, and its order check skips a line that the home answered with
  error status, so only the directed tests catch a later line of that domain applied after it. The
  merge tests run on the one-port variant only, and they take a tracker's final attempt to start at
  its final get-ownership.
- Synthesis still flags reads of 48- and 96-entry arrays by 6- and 7-bit indexes. Each is in range
  by construction or carries an assertion that its index is below the depth when the value is used,
  and the assertions run in every simulation (see the synthesis notes below).
- The formal proofs run at the full 96 burst slots and 64 domains, because those sizes are package
  constants, and use only two domains and four lines. Ten of the thirteen properties are bounded (12
  to 30 cycles). The harness allows a failed-domain clear only while the engine is idle, lowers the
  flush only while no write tracker is busy, as the control unit does, and assumes a lost link stays
  down for at least 8 cycles, which was not checked against the link bring-up. `RETRY_MAX` is held
  still, so the retry bound is proved for a constant value only.
- `make formal` runs three SymbiYosys runs side by side (the write engine's nine tasks, the lock
  unit's eight and the scheduler's four), each with as many jobs as the machine has cores. A task's 900 s limit runs while it waits for a job, so on a machine with few cores the
  longest tasks (owner about 480 s and commit about 360 s on 8 cores) could time out. Separate runs
  per task were tried and raced on the tool's shared status database, so they were dropped. Yosys
  crashed (segmentation fault) while building the model of one lock unit task in each of two runs
  (lock_progress, then lock_live), and both passed when run again. The cause was not found.
  `dv/formal/run.sh` therefore runs a task that ends in ERROR once more on its own and counts only
  that second verdict, marking it in the summary. A FAIL is never run again.
- The Murphi models leave out grant errors and the failed domains that faults in the bridge cause,
  so R2 is checked there only through the home's H10 and H11 refusals. The four-port build of the
  write-engine unit testbench runs the commit pick's port turns with unequal weights but does not
  measure the ports' shares.
- Verilator 5.052 never counts an `if` arm or `case` item of a function that ends in a `return`, and
  folds a function without arguments to a constant. Those points are excluded in
  `dv/coverage_waivers.txt`. The unit testbenches run on Verilator from a zeroed start state, not
  from the random one they get on the simulator. On Verilator the one-port environment starts its
  clock high, so a random start could meet a clock edge before reset is applied.
- Injection points 11 and 12 have no pin transfer, so their bound is counted from the fabric event
  before the row read (the grant, or the DAT in beat that filled the row), which can only make the
  figure larger. Every fatal parity flip of the sweeps is followed by a reset.
- The specification does not say whether a window miss or an unsupported burst shape decides the
  answer to a burst that has both, nor what data a read of an unsupported shape returns. The bridge
  model accepts SLVERR or DECERR for the first and expects zero data with good parity for the
  second, and no test sends the first. Unsupported shapes are tested on the four-port variant only.

## Synthesis notes

Synthesis flags reads of arrays whose index is wider than the array. Each was dealt with as below,
and every assertion named runs in every simulation.

| Unit | Read | Remedy |
|---|---|---|
| write engine intake | merge tail flags by `e2_tail_q` | read through the one-hot candidate, so in range by construction; `a_cand_is_tail`, `a_tail_range` |
| write engine intake | tail tracker info by `e2_tail_q` | `a_tail_range` |
| write trackers | `info_q[acq_idx]`, `freed_o[wait_idx_q]` | `a_acq_idx_range`, `a_wait_idx_range` |
| commit stage | tracker flags by `pick_idx` | `a_pick_idx_range` |
| write engine | `info[done_idx]` | `a_done_idx_range` |
| burst table | slot state by `b_slot_q`, `sent_q[pred_q]`, `link_sent_q[key_tail_q]`, B observation by port | slot-indexed reads padded to 128 entries that read zero past slot 95; `a_b_slot_range`, `a_pred_range`, `a_key_tail_range`, `a_obs_port_range` |
| read trackers | `sel_q[prev_q]` | `a_prev_in_range` |
| read piece generator | piece, response, zero and slot by `stage_trk` | `a_stage_in_range` |
| FIFO | `mem_q[rd_ptr_q]` | `a_pointers_in_range` |
| reorder-buffer output | `s2_row_q[flip_bit_i]` | read only when the bit is below the row width |
| read engine | beat info and row by `read_port`, one-port build | index tied to 0; `a_read_port_in_range` |

## Home node

The home node `ckb_hn` is the directory home for one range of coherent memory. It serves up to 16
agents (four by default) over the links that the bridge's fabric port speaks, keeps the home copy
in memory behind an AXI4 master port, records every cached copy in an inclusive snoop filter,
serializes the transactions of each line, and runs hardware-queued locks. Its interface, messages,
registers and the rules it keeps toward agents are specified in `doc/hn_interface.rst`, its units
and pipelines in `doc/hn_design.rst`, and its review and model findings in `doc/design_review.rst`.
Its register header is `sw/include/ckb_hn_regs.h`. The ID register reads magic 0xCB20 and version
0x01.

```
 agent links           +-------------+ acquire +-----+  +-----------------+   +-----------------+
 REQ DAT SRSP -------->| agent ports |-------->| arb |->| transaction     |<->| snoop filter    |
 SNP RSP DAT <---------| credits,    | release |     |  | table: trackers,|   | 4 banks of 1RW  |
 link req/ack          | queues,     |-------->|     |  | write entries,  |   | RAM, 5 stages,  |
                       | parity      | lock    |     |  | CAM, chains     |   | walk            |
                       +------+------+-------->+--+--+  +---+--------+----+   +-----------------+
                              ^  write data       |         | reads  | writes
                              |  +----------------+--+   +--v--------v----+
                              +--| lock unit         |   | memory port    |<--> AXI4 master
                                 +-------------------+   | buffers        |
 APB --> registers        safety unit (fault log, containment, timeouts, injection)
```

### Features

- Agent links that mirror the bridge's fabric port wire for wire: two REQ credit classes, DAT in,
  snoop responses on their own credits, SNP, RSP and DAT out under the agent's credits, byte parity
  checked at every ingress and generated at every egress, and the four-phase link handshake.
- Read-once, read-shared, read-unique, get-ownership, write-line and release, with the outcome of
  every request in every directory state, owner waits (H5), PENDING and RETURNED handling, and the
  rules H1 to H11 kept toward every agent. Agents keep the rules A1 to A4.
- 32 request trackers, 4 eviction trackers and 32 write entries behind one line CAM, with per-line
  chains in admission order and one snoop flit per cycle. Per-agent caps on request trackers and
  write entries.
- Snoops and read data are picked only for agents whose port has room, so an agent that holds back
  its SNP, RSP or DAT out credits delays only itself once the caps share the trackers and write
  entries out. Its waiting snoops, its grants and read data that another request waits behind on
  their line or set, and waits for its release-class messages while its answers lack credits, end
  through the snoop response timeout.
- A snoop filter of 1,024 sets of 8 ways in four single-port RAM banks, one operation per cycle with
  a same-set hold and a release-class bypass, victim choice among the ways no request holds, and
  eviction by back-invalidation.
- Memory reads that wait for the earlier writes of their line, writes in application order on one
  write ID, write-acks in application order per agent, and data parity carried from pins to pins.
- Link-down of one agent (H8) with a walk that clears it from every entry in at most 8,240 cycles
  under full traffic, per-agent containment of untrusted agents, and a fatal stop on a memory write
  error.
- Hardware-queued locks, four nodes per agent, granted in the order the lock unit takes the lock
  messages (waiting ones in rotation by agent), with unlocks that never wait behind write-lines.
- Fault log, fault outputs and one-shot error injection at every channel and RAM read, as on the
  bridge, and an APB4 register file with counters.

### Measured results

| Figure | Target | Measured | Source |
|---|---|---|---|
| Get-ownership needing no snoop: REQ pins to grant on the RSP pins | 12 cycles | 11 cycles, 16 of 16 | `make test` (`test_hn_perf`) |
| Get-ownership invalidating every other agent: SNP flits | one per cycle | one per cycle | `make test` (`test_hn_perf`) |
| Lock-grant after a lock flit with no holder / after the holder's unlock flit, also with every write entry busy | 8 cycles | 7 / 7 / 7 | `make test` (`test_hn_lock`) |
| Single-bit parity fault at the pins of every agent and memory channel, and at every injection point, to the fault pins (the bits swept are listed under known issues) | 16 cycles | 4 to 11 | `make test` (`test_hn_sweep`, `test_hn_safety`) |
| One agent holding back its SNP credits with 12 snoops due to it: worst delay of the snoops to two other agents in the same burst, held / not held | the run without the hold, plus 4 cycles | 38 / 52 cycles | `make test` (`test_hn_credit_depth`) |
| One agent holding back its RSP credits with 40 write-acks waiting, write caps of 8: the bridge's write-ack after its write-line, held / not held | the run without the hold | 61 / 61 cycles | `make test` (`test_hn_credits`) |
| One agent holding back its DAT out credits in the middle of a line: read latency and rate of the other agents, held against not held | the run without the hold | equal | `make test` (`test_hn_credit_depth`) |
| Agent link-down to its acknowledge raised again, filter idle / other agents streaming on the walk's bank | 8,240 cycles plus drain | 1,032 / 8,155 | `make test` (`test_hn_review`) |
| First acknowledge after reset | after the reset walk, within 1,040 cycles | 1,031 cycles | `make test` (`test_hn_link`) |
| Setup slack at 575 MHz, slow corner, wires by fan-out / expected after layout | 0 ps | +28.0 / +177.0 ps | `make synth-hn` |
| Cells, registers, RAM macros and area after synthesis | | 255,513 cells, 53,278 registers, 44 macros, 59,297 um2 | `make synth-hn` |
| Full-line writes of the one-port bridge's RTL on agent 0, one ID, memory answering 40 cycles after each address: W channel after the first 200 lines, over 640 lines | 0.90 of 32 B/cycle | 1.000 | `make test` (`test_hn_sys_perf`) |
| Full-line reads, the same set-up: R channel | 0.90 of 32 B/cycle | 1.000 | `make test` (`test_hn_sys_perf`) |
| Link-down of an idle agent to its acknowledge raised again, the other three agents streaming through the bridge and CPUs (review case HN3) | 8,240 cycles | 7,964 | `make test` (`test_hn_sys_perf`) |
| Flush of the bridge under traffic with CPUs on the same lines, to the safe state | 4,000 cycles | 571 | `make test` (`test_hn_sys_links`) |
| Mutants (deliberate test bugs) of the home node's eight units, 31 rows | 30 faults, at most 2 waived | 29 killed, 2 waived | `make mutants` |
| Lines / branches reached, home node RTL, 11 points excluded | 90% / 90% | 99.5% / 98.8% | `make coverage` |
| RTL cover properties of the home node hit | all, or listed | 107 of 114, the others listed | `make coverage` |
| Lock unit properties at two agents / scheduler properties at three agents | all proved | 17 of 17, bounded at 10 to 14 cycles / 15 of 15: 13 unbounded, 2 bounded at 16 cycles | `make formal` |
| Message model / cycle model, states explored | no error, no deadlock | 2,077,993 / 6,203,764 | `make model` |

### Known issues

- The home node has not been laid out or checked for equivalence. `make synth-hn` shows hold at
  the fast corner before layout at -1.1 ps, which layout repairs on the bridge but was not run here.
  With wires by fan-out it meets setup by 28.0 ps, worst from an agent port's link state to the
  memory port's read pick (`u_mem/u_rd.pick_q`), then 64.8 ps in the transaction table and 124.7 ps
  in the lock unit. As on the bridge, these figures move by up to some 250 ps on paths whose logic
  did not change, so 28.0 ps is no firm margin.
- Seven of the home node's RTL cover properties are not reached by any test, and are listed with
  what was tried in `dv/coverage_waivers.txt`. Three of them (`c_rejoin`, `c_dato_no_credit`,
  `c_out_full`) look unreachable in the current RTL, which was not proven.
- The test environment applies two DAT in data flips queued for one agent to the same beat, which
  its reference model does not follow, so `test_hn_cover_faults` holds each flip until the one
  before it has acted. The test that reaches `c_drop_down` finds its cycles by offsets from the
  first memory read beat, which the pins cannot tie to the queue's head, and the one that reaches
  `c_merged` depends on the agent port's fault arbiter starting from reset.
- The every-bit sweeps take every bit of REQ on agent 0, of SRSP on agent 1 and of DAT in data on
  agent 2, and one bit of every byte (moving with the byte) of those channels on the other agents.
  Every header bit of DAT in, every bit of the memory R and B pins and every bit of each injection
  point are swept. The home checks headers at its egress but carries data parity through, so a flip
  at injection points 5 (data), 8 and 9 is reported by the agent or memory, not on the home's fault
  pins. Bits of the AW and AR point that have no AXI pin are seen by nobody. The write buffer's
  read is not visible at the pins, so its report time (0 to 4 cycles after the first W beat) is a
  lower bound only.
- The lock and scheduler proofs are bounded at 10 to 16 cycles (the scheduler's safety properties
  are unbounded), at two and three agents. Hand-ons among three agents, two link-downs in one
  cycle and the kept lock-grants of two agents at once are left to simulation (the lock unit's
  testbench binds the lock checker at four agents), and the lock unit drops without answer a
  message whose agent's link falls in the cycle after it was taken, which the interface
  specification allows but the lock section does not state.
- While a lock-grant is kept for an agent whose answer queue is full, no lock message of any agent
  is taken, so an agent that holds back its RSP credits after a hand-on stops the whole lock unit,
  as a nearly full answer queue does. A lock message whose REQ credit has already come back can
  still be decided after the removals of a link-down that began later. The lock checker's bounds
  for overlapping link-downs are proved at two agents and 14 cycles only, and the lock unit's
  testbench check of its ready output does not allow for kept lock-grants (found by reasoning).
- A given grant counts as held while its port has no RSP credit, whatever answers are queued ahead
  of it (found by reasoning).
- The timed waits on another agent's release-class messages run only while an answer to that agent
  waits for an RSP credit, and their count starts again whenever that stops. An agent that returns
  a credit now and then therefore bounds such a wait only by its credit rate, and a PENDING owner
  or an H5 requester that never sends its release-class message (or a write-line's data beats)
  while its answers find credits is never timed, since only the agent rules forbid that. A held
  answer also counts against a request waiting for a way of its set when its own tracker holds no
  way there, such as a read-once of a line without an entry (all found by reasoning).
- For one cycle after a `FAULT_STATUS` clear the bit reads 0 while `fault_irq_o` and
  `fault_fatal_o` are still high. A clear now takes effect at the edge that ends its access phase,
  so on both blocks the APB inputs reach the fault status registers, and on the home node the
  scheduler's cap checks, in the same cycle. The bridge's layout meets timing with these paths, and
  the home node was not laid out.
- At reset one agent may hold every request tracker and every write entry. The independence of the
  agents' credits holds only once `TRK_CAP` and `WR_CAP` share them out, and a cap of 0 also stops
  the agent's releases behind its write-lines.
- A snoop never overtakes read data at the home's pins, because a read's tracker ends only once its
  data has left, so the data half of review case HN2 cannot be reached from the pins and rule A1 is
  exercised there only by link latency the testbench does not model. The grant half, a snoop
  overtaking a grant that waits for an RSP credit, is reached (`test_hn_review`).
- The worst walk of the cycle model's finding C3 (a stream built to delay every forced slot) cannot
  be built from the pins, so the bound is measured on an ordinary stream on the walk's bank. The
  cycle model runs one set only, so its bank hold and walk bound are not exercised there.
- The reference model has no rules for memory write errors, so the two tests that cause one check
  fault codes, links and status directly.
- A release-class operation can wait at the snoop filter behind one held operation of the table's
  two-entry queue, for at most the set hold, the walk's reserve and one forced walk slot.
- A tracker whose set was full is retried on a retire in its set, on the end of an eviction and
  every 16 cycles, with no fairness against new admissions. A memory read also waits for write
  entries of its line that are admitted but not yet applied.
- Fault events can be lost in a storm: the safety unit keeps four waiting faults per source, the
  memory port one per internal source, and the agent port, transaction table and scheduler fold a
  repeat of a waiting fault into it, losing its index. Each loss sets `FAULT_FIRST` [30] and still
  sets the status bit of its code (`test_hn_fault_loss` for the memory port; the scheduler's case
  is not reached by a test). After a memory write error a B that fails its checks is reported
  without an entry index, and one that passes them is taken silently, because it may answer a
  write that was already on its way to the pins.
- A walk step that meets a snoop-filter parity error skips that set, so a down agent's bits can
  survive there. The fault is fatal.
- After a memory write error the writes already on their way to the pins still go out (at most one
  AW and the W beats of the writes before it), as the specification states.
- Each agent port holds about 7,400 registers, mostly its three inbound queues, so a 16-agent build
  holds about 119,000 in its ports.

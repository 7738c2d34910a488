# Caulker-IOB

Caulker-IOB is an I/O-coherence bridge between non-coherent AXI4 DMA masters and a directory-based
coherent fabric. It keeps 48 writes and 48 reads in flight, makes writes visible at the home in
AXI order per ordering domain, carries byte parity end to end, checks its own ordering with a
watchdog, and can be reconfigured or flushed to a safe state while traffic runs. The RTL is
hand-written SystemVerilog for one clock at 575 MHz in ASAP7.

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
  and four 128-bit ports with 16 IDs each (`ckb_iob_x4`) behind a weighted round-robin port
  arbiter with per-port QoS caps.
- INCR, WRAP and FIXED bursts with narrow, unaligned and zero-strobe beats, split into 64-byte lines.
- Four power-of-two address windows per port with translation by upper-bit replacement.
- Per-ID, per-port strict and relaxed ordering domains with 8-bit sequence numbers.
- Up to 48 lines acquiring ownership in parallel, snoop give-up with a retry bound, same-line merge.
- Read-once reads returned through a reorder buffer in AXI order per ID.
- Credit-based fabric port with two request classes, snoop responses on their own credits, and a
  four-phase link handshake.
- Odd byte parity from pin to pin, inbound and outbound header checks, RAM read checks, transaction
  timeouts, an ordering watchdog, error injection and a fault log.
- Shadow configuration applied per port under traffic, and a flush to a safe state.
- A C register header, `sw/include/ckb_iob_regs.h`.

The interface and register map are specified in `doc/interface.rst`. The design review and the
protocol model findings are in `doc/design_review.rst`.

## Building and testing

```
make lint test elab mutants
```

This is the command CI runs (`.ci/run`, which installs the Python packages of
`dv/requirements.txt` first). `make lint` runs Verilator and slang on both variants, `make test`
runs the unit testbenches, the Python model tests, the register header test and the cocotb
top-level tests of both variants on the simulator, `make elab` checks the elaborated design for
latches, loops and bad drivers, and `make mutants` runs the deliberate test bugs of
`dv/mutants/table.tsv` against the tests named there. A test that fails today stays in the suite and
is listed in `dv/known_failures.txt`, which does not fail the run.

`make coverage` measures line and branch coverage of the RTL on Verilator and checks the cover
points. The Verilator runs of `make test` count their hits as they go, so the target reuses them
while they are newer than every source and runs them again otherwise. It adds a Verilator run of
every unit testbench, whose hits count toward the same source lines. Each variant is measured over
the files of its own file list, from its own top-level runs and the unit runs, and must reach 90% of
its lines and of its branches. A branch is an arm of an `if`, a `case` item or an arm of `?:`.
The target also fails on a missing or unreadable coverage file and on a cover property or cocotb
cover bin that no run hit, unless `dv/coverage_waivers.txt` lists it. That file holds every
exclusion with its reason. The figures per unit are kept in `build/coverage/rtl.txt`, and the lines
and branches never reached in `build/coverage/x1/missed.txt` and `x4/missed.txt`.

`make synth` synthesizes both variants at the ASAP7 slow corner and times the netlists, and `make
model` runs the two Murphi protocol models. Neither is part of CI.
`make model` runs the two Murphi models under rumur and is not part of CI. The tools that run each
step, with their versions, are listed in `tools/README.rst`.

## Measured results

| Figure | Target | Measured | Source |
|---|---|---|---|
| Full-line writes, one ID, 60-cycle round trip and credit loop, one-port | 0.90 of 32 B/cycle | 0.915 | `make test` (`test_x1_perf`) |
| The same over four ports / two ports, four-port | 0.90 of 32 B/cycle | 0.879 / 0.896 | `make test` (`test_x4_perf`) |
| Window change with 48 writes issued on the port, one-port / four-port | 2,000 cycles | 200 / 419 | `make test` (`test_x1_config`, `test_x4_config`) |
| Flush under traffic to the safe state, one-port / four-port | 4,000 cycles | 91 / 93 | `make test` (`test_x1_config`, `test_x4_reset`) |
| Injected single-bit fault to the fault pins, every injection point | 16 cycles | 2 to 4 | `make test` (`test_x1_inject`) |
| Snoop to snoop-response | 6 cycles | met in every checked case | `make test` (`test_x1_fabric`) |
| Setup slack at 575 MHz, slow corner, netlist with wires by fan-out, one-port / four-port | 0 ps | -6.1 / +62.9 ps | `make synth` |
| Setup slack, synthesis estimate after layout, one-port / four-port | 0 ps | +213 / +228 ps | `make synth` |
| Hold slack, fast corner, before placement | 0 ps | -1.5 ps (288 macro data pins) | `make synth` |
| Cells and area, one-port / four-port | | 218,242 cells, 34,378 um2 / 314,956 cells, 48,930 um2 | `make synth` |
| Mutants killed (deliberate test bugs) | 30, at most 2 waived | 28, 2 waived as equivalent | `make mutants` |
| Lines / branches reached, one-port RTL, 30 points excluded | 90% / 90% | 99.7% / 98.7% | `make coverage` |
| Lines / branches reached, four-port RTL, 20 points excluded | 90% / 90% | 99.7% / 98.8% | `make coverage` |
| Cover properties / cocotb cover bins hit | all, or listed | 18 of 18 / all but fault code 18 | `make coverage` |
| Message model / cycle model, states explored | no error, no deadlock | 1,278,837 / 687,040 | `make model` |

One 128-bit port carries at most 16 bytes per cycle, half of the fabric's rate, so the four-port
figure is measured over two or more ports. Layout (`make pnr`), the equivalence check of a netlist and
gate-level simulation have not been run.

## Known issues

Each line is a target missed, a test that fails, a step not yet built or run, or a weakness found
by reasoning or a probe.

- Full-line write throughput on the four-port variant is 0.879 of 32 bytes per cycle over four
  ports and 0.896 over two, against 0.90 (`test_x4_perf`, listed in `dv/known_failures.txt`). The
  commit pick favours some ports, so the ports finish up to 245 cycles apart.
- The one-port netlist misses setup by 6.1 ps at 9 endpoints (commit stage to the failed-domain
  tags of the ordering tracker) with wires estimated by fan-out (`make synth`). The synthesis
  estimate after layout passes by 213 ps, and an earlier state of the write engine met by 91.1 ps.
  The four-port cell count and area come from a run before the last write-engine change, which
  added 96 flops.
- Hold at the fast corner misses by 1.5 ps before placement on the reorder buffer macro's data pins.
  Layout, which inserts hold buffers, has not been run.
- Layout (`make pnr`), the equivalence check of a netlist against the RTL and gate-level simulation
  are not built yet.
- The SymbiYosys proofs at four trackers (`make formal`) are not built yet. The Murphi models cover the protocol and the write engine's pipeline
  only, and leave out what `doc/design_review.rst` lists.
- Synthesis flags 29 reads of 48- and 96-entry arrays by 6- and 7-bit indexes. Whether every index
  stays in range has not been checked, so the netlist and the simulation may differ there.
- Four ports share one reorder-buffer read per cycle, so with three or four ports reading full lines
  each gets 0.5 to 0.67 beats per cycle.
- On the four-port variant one ID loads a B response at most every second cycle.
- The ordering watchdog does not check that an older burst merged into a newer burst's line waits
  for that line's write-ack, because no write-line carries the older slot.
- After a forced end the write engine no longer reports write-acks to unknown slots as protocol
  faults, and a lost link is reported by both the fabric port and the write engine.
- A flipped mask bit inside the write buffer and the limit of 127 write-lines awaiting their
  write-ack are covered by assertions and by design, but no test reaches them yet.
- The write checker counts a line as written when a later line of its domain, merged into the same
  write-line, covers all of its bytes, even if the earlier line itself was never written.
- WLAST is not checked against LEN, so a master whose WLAST disagrees with LEN is not flagged.
- Fault code 18 (`FC_R_DATA_PAR`) is never raised, because no RTL checks R data parity at the pins,
  so its cover bin stays empty (`make coverage`).
- Verilator 5.052 never counts an `if` arm or `case` item of a function that ends in a `return`, and
  it folds a function without arguments to a constant. The points of this kind are excluded in
  `dv/coverage_waivers.txt` and have no line or branch figure.
- The unit testbenches run on Verilator for coverage from a zeroed start state, not from the random
  one they get on the simulator.
- `make coverage` took 20 minutes with two jobs on a shared, heavily loaded machine, of which the
  Verilator builds of the unit testbenches took 17. Its time on eight free cores has not been
  measured.
- The core assertion that no port accepts during reset can fire at the first edge on Verilator when
  the reset synchronizer starts low. The four-port environment sets the synchronizer first.

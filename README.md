# Inconnu-TSN

Inconnu-TSN is a 14-port Ethernet switch IP for Ethernet-APL field switches: twelve 10 Mb/s
spur ports on MII, two 1 Gb/s trunk ports on GMII, and a host port reached over a 32-bit APB
slave. All switching runs on one 400 MHz core clock behind gray-coded FIFOs on every line
clock. The RTL is Verilog-2005, and the testbench is SystemVerilog under Verilator with a C
reference model.

```
           line port (x14)                                             line port (x14)
  MII/ ──► FIFO ► codec ► merge ─┬─ eMAC ──► express   ┌─────────┐   ┌► express reader ─┐
  GMII             sublayer      └─ pMAC ─► reassembly │ shared  │   │                  ├► merge ► MII/
                                      ──► preemptable  │ buffer  ├───┤                  │  GMII
  APB ──► host port ──────────────────────► writers ──►│ 192 KiB │   └► preemptable ────┘
                                              │        └────▲────┘      reader
                                              ▼             │             ▲
                 header pipeline: parse, R-TAG, stream id,  │ queues,     │ Qbv gates, CBS,
                 VLAN table, FDB lookup                     │ admission   │ hold (scheduler)
                                              │             │
                                              ▼             │
                 frame-end pipeline: drops, Qci filter, gate and meter,
                 admission, FRER recovery or generation, enqueue

  APB ──► registers, counters, tables, gate lists, PTP clock, timestamps ──► irq, 1PPS, time bus
```

## What works

- Twelve MII spur ports and two GMII trunk ports with preamble and SFD handling, FCS check
  and generation, length checks, and the 12-byte gap. Spurs have a jabber guard and a transmit
  watchdog, each restored only by a counted re-enable, and a receive timeout that ends a frame
  whose clock stopped.
- Frame preemption on every line port in both directions: the Clause 99 merge sublayer at
  nibble granularity on MII and byte granularity on GMII, with SMD-E, SMD-S and SMD-C, frame and
  fragment counts, mCRC, `addFragSize`, verify and respond, hold and release, a second ingress
  writer and egress reader per line port, and per-port reassembly that drops and counts every
  lost, reordered or damaged fragment.
- A shared buffer of 1,536 cells of 128 bytes in twelve banks of ASAP7 SRAM macros, with a
  cell allocator, 2,048 queue descriptors, eight queues per port, multicast by reference count,
  and admission by class, queue, free cells, descriptors and `QUEUE_MAX_SDU`.
- A header pipeline that parses VLAN tags, PCP, PTP frames and the R-TAG, 128-entry stream
  identification (null and source-MAC/VLAN), a 4,096-entry VLAN table and a 2,048-entry
  four-way hashed FDB with learning after the frame has passed its checks, aging, static and
  multicast entries and software commands.
- IEEE 802.1Qbv gates on every port with double-buffered 64-entry lists swapped exactly at the
  base time, a fit check, hold ahead of SetAndHoldMAC and of every close of a preemptable class,
  and credit-based shapers per class. The tests run them on spurs and trunks. On the host port
  only the rule that it counts no overrun is tested, and its shapers are not.
- Per-stream filtering and policing (128 filters, 16 stream gates, 64 two-rate meters) and
  frame replication and elimination (128 generators, 128 vector recovery functions with a
  history of up to 32, reset timeout, latent-error detection), with R-TAG insertion and removal
  on egress.
- SFD timestamps on every line port, compensated for the synchronizer and each port's PHY
  latency, delivered with extracted frames and, for injected frames, through a transmit
  timestamp FIFO.
- The APB register file with one interrupt line, per-port counters of every drop reason and of
  the merge sublayer, frame injection and extraction through the host port, and a PTP clock
  with rate trim, offset, 1PPS and a time bus.
- A reset of each clock domain alone, with the rules of the interface specification.

In the last CI rehearsal on the present design, 83 of the 84 tests of `make test` passed on
seed 1. The other, `unit-meter`, did not build, because its testbench lacked the meter count
that the shared Qci bench had come to read. With that mended it passed, and coverage, formal and
mutants were run in the same folder. The known issues, among them the weaknesses found by
reading that no test drives, are listed in `doc/verification.rst`.

## Measured results

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Express 64-byte frame, trunk to idle spur, last ingress byte to first egress byte | 2 us | 1.442 us | `make test` (`top-latency`) |
| Express frame's wait for a spur's wire behind a preemptable frame, `addFragSize` 0, directed worst case | 125 us | 116.6 us (145.7 byte times) | `make test` (`unit-merge`) |
| The same on a trunk | none stated | 1.169 us (146.1 byte times) | `make test` (`unit-merge`) |
| Express frame under saturating 1,522-byte preemptable traffic, last ingress byte to SMD-E on the spur, random and directed worst phases | 125 us | 113.7 us (seed 1) | `make test` (`top-blocking`) |
| The same on a trunk | none stated | 1.211 us (seed 1) | `make test` (`top-blocking`) |
| Timestamp error after compensation, 8 spur and 3 trunk lanes | 1 core cycle | 0.715 core cycles | `make test` (`unit-ts`) |
| Timestamp error, every spur and trunk at the top level | 1 core cycle | 0.621 core cycles (seed 1) | `make test` (`top-timestamps`) |
| FRER, two trunk paths skewed by up to 30 numbers | every number exactly once | 0 duplicates and 0 losses (66 numbers, seed 1); the two further parts of `make regress` were not run on the present design | `make test` (`top-frer_replication_1`) |
| RTL lines hit, unit testbenches and, for the one file only `tb_top` builds with points, the top-level tests | 90 % | 99.2 % (5,952 of 5,999); 6 files, the top level among them, hold only instances and continuous assignments and have no line points | `make coverage` |
| RTL branches taken, the same runs | 90 % | 98.3 % (2,821 of 2,871) | `make coverage` |
| Cover points of the test plan hit, every unit and top-level test | all 49 | 49 of 49 | `make coverage` |
| CI run, `.ci/run` from a clean clone with an empty HOME | about 30 minutes on 8 cores, and about 200 minutes of CPU time | missed: the newest run passed in 127 minutes and 309 CPU minutes at four jobs beside layout runs on four to eight threads; an earlier one took about 240 CPU minutes; the wall time of a whole run at eight jobs on an idle machine was not measured | `.ci/run` with `/usr/bin/time`, see the verification plan |
| Core clock, worst setup slack of each of 14 core units synthesized alone at the slow corner (ideal clock, no placement, 30 % of the cycle outside the unit's ports) | 400 MHz | met by every unit: worst +0.40 ns (`icn_fe`, port to port), worst register to register +1.22 ns (`icn_time`); see the synthesis README | `make synth-units` |
| Core clock, worst setup slack at the slow corner after full-size synthesis, before placement (ideal clocks, fanout trees of `BUFx4` above 24 loads) | 400 MHz | met: +1.33 ns, no failing endpoint; worst path inside the Qci gate engine, 13 cells. Every bounded clock crossing met, the tightest the timestamp pointers with +355 ps of their 500 ps | `make synth` |
| Cells after full-size synthesis | none stated | 1,389,664 (210,661 of them flops), 338,326 um2 with the macros; per unit in the synthesis README | `make synth` |
| RAM macros after full-size synthesis | none stated | 40 `fakeram7_2048x39` and 42 `fakeregfile_128x64`, 145,712 um2 | `make synth` |
| Layout of the four-spur, one-trunk build, unit by unit (see the synthesis README) | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | missed: `icn_bqm` fails in global routing (15,258 overflowing resources, all near its 7,197 pins at the die edge). The other 22 units pass, among them the time stamper (47,483 cells, +691 ps setup and +30 ps hold at WC) and the spur port (its clock crossings +430 ps at WC) on the present flow, and the spur scheduler (49,649 cells, +442 ps and +58 ps) on an earlier flow; 14 units were not laid out again after the last flow change. The top-level wiring between units is not laid out | `make pnr` |
| Layout build's netlist from X in Icarus: control outputs known after reset, ID read, a frame from trunk 0 flooded and started on all four spurs | pass | pass on the design before the fixes of the later review cases (659,540 cells, 16.3 us simulated in 996 CPU seconds); not run again on the present design | `make synth-layout`, `make gate GATE_CONFIG=layout` |

The top-level figures are printed by `make test` (`blocking_spur_ns`, `timestamp_worst_cycles`,
`frer_duplicates`, `frer_losses`). A test that fails is listed with its reason in
`dv/tests/known_issues.txt` and in the known-issues list of `doc/verification.rst`.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, clocks, frame rules, forwarding, resets, register map |
| `doc/microarchitecture.rst` | units and the interfaces between them |
| `doc/verification.rst` | reference model, unit and top-level tests, model checking, formal proofs, planted faults, coverage, known issues |
| `doc/design_review.rst` | review cases, later faults of the fit check and faults found by the formal proofs, with their fixes and the tests or proofs that cover them |
| `syn/README.md` | synthesis, timing constraints, layout and the gate-level check |
| `sw/icn_switch_regs.h` | register header for software |

## Running the tests

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test coverage formal mutants
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size build and on the layout configuration (4 spurs, 1 trunk), with every waiver and its reason in `rtl/lint.vlt` and `rtl/lint_layout.vlt` |
| `make elab` | Yosys reads the design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | the reference model's own test, the register header check, every unit testbench, the clock-crossing FIFO started from X in Icarus, and every top-level test, ending with `N passed, N failed` |
| `make formal` | SymbiYosys proofs, each with a cover run: reassembly at two ports (fragment-count order, nothing lost or duplicated), the clock-crossing FIFO with both clocks free and resets at any moment (order, no loss or duplication, reset episodes), packet-buffer ownership, FRER recovery exactly once, and the wait bounds of the round-robin arbiter, the frame-end event arbitration and the buffer manager's two picks; the verification plan gives each property, its depth and run time |
| `make coverage` | line and branch coverage of the RTL from the unit testbenches, and the hits of the test plan's cover points from every test, out of the data `make test` leaves, with every exclusion and its reason in `dv/coverage/exclusions.txt` |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the tree, and the equivalence proofs of `dv/mutants/equiv` |
| `make model` | the Murphi models of the merge link and the FRER pipeline (outside CI) |
| `make regress` | the longer runs outside CI: two more FRER replication parts on their own seeds and the FRER unit test with 600 replication runs |
| `make synth`, `make synth-layout`, `make pnr`, `make gate` | synthesis and timing, synthesis of the layout build, layout of the layout build unit by unit, and the gate-level reset check (outside CI; `GATE_CONFIG=layout` checks the netlist of `make synth-layout`) |
| `make synth-units` | synthesis and timing of the core units one at a time (outside CI) |

The tools are Verilator 5.052, slang, Yosys 0.69 with its slang frontend, Icarus Verilog 13,
Python 3 with scapy, tshark and zlib, and for the flow targets OpenROAD-flow-scripts with the
ASAP7 platform. `.ci/run` installs the Debian packages (`tshark`, `zlib1g-dev`, `python3-scapy`,
`ccache`) and expects the EDA tools (Verilator, slang, Yosys, SymbiYosys, Icarus Verilog) on the
path. Testbench C++ goes
through ccache when it is installed, with the cache in the build folder, and the tree copies of
`make mutants` compile from that cache. scapy comes from Debian's `python3-scapy`.

# Inconnu-TSN

Inconnu-TSN is a 14-port Ethernet switch IP for Ethernet-APL field switches: twelve 10 Mb/s
spur ports on MII, two 1 Gb/s trunk ports on GMII, and a host port reached over a 32-bit APB
slave. All switching runs on one 400 MHz core clock behind gray-coded FIFOs on every line
clock. The RTL is Verilog-2005, and the testbench is SystemVerilog under Verilator with a C
reference model.

```
   MII x12 ──► spur port ─┐                               ┌─► spur port ──► MII x12
  GMII x2  ──► trunk port ┤   ingress     ┌──────────┐    │   egress
      APB  ──► host port ─┴─► writers ───►│  shared  │────┴─► readers, editors, schedulers
                               │          │  buffer  │
                               ▼          │ 192 KiB  │
                       header pipeline    └────▲─────┘
                       (parse, VLAN, FDB)      │
                               │               │ queues, admission
                               ▼               │
                        frame-end pipeline ────┘
                   (drop, learn, admit, enqueue)

   APB ──► registers, counters, FDB and VLAN commands, PTP clock ──► irq, 1PPS, time bus
```

## What works

- Twelve MII spur ports and two GMII trunk ports with preamble and SFD handling, FCS check
  and generation, length checks, and the 12-byte gap. Spurs have a jabber guard, a receive
  timeout and a transmit watchdog, each restored only by a counted re-enable.
- A shared buffer of 1,536 cells of 128 bytes in twelve banks of ASAP7 SRAM macros, with a
  cell allocator, 2,048 queue descriptors, eight strict-priority queues per port, multicast by
  reference count, and admission by class, queue, free cells and descriptors.
- A header pipeline that parses VLAN tags, PCP and PTP frames, a 4,096-entry VLAN table and a
  2,048-entry four-way hashed FDB with learning after the frame has passed its checks, aging,
  static and multicast entries and software commands.
- Egress VLAN tag insertion and removal with a new FCS, and the choice of the next frame made
  when the transmitter is about to be free.
- The APB register file with one interrupt line, per-port counters of every drop reason, frame
  injection and extraction through the host port, and a PTP clock with rate trim, offset, 1PPS
  and a time bus.
- A reset of each clock domain alone, with the rules of the interface specification.

Frame preemption, Qbv gates, credit-based shapers, FRER, Qci, stream identification and
timestamping are not built yet. Until they are, every class is express and every gate open.
The full list of known issues is in `doc/verification.rst`.

## Measured results

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Express 64-byte frame, trunk to idle spur, last ingress byte to first egress byte | 2 us | 1.346 us | `make test` (`top-latency`) |
| Core clock, worst setup slack at the slow corner after synthesis, before placement | 400 MHz | +1.35 ns | `make synth` |
| Blocking, replication and timestamp targets | 125 us, exactly once, 1 cycle | not measured, units not built | |

The synthesis figure uses ideal clocks and wires. The layout of the 4-spur, 1-trunk
configuration (`make pnr`) has run through placement with +0.21 ns of setup slack, and has not
yet been taken through routing.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, clocks, frame rules, forwarding, resets, register map |
| `doc/microarchitecture.rst` | units and the interfaces between them |
| `doc/verification.rst` | test plan, model checking, known issues |
| `doc/design_review.rst` | review cases, their fixes and the tests that cover them |
| `syn/README.md` | synthesis, timing constraints, layout and the gate-level check |
| `sw/icn_switch_regs.h` | register header for software |

## Running the tests

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test mutants
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size build and on the layout configuration (4 spurs, 1 trunk), with every waiver and its reason in `rtl/lint.vlt` and `rtl/lint_layout.vlt` |
| `make elab` | Yosys reads the design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | the reference model's own test, the register header check, every unit testbench and every top-level test, ending with `N passed, N failed` |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the tree, and the equivalence proofs of `dv/mutants/equiv` |
| `make model` | the Murphi models of the merge link and the FRER pipeline (outside CI) |
| `make synth`, `make pnr`, `make gate` | synthesis and timing, layout, and the gate-level reset check (outside CI) |

The tools are Verilator 5.052, slang, Yosys 0.69 with its slang frontend, Python 3 with scapy,
tshark and zlib, and for the flow targets OpenROAD-flow-scripts with the ASAP7 platform.
`.ci/run` installs the Debian packages (`tshark`, `zlib1g-dev`, `python3-scapy`) and expects
the EDA tools on the path. scapy comes from Debian's `python3-scapy`.

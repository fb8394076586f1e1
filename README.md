# Inconnu-TSN

Inconnu-TSN is a 14-port time-sensitive Ethernet switch for Ethernet-APL field switches: twelve
10 Mb/s spur ports on MII, two 1 Gb/s trunk ports on GMII, and a host port reached over a 32-bit
APB slave. All switching runs on one 400 MHz core clock behind gray-coded FIFOs on every line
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

## Features

The status of each feature is kept in `doc/verification.rst`, with its tests and the list of
known issues.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, clocks, frame rules, forwarding, resets, register map |
| `doc/microarchitecture.rst` | units and the interfaces between them |
| `doc/verification.rst` | test plan, results, known issues |
| `doc/design_review.rst` | review cases, their fixes and the tests that cover them |
| `sw/icn_switch_regs.h` | register header for software |

## Running the tests

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on the full-size build and on the layout
configuration (4 spurs, 1 trunk). `make elab` reads the design into Yosys and fails on latches,
combinational loops, undriven or multiply driven nets. `make test` runs every unit testbench and
every top-level test and ends with a line `N passed, N failed`. `make mutants` runs the planted
faults of `dv/mutants/mutants.tsv`.

The tools are Verilator 5.052, slang, Yosys 0.69, Python 3 with scapy, tshark and zlib.
`.ci/run` installs the Debian packages (`tshark`, `zlib1g-dev`, `python3-scapy`) and expects the
EDA tools on the path.

# Synthesis and layout

The switch is built with OpenROAD-flow-scripts on the ASAP7 PDK, with the core clock at
400 MHz. We synthesize the full-size switch (12 spurs, 2 trunks) to check timing at the slow
corner, and we lay out a smaller configuration (4 spurs, 1 trunk) with smaller tables, whose
parameters are listed in `syn/layout_params`, one unit at a time. Both builds read the same
`syn/config.mk` and `syn/constraint.sdc`, and `FLOW_HOME` must point to the flow folder of
OpenROAD-flow-scripts.

| Command | What it does | Output |
| --- | --- | --- |
| `make synth` | full-size synthesis, then slow-corner timing with OpenSTA | `build/synth` |
| `make synth-sta` | timing again on the last netlist | `build/synth/sta` |
| `make synth-layout` | synthesis of the layout build alone, for `make gate` | `build/synth-layout` |
| `make pnr` | layout of the layout build unit by unit, each to its final GDS (hours, never in CI) | `build/pnr` |
| `make synth-units` | synthesis and slow-corner timing of each core unit alone (minutes per unit) | `build/synth-units` |
| `make gate` | gate-level reset and flood check in Icarus Verilog, of the `make synth` netlist or with `GATE_CONFIG=layout` of the `make synth-layout` netlist | `build/gate-full`, `build/gate-layout` |

Every flow first copies `rtl/` and `syn/` into its build folder and runs on that copy, so
RTL edits made during a run do not reach it. The flow reads `rtl/icn_switch.f` and never
`rtl/sim_models.f`. The RAM wrappers instantiate the macros by name and the flow takes the
macros from their Liberty and LEF views. A file added to the RTL must be added to
`rtl/icn_switch.f` before synthesis can see it.

## Clocks

Each spur and trunk has its own receive and transmit clock, so the SDC creates one clock per
port bit. The layout build simply has fewer of them.

| Clock | Port | Period |
| --- | --- | --- |
| `clk_core` | `clk_core` | 2.5 ns |
| `mii_rx_clk_N`, `mii_tx_clk_N` | `mii_rx_clk[N]`, `mii_tx_clk[N]` | 400 ns |
| `gmii_rx_clk_N`, `gmii_tx_clk_N` | `gmii_rx_clk[N]`, `gmii_tx_clk[N]` | 8 ns |
| `gmii_gtx_clk_N` | `gmii_gtx_clk[N]`, generated from `gmii_tx_clk[N]` | 8 ns |

## Port constraints

All values are at the block pins. The line-side numbers come from the MII and GMII timing
at the MAC, and the APB and time outputs get 30% of the core cycle outside the block.

| Ports | Clock | Max | Min |
| --- | --- | --- | --- |
| APB inputs | `clk_core` | input 750 ps | input 50 ps |
| `apb_prdata`, `apb_pready`, `apb_pslverr`, `irq`, `ptp_*` | `clk_core` | output 750 ps | output 0 |
| `mii_rxd`, `mii_rx_dv`, `mii_rx_er` | `mii_rx_clk_N` | input 390 ns | input 10 ns |
| `mii_txd`, `mii_tx_en`, `mii_tx_er` | `mii_tx_clk_N` | output 375 ns | output 0 |
| `gmii_rxd`, `gmii_rx_dv`, `gmii_rx_er` | `gmii_rx_clk_N` | input 6 ns | input 0 |
| `gmii_txd`, `gmii_tx_en`, `gmii_tx_er` | `gmii_gtx_clk_N` | output 2.5 ns | output -0.5 ns |
| `rst_core_n` | `clk_core` | input 1 ns | input 0 |
| `rst_spur_rx_n`, `rst_spur_tx_n` | own line clock | input 10 ns | input 0 |
| `rst_trunk_rx_n`, `rst_trunk_tx_n` | own line clock | input 1 ns | input 0 |

Clock ports carry no input or output delay, so OpenSTA lists `gmii_gtx_clk` as an
unconstrained output. This is expected.

## Timing exceptions

Each exception has its reason written next to it in the SDC as well.

Every reset port is a false path. The ports are asynchronous and reach only the clear pins
of `icn_reset_sync`, whose release is retimed to its own clock. The synchronized resets are
timed as usual (recovery and removal).

The line clocks are asynchronous to each other, and no path joins two of them, so every path
from one line clock to another is a false path.

A line clock and `clk_core` meet only inside a port unit: in its two `icn_cdc_fifo`, whose gray
pointers and handshake words are caught by `icn_sync` flop chains, and in the transmit line
half's underrun bit, which the core synchronizes, and its kill from the core, which clears the
line half's reset synchronizer. These paths are timed rather than cut. Each has a maximum delay
from the launching flop to the capturing flop, taken without the clock trees
(`set_max_delay -ignore_clock_latency`, OpenSTA's form of `-datapath_only`), and hold is not
checked across. OpenSTA lets an asynchronous clock group or a false path between two clocks
override a max delay on the same paths, so the line clocks and `clk_core` are in no clock
group, and the false paths between them are for hold only. A new crossing anywhere else is
bounded in the same way, but it must still go through one of these FIFOs.

| Paths | Bound | Reason |
| --- | --- | --- |
| receive write pointer into the core (`u_rx_fifo.u_rd_ptr_sync`), transmit read pointer into the core (`u_tx_fifo.u_wr_ptr_sync`) | 500 ps, clock trees counted | these pointers time the port's timestamps (see below) |
| receive read pointer into the line half (`u_rx_fifo.u_wr_ptr_sync`), transmit write pointer into the line half (`u_tx_fifo.u_rd_ptr_sync`) | 2.5 ns | the core moves these pointers on back-to-back edges, and a gray sample is the old or the new value only while its bits arrive within one period of the writing clock of each other |
| handshake words (`u_rd_ctl_sync`, `u_wr_ctl_sync`), both ways | 2.5 ns | a word whose bits change together is then sampled mixed on one edge at most, where one period of a line clock (8 or 400 ns) would let the core sample it mixed many times |
| storage (`fifo_mem_q`) into the core's receive entry register and into the transmit line half's outputs | 2.5 ns | the reader takes an entry two of its own edges after its first stage took the pointer that shows it, so at least 5 ns after the write |
| every other path between a line clock and `clk_core` (the underrun bit and the kill) | 2.5 ns | one core cycle, as above |

The timestamp unit takes the pointer's path into the first synchronizer stage as zero. Its
budget (microarchitecture, "Capture and compensation") spends about 1.8 ns of the 2.5 ns that
the interface specification allows on synchronizer phase, the metastability window and
rounding, so every picosecond on that path moves every timestamp of the port by as much, and
only 0.7 ns is left. We allow 500 ps of it. This bound counts the clock trees, because the
timestamp point is the line clock at the pin while the capture happens at the first stage's
clock pin. The line clock's insertion delay is therefore added to the path and the core
clock's is taken off. A core clock tree that is longer than the line clock's tree plus the
path moves the timestamps early instead, by the difference, and nothing bounds that side. The pointer bound
names the synchronizer flops, so it takes precedence over the bound between the clocks.

Synthesis flattens `icn_cdc_fifo` and `icn_sync` into the port unit, so their flops keep names
such as `u_rx_fifo.u_rd_ptr_sync.sync_stage_q[4]` in a port unit and
`g_spur[0].g_on.u_port.u_rx_fifo.u_rd_ptr_sync.sync_stage_q[4]` in the flat netlist of
`make synth`. The SDC and the reports find them by patterns such as `*u_rx_fifo.u_rd_ptr_sync.*`,
with `-quiet`, so a unit without FIFOs gets no pointer bound and no error. The other clock
reaches only the first stage of a chain, so the whole chain can stand as the end of a path.

`syn/crossings.tcl` sorts the bounded paths into groups for the reports. `make synth` writes
each group's endpoints and worst slack at the slow corner to `crossing_paths.txt` and stops
with an error when a group has no endpoint or one not timed against a max delay. The layout
summary writes the same for WC and BC, and `syn/pnr_report.py` fails a unit whose module holds
an `icn_cdc_fifo` when a group is missing at either corner, has such an endpoint, or has
negative slack.

| Group | Paths |
| --- | --- |
| `rx_stamp_pointer` | line clock to `u_rx_fifo.u_rd_ptr_sync` |
| `tx_stamp_pointer` | line clock to `u_tx_fifo.u_wr_ptr_sync` |
| `rx_read_pointer` | `clk_core` to `u_rx_fifo.u_wr_ptr_sync` |
| `tx_write_pointer` | `clk_core` to `u_tx_fifo.u_rd_ptr_sync` |
| `handshake` | the four `*_ctl_sync` chains, each from the other clock |
| `rx_storage` | `u_rx_fifo.fifo_mem_q` to `clk_core` |
| `tx_storage` | `u_tx_fifo.fifo_mem_q` to the line clocks |
| `all` | every path between a line clock and `clk_core`, both ways |

These slacks are from the port units' netlists after the flow's synthesis (`ICN_UNIT` set, no
placement, ideal clocks), timed with OpenSTA at both corners. The layout has not yet been run
with these bounds. Slacks are in ps.

| Group | `icn_spur_port` WC | BC | `icn_trunk_port` WC | BC |
| --- | --- | --- | --- | --- |
| `rx_stamp_pointer` (4 and 5 endpoints) | +356.4 | +436.2 | +356.2 | +436.2 |
| `tx_stamp_pointer` (4 and 5 endpoints) | +357.7 | +436.8 | +355.0 | +435.7 |
| `rx_read_pointer` (4 and 5 endpoints) | +2,357.7 | +2,436.8 | +2,355.0 | +2,435.7 |
| `tx_write_pointer` (4 and 5 endpoints) | +2,351.7 | +2,434.4 | +2,353.1 | +2,435.0 |
| `handshake` (20 and 20 endpoints) | +2,262.0 | +2,391.2 | +2,293.9 | +2,405.5 |
| `rx_storage` (6 and 10 endpoints) | +2,204.8 | +2,365.0 | +2,164.1 | +2,347.3 |
| `tx_storage` (8 and 12 endpoints) | +2,137.6 | +2,331.4 | +2,101.1 | +2,316.1 |
| `all` (53 and 65 endpoints) | +356.4 | +436.2 | +355.0 | +435.7 |

## Timing reports

`make synth` writes these files to `build/synth/sta`. Slacks are in ps at the slow corner
(SS, 0.63 V, 100 C) with ideal clocks and no wire load.

| File | Contents |
| --- | --- |
| `clock_slack.txt` | worst setup slack, total negative slack and failing endpoints per clock |
| `worst_paths.txt` | the 20 worst endpoints with slack, logic depth, unit and clock |
| `worst_paths_by_unit.txt` | the same paths grouped by the unit that captures them |
| `failing_by_module.txt` | failing endpoints counted per module |
| `high_fanout_nets.txt` | nets that were given a buffer tree before timing |
| `worst_paths_full.txt` | full OpenSTA reports of the worst paths |
| `check_setup.txt` | unclocked registers, unconstrained endpoints, loops |
| `area_by_unit.txt` | cells, flops and area of each child unit of `icn_switch`, every instance summed |
| `area_by_module.txt` | the same for the innermost unit of every cell |
| `macros.txt` | RAM macros by kind, with their area |
| `crossing_paths.txt` | endpoints and worst slack of each group of bounded clock-crossing paths (see "Timing exceptions") |

The clock, path and failing-endpoint files count only paths that the clock period times. The
bounded clock crossings are left to `crossing_paths.txt`, because the 500 ps of the timestamp
pointers would otherwise stand as the core clock's worst slack.

Synthesis keeps the larger modules as netlist modules (see "Synthesis settings"), so
`syn/flatten.tcl` first writes a flat copy of the netlist (`build/synth/flat.v`), in which the
instance names keep their hierarchy. The script maps each prefix back to its module through the
RTLIL that synthesis writes (for example `u_bqm.u_qm` is `icn_bqm_qm`). The logic depth counts
the cells between the launching flop or macro and the capturing pin.

Synthesis does not buffer large fanouts. The core reset alone reaches about 14,000 flops, and
unbuffered it would show a recovery slack near -90 ns. Before timing, the script therefore
gives every data net with more than 24 loads a tree of `BUFx4` cells, as placement would, and
lists those nets in `high_fanout_nets.txt`. A path failing at this stage is fixed in the RTL.
The clock period stays at 2.5 ns.

## Synthesis settings

The flow rejects any inferred memory above 4,096 bits. Arrays larger than that must go
through `icn_ram_sp` or `icn_ram_1r1w`, which tile `fakeram7_2048x39` and
`fakeregfile_128x64` macros. If synthesis stops with a memory report, the array it names was
written as a plain register array.

The slang frontend reads the RTL. Full adders are left to ABC (`ADDER_MAP_FILE` is empty),
`SYNTH_ARGS` is `-noabc`, which drops the generic ABC pass inside `synth` but keeps the
mapping to ASAP7 cells, and Yosys runs with `TMPDIR=/tmp` because ABC can hang otherwise.

Synthesis is hierarchical (`SYNTH_HIERARCHICAL = 1`). Every module whose estimated size is
above `SYNTH_MINIMUM_KEEP_SIZE` (2,000 NAND2 equivalents) stays a module of the netlist and is
mapped by ABC on its own, and smaller modules are flattened into their parent. An earlier flat
run with the flow's default `SYNTH_ARGS` had not finished its ABC mapping after more than two
hours, while the hierarchical run with `-noabc` maps 318 modules in under an hour. Which of
the two settings saves more was not measured apart. slang gives every instance its own module,
so the 15 schedulers are still mapped 15 times. Yosys takes about an hour on one core with a
peak of 5 GB (see "Full-size results"), and the flat copy and the timing script about 10 minutes
more.

Cells of a module below the keep size that sits directly under `icn_switch` lose their instance
prefix in mapping, apart from their flops. Their logic is therefore counted under `icn_switch`
in `area_by_unit.txt`, which is why the writers show only their flops there.

## Full-size results

These figures are from `make synth` on the present design. Timing is at the slow corner before
placement, as described above, and the macros are counted in the cells and the area.

| Figure | Result |
| --- | --- |
| Worst setup slack, `clk_core` (2.5 ns) | +1,332.2 ps, no failing endpoint |
| Worst setup slack, line clocks | +1,964.8 ps (`gmii_rx_clk`), others larger |
| Worst path | `u_qci.u_gate.v1` to `u_qci.u_gate.v2_cyc_sec_p1_q[47]`, 13 cells |
| Worst slack of the bounded clock crossings | +354.8 ps (`rx_stamp_pointer`, 500 ps bound), every group of `crossing_paths.txt` met and none unbounded |
| Cells | 1,389,664 |
| Flops | 210,661 |
| Area | 338,326 um2, of which 145,712 um2 are macros |
| RAM macros | 40 `fakeram7_2048x39`, 42 `fakeregfile_128x64` |

Yosys took 67 minutes (one core, 5.0 GB at its peak) on a machine shared with layout runs and
a CI rehearsal.

Cells and area per unit, every instance of a unit summed (`area_by_unit.txt`):

| Unit | Instances | Cells | Flops | Area (um2) | Macros |
| --- | --- | --- | --- | --- | --- |
| `icn_bqm` | 1 | 85,207 | 14,020 | 122,502 | 34 |
| `icn_sched` | 15 | 634,196 | 72,535 | 87,838 | 15 |
| `icn_spur_port` | 12 | 152,545 | 30,900 | 23,520 | 0 |
| `icn_fwd` | 1 | 9,782 | 1,756 | 18,171 | 5 |
| `icn_qci` | 1 | 102,322 | 17,777 | 16,817 | 9 |
| `icn_bqm_reader` | 29 | 111,593 | 21,456 | 16,088 | 0 |
| `icn_ts` | 1 | 36,618 | 6,288 | 11,742 | 2 |
| `icn_hdr` | 1 | 77,006 | 10,669 | 10,602 | 0 |
| `icn_bqm_writer` | 29 | 17,617 | 17,617 | 6,443 | 0 |
| `icn_switch` (logic flattened into the top) | 1 | 62,803 | 0 | 5,511 | 0 |
| `icn_frer` | 1 | 12,589 | 2,080 | 4,228 | 9 |
| `icn_trunk_port` | 2 | 25,982 | 5,346 | 4,014 | 0 |
| `icn_reassembly` | 1 | 17,187 | 3,338 | 2,664 | 0 |
| `icn_fe` | 1 | 18,595 | 3,090 | 2,524 | 0 |
| `icn_mib` | 1 | 8,368 | 1,123 | 2,214 | 4 |
| `icn_host` | 1 | 2,721 | 421 | 1,477 | 4 |
| `icn_regs` | 1 | 8,466 | 1,252 | 1,096 | 0 |
| `icn_time` | 1 | 4,280 | 823 | 670 | 0 |
| `icn_sched_regs` | 1 | 1,765 | 148 | 201 | 0 |
| others (`icn_tick`, 99 `icn_reset_sync`) | 100 | 22 | 22 | 8 | 0 |

The schedulers hold nearly half of the cells. Inside them (`area_by_module.txt`, 15 instances
each) the gate window has 28,845 flops and 31,446 um2, the scheduler configuration 24,615
flops and 24,148 um2, and the shapers 5,160 flops and 14,346 um2. The configuration keeps, for
every shaper, the limit margins that the register block computes on a write, next to the slopes
and limits themselves, so that the credit step only compares. These are copies made for timing.
The gate window keeps the next events of the list in flops, which the fit check and hold read
every cycle. Moving either into a register-file macro was not tried, and the figures above are
the cost of keeping them in flops.

## Unit timing

The full-size run takes more than an hour, so `make synth-units` gives a figure per unit in
minutes. Yosys elaborates the full-size `icn_switch` once with slang and the include path of
`rtl/icn_switch.f`, and then synthesizes each unit from its own instance, so every unit gets
exactly the parameters the top gives it. Port units are taken from trunk 0 (the scheduler of
path 12 and the merge sublayer of `g_trunk[0]`). Mapping uses the libraries, the dont-use list
and the ABC speed script of the flow at the slow corner (RVT, SS), with the ABC target set to
the core period read from `syn/constraint.sdc` (2.5 ns). The RAM macros stay black boxes and
are timed with their fakeram Liberty.

OpenSTA then times the unit alone. The unit's `clk` carries `clk_core` at 2.5 ns as an ideal
clock. Every other input and every output gets an external delay of 750 ps, that is 30% of
the period, as the SDC gives the APB and time ports of the top, so a path that runs straight
through a unit from port to port has 1 ns. Inputs are driven by `BUFx2` and outputs load
3.9 fF. The unit's `rst_n` is timed like any other input, because at the top it comes from
a synchronizer flop. Nets with more than 24 loads get `BUFx4` trees as in `make synth`. There
is no placement and no wire load, so the slacks will shrink in the layout.

Each unit has 600 s for synthesis and timing together (`UNIT_TIMEOUT`). A unit past it is
listed as not finished, and one that stops with an error as failed. Units run two at a time
(`UNIT_JOBS`), and `UNITS_ONLY` selects some of them. The target fails when a unit does not
finish, fails or has negative slack. The table goes to `build/synth-units/summary.txt`, and
each unit's folder holds these files.

| File | Contents |
| --- | --- |
| `result.txt` | the unit's two lines of the table |
| `registers.txt` | the 20 worst registers on register to register paths, one path each |
| `worst_paths.txt` | full OpenSTA reports of the worst paths of every path group |
| `worst_internal_paths.txt` | the same for register to register paths |
| `netlist.v`, `synth.log`, `sta.log` | netlist and logs |

A register to register path starts at a flop or macro clock pin and ends at a flop or macro
input, so it does not depend on the port budget. The depth counts the cells between launch and
capture, without the added fanout buffers.

### Measured units

These figures were measured by `make synth-units`, three units at a time on a shared 8-core
machine. The rows of the three scheduler units and the merge sublayer were measured again, two
at a time, after their shaper, gate window and transmit window changes, and the other rows are
of the design before those changes, whose other units are unchanged. They are unit-level
figures with ideal clocks, no placement and no wires, and the port budget above. Every unit
meets 2.5 ns. Slacks are in ps.

| Unit | Instance | Worst slack | Worst path | Register to register slack | Register to register path | Cells | Area (um2) | RAM macros |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `icn_sched` | `g_path[12].g_on.u_sched` | +827.7 | `cfg_wdata[8]` to `u_cfg.g_cbs[3].mgn_lo_q[19]` | +1369.1 | `u_cfg.reg_errors_q[0]` to `u_cfg.reg_errors_q[30]`, 14 cells | 35,332 | 4,955 | 1 |
| `icn_sched_cbs` | `g_path[12].g_on.u_sched.u_cbs` | +956.7 | `cbs_idle_slope[189]` to `cbs_frac_q[36]` | +1569.3 | `cbs_carry_q[1]` to `cbs_frac_q[36]`, 19 cells | 7,553 | 911 | 0 |
| `icn_sched_window` | `g_path[12].g_on.u_sched.u_gate.u_window` | +691.2 | `time_step` to output `commit_applied` | +1634.4 | `cmt_x_q[144]` to `cmt_carry_q[1]`, 14 cells | 15,561 | 2,119 | 0 |
| `icn_frer_pipe` | `u_frer.u_pipe` | +737.2 | `adm_valid` to output `hold` | +1653.4 | `u_state_ram` macro `rdata_out[24]` to `u_latent.lat_minus_q[29]`, 11 cells | 6,149 | 826 | 5 |
| `icn_stream_id` | `u_hdr.u_stream_id` | +1167.9 | `id_vid[9]` to `sid_s1_match_q[65]` | +1860.7 | `sid_type_q[106]` to `sid_s1_match_q[106]`, 10 cells | 68,630 | 9,337 | 0 |
| `icn_qci_pipe` | `u_qci.u_pipe` | +1225.1 | `gate_new[15]` to `m3_rem_q[10]` | +1468.9 | `u_meter.m4_csum_q[2]` to `u_meter.m5_e_ref_q[35]`, 17 cells | 11,557 | 1,627 | 4 |
| `icn_qci_gate` | `u_qci.u_gate` | +829.8 | `time_step` to output `chg_done` | +1236.5 | `vr_q[958]` to `v2_cyc_sec_p1_q[47]`, 15 cells | 35,642 | 5,268 | 2 |
| `icn_mac_merge` | `g_trunk[0].g_on.u_port.u_merge` | +737.5 | `underrun` to output `line_byte` | +1870.5 | `u_codec.txc_octets_q[1]` to `u_codec.txc_octets_q[15]`, 8 cells | 2,349 | 340 | 0 |
| `icn_bqm_qm` | `u_bqm.u_qm` | +716.9 | `enable` to output `rel_ready[10]` | +1736.2 | `u_refs.u_refs_ram` macro `rdata_out[0]` to its `wdata_in[63]`, 11 cells | 39,584 | 5,882 | 4 |
| `icn_bqm_qm_issue` | `u_bqm.u_qm.u_issue` | +614.4 | `busy_queue[9]` to output `flush_issue` | +1806.8 | `deq_slot_valid_q[0]` to `deq_class_q[0]`, 12 cells | 4,823 | 709 | 0 |
| `icn_fwd_fdb` | `u_fwd.u_fdb` | +704.1 | `lu_valid` to output `age_ready` | +1916.0 | `fdb_acc_entry_q[78]` to `fdb_wb_bucket_q[3]`, 10 cells | 7,773 | 1,110 | 3 |
| `icn_hdr` | `u_hdr` | +506.8 | `post_valid[6]` to output `post_ready[10]` | +1763.6 | `hdr_w1_q[39]` to `u_stream_id.sid_s1_match_q[24]`, 12 cells | 74,521 | 10,400 | 0 |
| `icn_fe` | `u_fe` | +399.7 | `ev_valid[18]` to output `ev_ready[28]` | +1718.5 | `u_ev_arb.arb_mask_q[18]` to `fe_a_q[35]`, 14 cells | 18,520 | 2,518 | 0 |
| `icn_time` | `u_time` | +1221.5 | `time_sec_q[2]` to `time_sec_q[47]` | +1221.5 | the same, 20 cells | 3,874 | 620 | 0 |

The worst path of every unit but `icn_time` starts at a unit port, and in eight units it runs
straight through to an output, mostly a ready or status output that depends on an input valid.
Its slack rests on the 30% budget at both ends. Such a path must still meet the cycle when it
is joined to the logic in front of and behind it at the top, which only the full-size run
shows. The longest unit took 518 s (`icn_stream_id`, 475 s of it in Yosys) on the loaded
machine, so a busier machine can push it past the 600 s limit.

## Layout build

The layout build passes every line of `syn/layout_params` to `icn_switch` through
`VERILOG_TOP_PARAMS`, and `make lint` and `make elab` read the same file, so the three never
disagree. The file holds these values.

| Parameter | Full size | Layout build |
| --- | --- | --- |
| `NUM_SPUR` | 12 | 4 |
| `NUM_TRUNK` | 2 | 1 |
| `BUF_CELLS` | 1,536 | 512 |
| `NUM_DESC` | 2,048 | 512 |
| `FDB_ENTRIES` | 2,048 | 256 |
| `SID_ENTRIES` | 128 | 16 |
| `QCI_FILTERS` | 128 | 32 |
| `QCI_GATES` | 16 | 8 |
| `QCI_METERS` | 64 | 8 |
| `FRER_FUNCS` | 128 | 64 |

The microarchitecture document (Table sizes) gives the reason for each value.

## Layout

The whole layout build is still far past what routes on this machine (about 30,000 cells an
hour, and 60,000 cells in 18 GB), because each of its six schedulers alone is about 50,000 cells.
`make pnr` therefore lays it out unit by unit. Every unit instantiated by `icn_switch` but the
core reset synchronizer is listed in `syn/layout_units` with the parameters its instance has in
the layout build and a core utilization, and the flow runs once per unit from the same
`syn/config.mk` and `syn/constraint.sdc`. `ICN_UNIT` selects the unit, the unit's module
becomes the design, and the core is sized from its cells and macros. Units of one kind differ
only in their port number, so
one instance stands for all of them (spur 0 for the spur ports, writers, readers and the spur
schedulers). The host port's writer, reader and scheduler have lines of their own, because the
host port's logic differs. The wiring at the top, with the small modules that synthesis
flattens into it, is not laid out.

The SDC constrains a unit the way the top's APB ports are constrained. Its core clock is `clk`
(or `clk_core` in a port unit), every other input and output gets 750 ps outside the unit, that
is 30% of the cycle, with minimum delays of 50 and 0 ps, and a port unit's line ports keep their
MII or GMII clocks and delays. The line resets of a port unit go straight to `icn_reset_sync` and
are false paths as at the top, and its clock crossings get the bounds of "Timing exceptions".
A unit has thousands of ports on a small die, so pins may sit on every track
(`PLACE_PINS_ARGS`). The first try with the default spacing of two tracks stopped
in pin placement on `icn_fe`, whose 3,148 pins did not fit.

### Clock tree and hold repair

The SDC times a unit's ports against the ideal clock, while its own flops sit down the clock
tree, so every path from an input to a flop must be delayed by the tree's insertion delay to
meet hold. We keep that delay small and make the repair cheap.

* The core clock pin is placed on M7 over the middle of the core (`syn/clock_pin.tcl`), as a
  block's clock arrives from the tree above it. With the pin on the die edge, as the pin placer
  put it, the tree of `icn_bqm` began with about 370 ps of buffered wire from the pin to its root.
* Clock tree synthesis clusters the sinks in clusters of at most 40 um, and clusters these again
  at 160 um when there are over 400 of them (`CTS_ARGS`). With the stock clusters, the nets into
  the leaf buffers of `icn_bqm` had up to 300 ps of wire delay.
* The timing repair after clock tree synthesis and after global routing may add as many buffers
  as the unit has cells, and it may use the library's hold buffers (`HB1xp67` to `HB4xp67`),
  which the platform otherwise keeps out of use (`syn/repair_buffers.tcl`). With `BUFx2` alone
  the hold repair of `icn_ts` inserted 38,476 buffers, which detailed placement could not fit,
  and with the hold buffers it inserted 5,127. With the stock budget of 20 %, `icn_fwd` stopped
  in clock tree synthesis after 3,303 buffers with hold still at -89 ps.

The two clock tree settings were measured on the placed `icn_bqm` (BUF_CELLS 512, NUM_DESC 512,
core utilization 50 %) by running clock tree synthesis alone, before any timing repair.

| Clock tree | Insertion delay at WC, least / most (ps) | WC setup WNS | WC hold WNS | BC hold WNS |
| --- | --- | --- | --- | --- |
| stock flow, pin on the die edge | 436 / 1,138 | -3.1 | -985.6 | -670.2 |
| pin over the middle of the core | 269 / 830 | +304.3 | -678.2 | -469.6 |
| and the clusters of `CTS_ARGS` | 198 / 705 | +334.3 | -509.8 | -344.0 |

Other settings tried on the same placement with the pin on the edge did less. Clusters of at
most 30 sinks and 40 um gave -907.5 ps of WC hold, and buffers every 40 um gave -984.9 ps.

### Running and checking

Detailed routing of a unit may take over 10 GB (18.9 GB for `icn_ts` and 13.6 GB for a
scheduler), so two at once do not fit in 24 GB. Every unit therefore runs up to global routing
beside the others, `PNR_JOBS` at a time, and then waits on a lock (`PNR_LOCK`) for detailed
routing and the final reports. A unit waiting on the lock keeps its job slot. `PNR_CORES` sets
the threads of each step. Each unit's folder is removed before its run, so no report of an
earlier run can be read.

A unit passes when every net is routed, the router reports no DRC violation, and setup and
hold slack are non-negative at both the slow (WC) and fast (BC) corners after extraction.
`syn/layout_summary.tcl` runs at the end of the flow and writes the routed nets, each
corner's slack to 1 fs, the slack of each group of bounded clock crossings, and every finding
of the timing check (an unclocked flop, an unconstrained endpoint, a port without a delay, or a
loop). Only the forwarded transmit clock of a trunk is an output without a delay, as at the
top. `syn/pnr_report.py` reads that file and the flow's metrics and prints one line per unit to
`build/pnr/summary.txt`. A unit fails on a flow that did not end well, a missing report, a line
that cannot be parsed, a timing-check finding, a corner without a timed path, a slack that
prints as negative (-0.000 included), or a port unit without every crossing group at both
corners or with a negative crossing slack. The run fails as well when a module instantiated
by `icn_switch` has no line in `syn/layout_units`, or when `PNR_UNITS` leaves a unit out. The
core reset synchronizer (`icn_reset_sync`, two flops) is the one module exempt, because synthesis
flattens it into the top.

The macro placer leaves channels of about 4 um between macros, which hold no standard-cell
rows. A buffer that timing repair drops into such a channel must travel further than the
default reach of detailed placement, so `DETAIL_PLACEMENT_ARGS` lets a cell move up to
40 um sideways and 30 um up or down.

### Layout results

These units were laid out by `make pnr` (with `PNR_UNITS` set) on a machine shared with other
builds, several at a time. Cells exclude fill and tap cells, and slacks are in ps. A port unit's
last column gives the worst slack of its bounded clock crossings at WC and BC. Every row is of
the present RTL of its unit. The last column names the flow of the run.

* A is the present flow.
* B is the flow before the clock pin was placed over the core and before the sink clusters of
  `CTS_ARGS`, with the hold buffers already allowed.
* C is the flow before the hold buffers as well, when repair built every delay from `BUFx2`.
  The C rows from `sched_regs` down agree with a complete run of `make pnr` of that flow from
  a clean checkout, which also gave the `qci` and `regs` rows. The writer, reader, MIB, time
  and tick units were laid out before the clock crossings were bounded and before the hold repair's buffer budget was
  raised. Neither change reaches them, because they hold no `icn_cdc_fifo` and none of them
  reached the old budget.

| Unit | Module and parameters | Cells | Macros | Area (um2) | Utilization | Nets routed | DRC | WC setup WNS / TNS | WC hold | BC setup WNS / TNS | BC hold | Crossings WC / BC | Flow |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| spur_port | `icn_spur_port` (PORT 0) | 15,176 | 0 | 2,173 | 55.2 % | 15,383 of 15,383 | 0 | +429.6 / 0.0 | +6.2 | +478.2 / 0.0 | +12.4 | +429.6 / +478.2 | A |
| trunk_port | `icn_trunk_port` (PORT 12) | 15,075 | 0 | 2,176 | 55.2 % | 15,223 of 15,223 | 0 | +347.3 / 0.0 | +9.0 | +448.3 / 0.0 | +3.0 | +347.3 / +448.3 | A |
| reassembly | `icn_reassembly` (NUM_PORTS 14 PRESENT 4111) | 8,581 | 0 | 1,140 | 57.8 % | 8,638 of 8,638 | 0 | +1158.8 / 0.0 | +28.2 | +1483.5 / 0.0 | +28.6 | | C |
| writer | `icn_bqm_writer` (PORT 0) | 2,926 | 0 | 439 | 56.2 % | 2,944 of 2,944 | 0 | +1064.9 / 0.0 | +23.2 | +1422.5 / 0.0 | +32.2 | | C |
| writer_host | `icn_bqm_writer` (PORT 14) | 3,083 | 0 | 473 | 55.2 % | 3,136 of 3,136 | 0 | +991.3 / 0.0 | +2.6 | +1406.1 / 0.0 | +20.1 | | A |
| reader | `icn_bqm_reader` (PORT 0) | 4,936 | 0 | 654 | 58.8 % | 5,054 of 5,054 | 0 | +972.2 / 0.0 | +21.7 | +1391.6 / 0.0 | +31.2 | | C |
| reader_host | `icn_bqm_reader` (PORT 14) | 3,054 | 0 | 443 | 55.6 % | 3,161 of 3,161 | 0 | +1038.2 / 0.0 | +6.7 | +1421.7 / 0.0 | +22.0 | | A |
| sched_spur | `icn_sched` (PORT 0) | 49,649 | 1 | 6,452 | 55.3 % | 49,683 of 49,683 | 0 | +441.6 / 0.0 | +57.8 | +754.9 / 0.0 | +16.3 | | C |
| sched_trunk | `icn_sched` (PORT 12) | 47,690 | 1 | 6,212 | 55.6 % | 47,734 of 47,734 | 0 | +440.7 / 0.0 | +66.9 | +744.2 / 0.0 | +13.3 | | C |
| sched_host | `icn_sched` (PORT 14) | 40,118 | 1 | 5,484 | 53.6 % | 40,100 of 40,100 | 0 | +181.6 / 0.0 | +60.4 | +636.4 / 0.0 | +25.0 | | B |
| sched_regs | `icn_sched_regs` (PORT_PRESENT 20495) | 2,576 | 0 | 260 | 70.1 % | 3,137 of 3,137 | 0 | +1298.1 / 0.0 | +15.8 | +1555.0 / 0.0 | +31.1 | | C |
| bqm | `icn_bqm` (BUF_CELLS 512 NUM_DESC 512) | failed in global routing, see below | | | | | | | | | | | A |
| hdr | `icn_hdr` (SID_ENTRIES 16 FRER_FUNCS 64 PORT_PRESENT 20495) | 20,165 | 0 | 2,632 | 54.0 % | 21,208 of 21,208 | 0 | +246.3 / 0.0 | +5.3 | +659.0 / 0.0 | +9.0 | | A |
| fwd | `icn_fwd` (FDB_ENTRIES 256) | 11,690 | 5 | 18,662 | 30.6 % | 11,976 of 11,976 | 0 | +477.8 / 0.0 | +45.7 | +771.6 / 0.0 | +16.1 | | A |
| qci | `icn_qci` (FILTERS 32 GATES 8 METERS 8 FRER_FUNCS 64) | 71,076 | 4 | 10,628 | 44.2 % | 71,295 of 71,295 | 0 | +333.3 / 0.0 | +44.4 | +1136.1 / 0.0 | +1.5 | | C |
| frer | `icn_frer` (FUNCS 64) | 14,954 | 9 | 4,486 | 42.3 % | 15,409 of 15,409 | 0 | +229.1 / 0.0 | +62.9 | +638.1 / 0.0 | +2.8 | | C |
| mib | `icn_mib` (NUM_SRC 19 COUNT_SRC 524264) | 10,424 | 4 | 2,395 | 43.4 % | 11,151 of 11,151 | 0 | +155.6 / 0.0 | +33.7 | +621.2 / 0.0 | +2.6 | | C |
| ts | `icn_ts` (NUM_SPUR 4 NUM_TRUNK 1) | 47,483 | 2 | 12,951 | 44.4 % | 50,494 of 50,494 | 0 | +691.1 / 0.0 | +29.8 | +1293.4 / 0.0 | +18.1 | | A |
| regs | `icn_regs` (REGION_PRESENT 8191) | 11,632 | 0 | 1,334 | 61.6 % | 12,326 of 12,326 | 0 | +1102.9 / 0.0 | +23.3 | +1435.6 / 0.0 | +23.3 | | C |
| host | `icn_host` | 3,798 | 4 | 1,586 | 42.7 % | 4,098 of 4,098 | 0 | +750.8 / 0.0 | +25.5 | +888.0 / 0.0 | +8.9 | | C |
| time | `icn_time` | 5,385 | 0 | 750 | 56.8 % | 5,392 of 5,392 | 0 | +1110.2 / 0.0 | +19.6 | +1458.0 / 0.0 | +24.5 | | C |
| fe | `icn_fe` | 21,579 | 0 | 2,819 | 56.2 % | 24,300 of 24,300 | 0 | +28.8 / 0.0 | +8.7 | +565.1 / 0.0 | +15.8 | | A |
| tick | `icn_tick` (PERIOD 400000) | 101 | 0 | 16 | 63.0 % | 102 of 102 | 0 | +1522.4 / 0.0 | +5.8 | +1647.9 / 0.0 | +30.9 | | C |

Every unit that routed passed. Eight units were laid out on flow A, and the units of flows B
and C were not laid out again after the last change to the flow. `icn_fwd` gained 433 ps of
setup slack at WC on flow A and `icn_fe` 22 ps. On flow A the hold repair of `icn_ts` found
4,166 endpoints 325 ps short after clock tree synthesis and inserted 786 buffers, against 5,127 on flow B and 38,476, which
did not fit, on flow C.

`icn_bqm` failed in global routing with 15,258 overflowing routing resources. Every congested
region lies within 60 um of the die edge, 93 % of them within 20 um, where its 7,197 pins sit,
while the core as a whole uses 19 % of its routing resources. Its core utilization is 50 %,
which gives a 377 um die. Before that, its hold repair after clock tree synthesis stopped with
159 endpoints at most 187 ps short at WC. A second call of the same repair on that placement,
run alone, closed them with 382 buffers, but the flow calls it once after clock tree synthesis.

On the same placement, global routing alone with five rather than 30 congestion iterations left
19,704 overflowing resources with the pins on M4 and M5, as in the flow, and 7,148 with the pins
placed again on M4 and M6 and on M5 and M7. No full run was made with pins on four layers.

Detailed routing is the longest step and takes the most memory. `icn_ts` routed in 99 minutes on
four threads with a peak of 18.9 GB, the host scheduler in 85 minutes on three threads with
11.8 GB, and `icn_fe` in 53 minutes with 7.1 GB. The spur scheduler took 13.6 GB on four threads
on flow C.

## Gate-level check

`dv/gate/tb_gate.v` simulates a synthesized netlist in Icarus Verilog with the ASAP7 cell
models and the macro models in `rtl/macros`, and every flop starts unknown. The testbench holds
all resets for 2 us with the inputs idle and releases them together. From 10 us after the
release it checks at every core clock edge that no control output has an unknown bit, and it
keeps checking until the end of the run. It then reads the ID register, floods one frame from
trunk 0 and reads the status of every port.

| Step | Check |
| --- | --- |
| every core clock edge from 12 us | `mii_tx_en`, `mii_tx_er`, `gmii_tx_en`, `gmii_tx_er`, `apb_pready`, `apb_pslverr`, `irq`, `ptp_pps` and `ptp_time_valid` have no unknown bit |
| ID read, at 12 us | `ICN_REG_ID` reads `0x49434E54` without `pslverr` |
| flood | one 64-byte frame with an unknown unicast destination into trunk 0 is sent by trunk 1 exactly once, with the same bytes and no `tx_er`, and never by trunk 0, and every spur raises `mii_tx_en` |
| port status, at the end | `PORT_STATUS` bits 2 and 3 (receive and transmit in reset) read 0 on every present port |

The frame goes out 32 receive clock cycles after the ID read, because the read completes when
the init walk ends and a frame that starts within 16 cycles of that may be lost. The testbench
waits until every copy has been seen, at most 8 us, and then 2 us more so that a second copy
on trunk 1 or one on trunk 0 would still be caught. A passing run therefore ends after about
17 us of simulated time. When the run fails, it also reads trunk 0's receive counters, and it
lists every control output that was unknown with its first and last unknown time. An unknown
`apb_pready` ends an APB read at once rather than after the 40,000-cycle limit.

### Running it

`make gate` checks the full-size netlist of `make synth`. `make gate GATE_CONFIG=layout` checks
the netlist of `make synth-layout`, which runs only the synthesis step of the flow on the layout
build, and takes the testbench's port counts from `syn/layout_params`. `GATE_NETLIST` selects
any other netlist. `dv/gate/run_icarus.sh` does the work in `build/gate-full` or
`build/gate-layout`.

The ASAP7 models (`*RVT*.v` under `$FLOW_HOME/platforms/asap7/verilog/stdcell`) are copied
into the build folder without their timing sections. The script drops each specify block, the
gates that only compute timing-check conditions, and the `delayed_` copies of the pins, which
then become the pins themselves. Icarus ignores timing checks, so the function is unchanged,
and the user-defined primitives that give the flops their behaviour on unknown values are kept
as the vendor wrote them. With the models as shipped, the compile of the layout netlist ran
out of 8 GB after 52 s.

The compile and the run are each limited to `GATE_MEMORY` (8,000,000 kB of address space, set
with `ulimit -v`), and the run to `GATE_TIMEOUT` (5,400 s). A run that reaches the limit is
stopped and fails. The testbench prints a line every simulated microsecond and flushes it.
Every 60 s the script adds the wall and CPU time, the resident size and the last of those lines
to `progress.log`, and at the end it writes the cell count, the compile and run figures and the
simulated microseconds per CPU minute to `summary.txt`. The target passes only when the run
ends with `TEST PASSED`.

### Results

The design before the fixes of the later review cases passed `make gate GATE_CONFIG=layout`, and
the check was not run again on the present design. Its layout netlist left reset with
every control output known, `ICN_REG_ID` reads `0x49434E54`, all four spurs start the flooded
frame within 1.2 us, trunk 0 does not send it back, and every port has left reset at the end.
The run ended after 16.3 us of simulated time, and the data outputs were known too by then.

The full-size netlist (1,375,535 cells) was not simulated. The layout netlist, with half as many
cells, already needs 7,003 MB to compile, so the full size would be far past the limit. The two
earlier runs in the table are of older designs. The second was of the design with the FIFO's
episode tokens, which had no reset, and the third used a netlist made before the FIFO and pick
changes to measure the speed while the others were synthesized. All ran on the shared machine,
so their wall times include waiting for other builds.

| Netlist | Cells | Compile | Run | Peak resident size | Result |
| --- | --- | --- | --- | --- | --- |
| layout build, present design | 659,540 | 56 s | 16.3 us in 996 s of CPU time (1,002 s wall), 0.98 us per CPU minute | 7,003 MB compile, 2,521 MB run | passed |
| layout build with the episode tokens | 683,909 | 55 s | 23.7 us in 1,748 s of CPU time (1,751 s wall), 0.81 us per CPU minute | 7,268 MB compile, 2,617 MB run | failed: transmit enables unknown, every port's reset status unknown |
| layout build before the FIFO and pick changes | 684,094 | 65 s | 22.8 us in 1,461 s of CPU time (2,683 s wall), 0.94 us per CPU minute | 7,267 MB compile, 2,616 MB run | control outputs known and ID read correct, but the flood failed because that testbench started the frame within the 16 cycles after the walk |

`make synth-layout` of the present design took 18 minutes in Yosys (1,089 s of CPU time, 3.0 GB
at its peak) on a quiet machine, and 36 minutes on a loaded one for the design with the tokens.

On the netlist with the episode tokens `gmii_tx_en` and `gmii_tx_er` became unknown at 12,269
ns, just after the init walk ended, and `mii_tx_en` and `mii_tx_er` at 13,404 ns. All four
stayed unknown to the end, so no spur could be seen starting the frame, trunk 0 counted no
received frame, and `PORT_STATUS` had unknown bits on every port. `apb_pready`, `apb_pslverr`,
`irq`, `ptp_pps` and `ptp_time_valid` stayed known, and the ID read was correct. We put this
down to the tokens (`wr_token_q` and `rd_token_q` of `icn_cdc_fifo`), which started unknown, but
the unknown values were not traced back through the netlist. The RTL of that design gave the
same picture in Icarus from an unknown start, except that the FIFO halves simply never left
reset and `tx_en` stayed low. With every token of its full-size RTL set to 0 at time 0 by a
separate debug module, the testbench passed. The present handshake resets every one of its
flops.

### Run time

Icarus simulates 0.8 to 1.0 us of the layout netlist per CPU minute, so the passing run took
under 17 minutes of CPU time and one more for the compile. A perf profile of the older netlist's
run showed 73% of the time in Icarus's dispatch for primitives with more than four inputs, which
here is the six-input primitive of the asynchronous-reset flop `DFFASRHQNx1` (67,157 of the
106,683 flops), and another 14% in passing values between nets. That primitive is evaluated on
both edges of every core clock, and its state is spread through memory, so the cost is set by
the number of flops times 800 clock edges per microsecond and changes little between reset and
traffic. An earlier run, which gave no result, used the shipped models, whose timing gates also
switch with every clock edge, and its output was buffered, so its progress could not be seen.

The layout build has one trunk, so the trunk 1 part of the flood is never checked at gate
level. Only a full-size netlist has a second trunk, and it would not fit Icarus in 8 GB. A
Verilator run of a netlist flattened with the cell functions of the Liberty files was
considered for that part but not built.

The same testbench runs on the RTL in Icarus with `rtl/icn_switch.f` and `rtl/sim_models.f` in
place of the netlist and cell models, which takes about two minutes and is a quick way to check
the testbench itself. The present RTL at full size passes it from an unknown start after 16.6 us
of simulated time, with the frame sent once on trunk 1 and started on all 12 spurs. The
gate-level check runs for about 20 minutes, so it is not part of `make test`.

## Size estimate

`python3 syn/size.py full` and `python3 syn/size.py layout` elaborate the switch with slang,
keeping the hierarchy, run `proc` and `opt_clean`, and add up Yosys `stat -width` per
top-level instance. Flop bits count every flip-flop cell. Array bits are the arrays still held
as memories after `proc`, all of them under the 4,096-bit limit, so they become flops too.
Instances of one kind are added up (six schedulers in the layout build). A gate-level count
was also tried (`techmap` of one instance of each unit), but Yosys needed more than 4.5 GB for
it, so it was stopped, and the table gives no cell counts.

| Unit | Full size, flop bits | Full size, array bits | Layout, flop bits | Layout, array bits |
| --- | --- | --- | --- | --- |
| `g_path[*].g_on.u_sched` (15) | 75,312 | 0 | 30,006 | 0 |
| `g_spur[*].g_on.u_port` (12) | 30,624 | 1,536 | 10,208 | 512 |
| `u_qci` | 18,327 | 0 | 10,577 | 1,320 |
| `u_bqm` | 10,018 | 4,054 | 8,872 | 6,102 |
| `u_hdr` | 9,722 | 1,252 | 1,879 | 1,252 |
| `g_path[*].g_on.u_reader` (15) | 5,115 | 7,980 | 2,046 | 3,192 |
| `g_trunk[*].g_on.u_port` (2) | 4,870 | 704 | 2,435 | 352 |
| `g_path[*].g_on.g_pre.u_pre_reader` (14) | 4,774 | 7,448 | 1,705 | 2,660 |
| `g_path[*].g_on.u_writer` (15) | 4,215 | 5,940 | 1,686 | 2,376 |
| `g_path[*].g_on.g_pre.u_pre_writer` (14) | 3,934 | 5,544 | 1,405 | 1,980 |
| `u_reassembly` | 3,353 | 0 | 1,220 | 0 |
| `u_frer` | 2,094 | 0 | 2,030 | 0 |
| `u_fwd` | 1,741 | 32 | 1,723 | 32 |
| `u_ts` | 1,525 | 4,764 | 1,525 | 4,764 |
| `u_regs` | 1,256 | 0 | 1,256 | 0 |
| `u_mib` | 1,043 | 108 | 1,043 | 108 |
| `u_time` | 1,036 | 0 | 1,036 | 0 |
| `u_fe` | 603 | 2,696 | 603 | 2,696 |
| `u_host` | 433 | 0 | 433 | 0 |
| `u_sched_regs` | 148 | 0 | 148 | 0 |
| `u_tick` | 20 | 0 | 20 | 0 |
| `u_core_rst` | 2 | 0 | 2 | 0 |
| total | 180,165 | 42,058 | 81,858 | 27,346 |

Instance counts in parentheses are those of the full size. The layout build has six
schedulers, writers and readers, five preemptable writers and readers, four spur ports and one
trunk port.

The layout build holds about 109 thousand flop and array bits, down from 112 thousand (87,120
flop bits and 25,298 array bits) before the buffer, descriptors, FDB and stream gates took
their layout sizes. By the same elaboration the macros drop from 40 `fakeram7_2048x39` and 29
`fakeregfile_128x64` to 24 and 27, mostly the 16 macros of the eight buffer banks that are
gone. The array bits grow by 2,048 because the reference counts of 512 cells fit in flops. At one to three cells a bit this is still far past the 60,000 cells that
can be routed here. The six schedulers alone hold 30,006 flop bits, and after them come
`u_qci` (10,577), the four spur ports with their merge sublayers (10,208), and the buffer and
queue manager (8,872). The `synth-units` table above puts one scheduler at 35,332 cells, which
makes the six about 210,000 cells on their own.

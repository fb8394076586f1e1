Verification
============

The switch is checked at three levels. Each hard unit has its own testbench with a behavioural
model of its neighbours. The whole switch runs under a SystemVerilog testbench with
bus-functional models of the PHYs and the APB master, scored by a transaction-level C reference
model. The merge link protocol and the FRER recovery pipeline were model-checked in Murphi ahead
of their RTL. The reference model and the top-level tests were written from the interface
specification alone, without reference to the RTL bodies.

Every test runs on a fixed seed, from random initial state (``+verilator+rand+reset+2``), with
the bound SVA checkers of ``dv/sva`` enabled. ``make test`` runs them all and ends with the line
``N passed, N failed``.

Reference model
---------------

``dv/model`` holds the reference model, called over DPI-C as declared in ``icn_model.h``. It
takes every burst put on a wire with its start delimiter and times, every register access,
samples of the PTP time bus, and port events (line resets, stopped clocks). It predicts each
egress frame with its exact bytes after editing, its class and the window in which it may start,
or the frame's drop and its reason. The testbench hands it every burst seen leaving a port.
Express frames must match an expected copy bit for bit, in order within their port and class,
and preemptable frames are reassembled from their mPackets first and then matched the same way.
Received mPackets go through the model's own reassembly, which applies the receive rules of the
merge sublayer. At the end of a test every counter is read over APB and reconciled, so that every
input copy is accounted for exactly once: delivered, or counted under one reason. ``PORT_DOWN``
may count only copies that met their port down, that is copies sent to it while it was down, cut
on the wire, or still waiting when it went down. Port 14 goes down the same way, so extracting a
frame that was queued when the transmit of port 14 was disabled is an error.

Each egress frame gets an earliest and a latest start. It may not start before its ingress frame
ended, and its choice, at most the start allowance before its first preamble byte, must find its
gate open with room for it under the fit check and its shaper with credit. It must start within
the idle-port latency of the moment the port could take it: the line free after the previous
burst and its gap, the gate open with room, the credit back to 0, and for a long frame of a
preemptable class, verification over. While preemption is active an express frame waits for
preemptable mPackets no longer than the blocking bound from its ingress end, 143 + 64 *
``addFragSize`` byte times plus the transmit FIFO crossing (4 byte times unless set). The model
also checks these rules of scheduled traffic and preemption:

==================  ==================================================================================
Area                Checked
==================  ==================================================================================
Transmit mPackets   preamble lengths, frame and fragment counts, mCRCs, the minimum fragment and the
                    64-byte remainder, a cut only for a waiting express frame or hold, and at the first
                    legal byte after the express frame was ready, no verify or respond inside a
                    preempted frame, ``MM_FRAG_TX``
Class split         express classes as SMD-E and preemptable classes as SMD-S while preemption is
                    active, the short-frame rule during verification, and no frame of the class of a
                    preemptable frame that is open between its fragments ahead of that frame's last
                    fragment, after the enable was cleared or the class made express
Verification        the status sequence in ``PORT_MM_STATUS``, verify count and spacing, the failure
                    with ``MM_VERIFY_FAIL`` and interrupt status bit 7, one respond to every verify
                    received, sent after the frame in progress
Receive             reassembly with express frames between fragments, refusal rules 1 to 7 with
                    ``REASSEMBLY``, ``MM_ASS_ERROR``, ``MM_SMD_ERROR``, ``MM_ASS_OK`` and
                    ``MM_FRAG_RX``, false carrier while the merge sublayer is disabled
Gate lists          gate states on PTP time, the swap at the base time after the old list's last whole
                    cycle, refused changes, stops on every PTP set or offset, the fit check with its
                    four-event lookahead, hold and ``MM_HOLD``, ``TX_OVERRUN``, ``GATE_STATUS`` and the
                    operational registers
Shapers             credit per class between bounds set by the enqueue window, no start on negative
                    credit, ``CBS_CREDIT`` reads, whose lower bound allows for a frame of the class
                    on the wire that the testbench reports only at its end
Timestamps          receive timestamps read back with extracted frames and the transmit timestamp
                    FIFO in order of the delimiters, where two delimiters less than 0.1 us apart may
                    come in either order, and ``TX_TS`` (interrupt status bit 10)
                    FIFO, each within 4 ns of the PTP time at its delimiter less or plus the PHY
                    latency, with the FIFO's tags, order and lost count
Admission           ``TX_MAX_SDU`` ahead of the other refusals
Stream              the handle of every frame from the 128 entries (lowest valid entry wins, DA or SA
identification      with the classified VID), none for trapped and injected frames
R-TAG editing       insertion after the SA or the VLAN tag with the generated number, removal with
                    padding, frames that keep their own R-TAG, the host port and trapped frames unedited
Sequence            ``GenSeqNum`` per function, numbers only for frames with an admitted copy, its
generation          wrap and ``FRER_GEN_SEQ`` writes
Sequence recovery   every case of the vector algorithm with the history length, ``FRER_DUP`` and
                    ``FRER_ROGUE`` at the ingress port, the eight counters, ``FRER_STATE`` and
                    ``FRER_HISTORY``, the reset timer, the restart by ``FRER_CTRL`` and ``FRER_CMD``
Latent errors       the tests and resets on the tick, ``FRER_LATENT_STATUS``, interrupt status bit 11
                    and ``LATENT_RESETS``
Stream filters      the lowest valid filter by handle and priority with their wildcards, the four
                    checks in order (``BLOCKED``, ``MAX_SDU``, ``GATE_CLOSED``, ``METER_RED``), the
                    blocked, closed and mark-all-red latches and their clears, the six filter counters
Stream gates        admin states, lists on PTP time with the old list's last whole cycle held until
                    the base time, refused changes, stops on every PTP set or offset, octet allowances
                    per entry, the IPV class, ``GATE_STATUS`` and the operational registers
Flow meters         committed and excess buckets with coupling, color-aware and color-blind
                    coloring, drop-on-yellow, ``METER_C_TOKENS`` and ``METER_E_TOKENS``
==================  ==================================================================================

Stream identification, generation and recovery are followed per FRER function as a set of
explanations. Each explanation is one state of the function together with its verdict on every
frame that egress has not yet settled. An explanation splits where the specification leaves the
outcome open: two operations of one function whose pipeline windows overlap (a frame's window
runs from its end to 2 us later, a register access takes its last 0.2 us), a copy whose
admission the model cannot be sure of, and a reset timer tick that may fall on either side of a
frame. Frames of one ingress port keep their order. A copy seen on egress keeps only the
explanations in which its frame passed with that number, and a copy passed over or never sent
keeps those in which it did not. Reads of the function window are checked in pipeline order
against every explanation still open, and drop it when they disagree. A frame's fate is settled
once every explanation agrees on it. The model reports an error when no explanation is left, and
stops following a function that holds more than 256 at once. Admission is taken as sure only
when upper bounds on the queue and the buffer (every copy not yet seen leaving, a maximum frame
on every other port) keep every rule. Copies of two frames with identical bytes are told apart
by queue order, so the tests mark each path's copies in their payload.

Stream filtering takes the other course. Where a gate's state, an octet allowance, a latch or a
meter's color is in doubt, every course of the frame is accepted and the state keeps the union of
their effects. A bucket is kept as an interval, which widens by the refills that may fall inside a
frame's 2 us window and closes again when both ends reach the bucket's size. Counters are
compared with the range between the frames that surely came before the read and those that may
have. The tests keep frames away from entry boundaries and meter thresholds where they want exact
checks.

The model is timing-aware where the specification leaves a window. A header lookup may happen up
to 2 us after the frame's 64th byte, and a learn may take effect up to 2 us after the frame's end.
Where a lookup falls inside the window of a learn or an aging pass, both outcomes are accepted. A
receive reset asserted less than one receive clock after the edge that samples ``rx_dv`` low
discards the frame as ``RX_RESET``, one asserted four clocks or more after ``rx_dv`` falls leaves
it received, and one in between may do either. The model therefore makes a frame's copies only
once a reset can no longer reach it, and a reset that comes earlier takes back the frame's counts
and its learn. A copy seen on egress settles its frame as received at once. The model may also
have to decide a frame before its 2 us end window has passed, when a copy on another port needs
the frames ahead of it. A port that is down so far in that window can then still come up before
the window ends, so the copy is optional, and a port that goes down later inside the window makes
the copy optional too. A ``PORT_MM_CTRL`` write takes effect between mPackets, so the status it
causes is accepted up to one maximum frame later. Verify waits are timed by the shared 1 ms tick,
so each lasts from ``verifyTime`` to ``verifyTime`` plus 1 ms. Gate events take effect 1 to 4 core
cycles after the time bus reaches them, and up to 8 cycles more while an accepted change is taken
in. An event less than one core cycle after the event before it, which only an entry cut by a base
time allows, may take effect one cycle later still. A base time between 1 and 2 us ahead may be
accepted or refused, and the model then stops predicting that port's gates. A lower class going
ahead of a waiting frame, and a preemptable mPacket that goes on whole while an express frame
waits, are errors only where the waiting frame was surely offered: gate open and fitting around
every event of the window, hold released, credit not negative and no change in its first 64
cycles. Hold rises a hold lead before every event that is a SetAndHoldMAC entry or closes the
gate of a preemptable class, as soon as the event is one of the next four events, even with a
release or a swap before it. Hold raised ahead of a close falls as the close takes effect, and
hold set by a SetAndHoldMAC entry stays until a release or a swap. When hold is up at a release
or a close and the next such event is among the four events after it and within the hold lead,
hold stays asserted and ``MM_HOLD`` counts no rise. Only a gap that exceeds the lead by less than
one step of the time bus may count either way. A preemptable frame that starts as hold falls may
have been chosen before hold rose and held back by express frames, a verify or a respond, so
its fit is checked at any moment from its arrival, or from the end of the preemptable frame
before it, up to its start. Queue occupancy is not modelled, so copies refused for congestion
(``ADMISSION``, ``NO_DESC``, ``NO_BUFFER``) are accepted wherever the DUT counts them, as long as
the totals reconcile. The model does not predict transmit watchdog timing, interrupt status other
than ``VERIFY_FAIL``, ``TX_TS`` and ``FRER_LATENT``, the PTP clock (it follows samples of the time
bus), queue depths or free counts. Those are checked by directed tests.

``make model-test`` runs the model's own test (``dv/model/test_model.c``) on cases whose expected
values were worked out by hand from the specification.

Test frames are built with scapy by ``dv/tests/cases/gen_cases.py`` and written as pcap files at
test time. Egress captures are written as pcap, decoded by tshark and their FCS checked with
zlib's crc32 (``dv/scripts/check_egress.py``).

Unit tests
----------

===================  =============================================================================
Test                 What it checks
===================  =============================================================================
``unit-common``      CRC-32 at 4 and 8 bits against a table model, round-robin arbiter against a
                     reference, synchronous FIFO, RAM wrappers in six shapes
``unit-cdc_fifo``    ten FIFOs at different clock ratios with random traffic, resets and flushes
                     of either side alone, order, loss and duplication, nothing crossing in reset,
                     the first transfer after each reset
``unit-cdc_fifo_x``  the FIFO in Icarus with every flop unknown at the start, as RTL and as a
                     netlist of Yosys's own gate cells, at twelve clock pairs: both halves
                     leave the first reset with every output but the read data known, pass three
                     entries, and do so again after a reset of each half alone
``unit-writer``      1,500 frames of 1 to 1,600 bytes at every pace, cell boundaries, allocator
                     running dry at the start and in mid-frame, header done before and after the
                     end, buffer contents and cell chains
``unit-reader``      dequeue, prefetch, release, every editing case, MAC back-pressure, a trunk at
                     line rate under late buffer grants, the host port unedited, R-TAG insertion
                     on the spur reader with the wire length of short frames that lose their tag
                     and of frames that reach 1,532 bytes
``unit-sched``       strict priority, express and preemptable split, hold, the short-frame rule
                     during verify with and without R-TAG insertion, the offer hold-off, port
                     down, frames reaching an empty queue shortly before a close, and the order of
                     one class's frames when the enable is cleared, or ``PORT_PREEMPT`` moves the
                     class to the other path, while a frame of it is open there (in both
                     directions, then random modes and frame times under a check of every take)
``unit-gate``        the gate engine against the bench's own model of the list arithmetic: 64
                     entries of 40 ns after reset, swaps in mid-cycle, every refused change, time
                     steps back and forward, hold lead and hold at swaps, fit check cases with a
                     frame that never fits, the R-TAG allowance, the hold lead of an express class
                     under preemption at ``addFragSize`` 0 and 1, hold ahead of a SetGateStates
                     close of a preemptable class and its fit, ``TX_OVERRUN``, none on the host
                     port for a frame busy across its gate's close, shaper credit (with a last
                     frame dequeued before its preamble), a second boundary, far events that the
                     walker appends behind a burst of short entries
``unit-merge``       a spur and a trunk port with a link partner model: every mPacket compared
                     byte for byte with a model of the specification, the cut decision checked at
                     every legal byte boundary, random express, preemptable and hold traffic at
                     ``addFragSize`` 0 to 3, verify success, failure and late responds, express
                     and hold requests placed on one nibble or byte around the minimum fragment
                     and at a frame's end (see below), jabber in a fragment, underruns, transmit
                     disable with a frame open, the worst express wait for the wire, and two
                     express frames in a row, whose reader needs 30 cycles to start, ahead of a
                     continuation and of a new preemptable frame. A respond, and our own verify,
                     that become due while an express frame is being fetched go after that
                     frame. No preemptable mPacket may start while an express frame has waited
                     more than 4 cycles at its reader. The shaper window is checked against the
                     pins as in ``unit-spur_mac``, with no window for verify and respond
``unit-spur_mac``    the spur port with the merge sublayer disabled: codec, FCS, guards, resets,
                     a transmit reset released while the transmit clock is stopped, a transmit
                     re-enable while the watchdog still drains and flushes (a frame offered then
                     waits and goes out whole) and while a stall flush waits for a stopped clock
                     (the port reads up for 10,240 cycles, then drops the frame), and the
                     shaper window of every burst (``sts_tx_active`` from the first preamble lane
                     to the last FCS lane on the pins, at most 15 ns late at either end and
                     within 5 ns of the burst's length), after an idle line and back to back;
                     ``rx_er`` on a preamble or SFD nibble, a jabber cut-off and a receive
                     timeout before the SFD (as ``RX_DISABLED`` while receive is off) and after
                     byte 1,522, ``rx_er`` past byte 1,522; then, with the merge sublayer
                     enabled, ``rx_er`` in the preamble, SMD or count byte of start fragments
                     and continuations, and a flood of 1,500 bursts of 5 nibbles as in
                     ``unit-trunk_mac``
``unit-trunk_mac``   the trunk port with the merge sublayer disabled: codec, FCS, resets, a
                     transmit reset released while the transmit clock is stopped, and the shaper
                     window as in ``unit-spur_mac``; ``rx_er`` on bytes 100 to 1,599 of a
                     1,600-byte frame, a receive reset past byte 1,522 and one four clocks after
                     the burst, ``rx_er`` on a preamble byte or the SFD; then, with the merge
                     sublayer enabled, ``rx_er`` in the preamble, SMD or count byte of start
                     fragments and continuations and on an SMD-E, and a flood of 6,000 bursts of
                     3 byte times (runts, bad SMDs, start fragments, receive switched off and
                     on) while the event port takes each event only after 38 cycles, every count
                     checked
``unit-bqm``         29 clients, arbiter bounds under a storm, allocator, queues, reference counts,
                     flush, admission with ``QUEUE_MAX_SDU``, head lengths
``unit-bqm_pick``    the registered pick under hold patterns of one to three cycles in four and a
                     random enable, the share of every client and its wait in grants to others
``unit-ts``          timestamps on 8 spur and 3 trunk lanes with random line clock phase, up to
                     100 ppm offset and random PHY latencies, each within one core cycle of the
                     modeled SFD edge, also after ``rx_er`` in the preamble or on the
                     delimiter; the receive store, transmit tracking and FIFO, with frames taken
                     while the other path's delimiter is pending; pMAC frames sent with an SFD
``unit-stream_id``   8,809 lookups against a table model with entries rewritten under lookups
``unit-frer``        about 343,000 frames against a model of the vector recovery algorithm: wrap
                     with out-of-order duplicates, the tick meeting a frame of its function at 16
                     offsets, a refused leading copy at the wrap, reset timeout, rogue numbers,
                     latent errors, timer registers written on a live function, full rate for
                     3 ms, generation, R-TAG editing, and 60 replication runs of 240 numbers
                     over two paths at history length 32, whose skew walks to 30 both ways as in
                     ``top-frer_replication_1``, across the wrap with copies lost on both paths,
                     every number passing exactly once
``unit-fdb``         hash collisions, full buckets, static entries, concurrent learns of one
                     address, station moves, aging, every software command and commands racing
                     learns, lookups in order, full table dumps against a model
``unit-hdr``         parsing of tags, priority tags, trap and PTP, membership, receive disabled,
                     host posts with their receive enable and with a mask that is empty or names
                     port 14 alone, throughput of one frame every 8 cycles
``unit-fe``          drop counting, learning only from good frames, port down, admission results,
                     the Qci unit in front of the decision stage passing every frame, dropping
                     every frame at a closed gate in one phase, and host port drops counted one
                     for one as ``PORT_DOWN`` at port 14 between the frames' counts
``unit-regs``        every register with its reset value, pslverr cases, W1C against events in
                     every cycle, interrupts, an access in the first cycle after reset
``unit-mib``         random events from 19 sources, merged events of the counting sources,
                     same-counter forwarding, octet carries, the high-word latch, and every
                     source busy in every cycle under back-to-back reads, where no source may
                     wait more than 38 cycles
``unit-time``        the PTP clock cycle by cycle against a model at four rates, set, capture,
                     offsets across second boundaries, 1PPS edge and width
``unit-host``        injection at edge lengths with FCS, extraction with back-pressure, pslverr
                     cases, the receive enable taken at the ``HOST_TX_CTRL`` write and turned
                     over during the data words, and transmit disabled: the ready frame
                     abandoned, frames offered while down taken and dropped, a frame cut in its
                     middle dropped to its end after the port is back up, each counted once
``unit-reassembly``  fragment streams on all 14 ports at once with 18 kinds of fault (lost,
                     duplicated and reordered fragments, bad counts, starts while open, orphan
                     continuations, lost finals and lost starts, cut and runt mPackets, empty
                     fragments, oversize, bad FCS), every byte and counter against a transaction
                     model, the three reassembly counterexamples of the merge link model, oversize
                     frames cut at their end or aborted by a start fragment or a bad count after
                     byte 1,522, a stalled event port, a core reset with frames open, a
                     layout-size copy, and a flood of empty and one-byte mPackets raising every
                     event kind on all 14 ports at once (an mPacket every 10 cycles on a trunk and
                     every 80 on a spur) for 211,000 cycles while the event port takes each event
                     only after 38 cycles
``unit-qci``         the region 11 map with reset values, masks and pslverr cases, filter match
                     order and wildcards, each Qci drop reason, the blocked, invalid-rx and
                     octets-exceeded latches and their clears, filter counters, IPV classes, and
                     random gate lists, list changes that cut a cycle or hold, refusals and a
                     time step, with every gate output checked each cycle against the bench's
                     model of the list arithmetic
``unit-meter``       meter registers and bucket fills, every color path, drop-on-yellow,
                     mark-all-frames-red, coupling, 3,000 frames of one meter meeting its
                     refreshes with token conservation checked apart from the model, 60,000
                     random frames on 16 meters against a model of MEF 10.3, the committed
                     and excess rates against the formula of the specification, and a meter at 1
                     and 0.5 Mb/s under 4 Mb/s of 100-byte frames for 8 ms, whose passed frames
                     must be within two of the burst plus 1.5 Mb/s
===================  =============================================================================

``make unit-NAME UNIT_SIZE=layout`` builds a unit testbench in a folder of its own with every
table size of ``syn/layout_params`` that its top declares as a parameter. ``unit-fdb`` then runs
with 256 FDB entries (64 buckets, with the hash of the interface specification, and a READ or
any command with an index of 256 or more refused), ``unit-bqm`` with 512 cells and 512
descriptors, and ``unit-qci`` and ``unit-meter`` with 8 stream gates (and, in a further run of
``unit-qci``, with 4). The Qci bench folds the gate numbers of its full-size tests onto the
gates it has and checks the refusal of a gate number past the table in ``GATE_SELECT`` and
``FILTER_CTRL``. These runs passed on seed 1 together with the full-size runs, and they are not
part of ``make test``. The Qci bench also takes the meter count (8). It folds meter 10 of its
full-size tests onto the meters it has, checks the refusal of a meter number past the table in
``METER_SELECT`` and ``FILTER_CTRL``, and expects the sweep to issue nothing on the steps past
the last meter, so its bound checker runs at 8 meters. It declares no filter count, because its
cases use filters up to 71 in a priority order that folding would break, so it keeps 128 filters
at every ``UNIT_SIZE``. The smaller filter table runs in the layout build of ``tb_top`` instead
(see "Layout build").

Requests on one nibble
~~~~~~~~~~~~~~~~~~~~~~

The top level cannot put a request on a chosen nibble (see "Top-level tests"), so
``unit-merge`` places it with exact timing, on the spur (MII nibbles) and on the trunk (GMII
bytes). It follows the lanes that the merge sublayer writes into the transmit FIFO. A lane's core
cycles run up to and including its write, and the cycle after a byte's last lane still belongs
to that byte, because the sublayer pulls the next byte and decides the cut in that cycle. The
testbench drives the request a fixed number of cycles after the write of the lane before the
target, which lands in the middle of a nibble or on the second cycle of a byte, and fails unless
the request reaches the sublayer in the target lane. An express frame counts from its first byte
at the sublayer, and hold from its rise as the sublayer sees it.

Each case sends a 300-byte preemptable frame at ``addFragSize`` 0, so the minimum fragment is 60
bytes. The expected line comes from the transmit rules alone: the fragment ends at the first
byte boundary at or after the request that leaves 60 bytes behind it and 64 ahead. Every mPacket
of the case is compared byte for byte with the one the rules give, with its SMD-S or SMD-C, frame
and fragment counts, mCRC or FCS. Hold is released 30 byte times after the line falls idle, and
the continuation must not start before that. The bound checker of the merge sublayer counts the
same lanes (``c_merge_request_last_nibble``, ``c_merge_request_before_last_nibble`` and
``c_merge_request_minimum_nibble``, and the ``_byte`` forms on GMII).

For an express frame the testbench also checks the wait from the request to its first preamble
lane on the pins. The wait covers the request's own lane, the lanes after it in the mPacket and
the 12-byte gap. It may exceed that by up to one lane, because the request comes up to one lane
before its lane is written, plus the FIFO crossing of 4 line clocks, the 20 ns of the choice and
the half lane of the line monitor, which samples on the falling edge. The express frame's first
lane must also reach the pins within 4 line clocks of its write. Every case passed on seed 1
with the same line at both widths, for express and hold alike. The table gives each wait in lane
times, with the lanes after the request's own lane in parentheses. The last row is an express
frame only, on a continuation left by an earlier express frame that cut the start fragment at
its minimum.

============================================  =======================  ========  =======================  ==========  ==========
Request on                                    MII                      GMII      Line                     Wait, MII   Wait, GMII
============================================  =======================  ========  =======================  ==========  ==========
the lane before the one reaching the minimum  low nibble of byte 60    byte 59   cut after 60 bytes       38.99 (33)  21.87 (17)
the lane reaching the minimum                 high nibble of byte 60   byte 60   cut after 60 bytes       37.99 (32)  20.94 (16)
the lane after it                             low nibble of byte 61    byte 61   cut after 61 bytes       38.98 (33)  20.69 (16)
the lane before the last                      low nibble of byte 300   byte 299  frame ends whole         30.98 (25)  17.87 (13)
the last lane                                 high nibble of byte 300  byte 300  frame ends whole         29.98 (24)  16.69 (12)
the last lane of a continuation of 240 bytes  high nibble of byte 240  byte 240  continuation ends whole  29.99 (24)  16.69 (12)
============================================  =======================  ========  =======================  ==========  ==========

The crossing from the write to the pins was 3.98 line clocks on MII and 2.94 to 3.06 on GMII.

Cover points
------------

These are the corner cases the tests must reach. Each is hit by the test named, which either
counts it in its log or forces it by construction. ``dv/coverage/cover_points.txt`` ties every
row to the cover properties of the bound checkers (the ``c_`` names) or to the line its test
prints when it counts the case, and ``make coverage`` reports the hits of every row (see Code
coverage below).

==========================================================  ========================================
Cover point                                                 Hit by
==========================================================  ========================================
header done in the same cycle as the frame's end            ``unit-writer`` (forced, counted)
allocator dry at a frame's first byte, and mid-frame        ``unit-writer``, ``top-cell_drain``
dequeue racing a flush of the same queue                    ``unit-bqm`` (both outcomes counted)
two releases of one multicast frame in one cycle            ``unit-bqm``
last free cell allocated while a splice lands               ``unit-bqm`` (16 offsets)
descriptors exhausted by a broadcast flood                  ``unit-bqm``, ``top-desc_flood``
learn into a full bucket, two learns of one address         ``unit-fdb``
FDB command racing learns                                   ``unit-fdb``
W1C write in the same cycle as its event                    ``unit-regs`` (every cycle of the write)
counter read and increment of one counter together          ``unit-mib``
FIFO reset of either side shorter than a clock cycle        ``unit-cdc_fifo``
jabber cut-off and re-enable during a burst                 ``unit-spur_mac``, ``top-jabber``
transmit clock stopped in mid-frame                         ``unit-spur_mac``, ``top-tx_watchdog``
every line domain reset alone in mid-traffic                ``top-reset_lines``, ``top-reset_core``
frame on the first receive edge after a reset               ``top-reset_lines``, ``top-reset_core``
frame forwarded just after a trunk transmit reset ends      ``top-reset_tx_release``
class 7 frame enqueued during a spur's gap                  ``top-congestion`` (counted)
every egress edit (insert, remove, VID 0 rewrite)           ``unit-reader``, ``top-vlan``
request one nibble before the minimum fragment              ``top-blocking`` (counted)
request on the nibble completing the minimum                ``top-preempt_corners`` (counted)
request on the last nibble of a frame                       ``unit-merge``
123-byte continuation, request as it starts                 ``top-blocking`` (counted)
express frame arriving during verify                        ``top-preempt_corners`` (counted)
jabber cut-off in a preemptable fragment                    ``top-preempt_corners``
start fragment while a frame is open                        ``top-preempt_errors``
receive reset between two fragments of a frame              ``top-preempt_resets``
receive reset before a fragment's end enters the FIFO       ``top-preempt_resets`` (counted)
transmit reset while a preemptable frame is open            ``top-preempt_resets``
gate interval of 40 ns, window shorter than a frame         ``top-gates``
gate closed by an entry of 40 ns only                       ``top-gate_cases``
new base time inside a cycle of the running list            ``top-gates``, ``top-gate_cases``
swap while a preemptable frame is held                      ``top-gate_cases`` (both first entries)
change pending across a PTP step                            ``top-gate_cases``
SetAndHoldMAC close 70 us after the window opens            ``top-gate_spur``
swap closing the gate of a frame on the wire                ``top-gate_cases``
shaper credit at its high and at its low limit              ``top-cbs``
SFD edge at every phase of the core clock                   ``top-timestamps`` (ten bins, counted)
skew of 30 numbers with either trunk leading                ``top-frer_replication_1`` to ``_3`` (counted)
sequence wrap with duplicates out of order                  ``top-frer_cases_1``, ``top-frer_replication_1`` to ``_3``
copy refused at admission, other path's copy passes         ``top-frer_cases_1`` (counted)
number outside the history above and below                  ``top-frer_cases_3``
reset timer run-out with no frame after it                  ``top-frer_cases_3`` (``FRER_STATE`` read)
latent error test on a silent path                          ``top-frer_cases_4``
several entries matching one frame                          ``top-stream_id`` (counted)
R-TAG inserted after a VLAN tag                             ``top-frer_cases_2``
frame longer than the octets left in a gate entry           ``top-qci_2``
closed due to invalid rx latched and cleared                ``top-qci_1``
mark-all-frames-red latched, refill, then cleared           ``top-qci_1``
IPV class of an open gate entry                             ``top-qci_2``
==========================================================  ========================================

Top-level tests
---------------

Every top-level test runs under ``dv/tb/tb_top.sv`` on one of two builds of the same RTL: the
full-size switch (12 spurs, 2 trunks), or the small build with spurs 0 to 3, trunks 12 and 13 and
every table at its full size. The second column of ``dv/tests/top_tests.txt`` names the build of
each test, and "Run time" gives the list with the reasons. Every egress frame is matched by the
reference model, every counter is reconciled at the end, and every capture is decoded by tshark
with its FCS checked.

Each PHY model also plays the link partner's MAC merge sublayer. It answers the switch's
verifies, verifies the switch, and sends preemptable frames as SMD-S and SMD-C mPackets, cut at
chosen legal points or preempted by its own express frames. Faults are planted per fragment: a
lost fragment, a wrong fragment or frame count, a bad mCRC, a raw mPacket with any delimiter,
``rx_er`` (also on the preamble and SMD of a start fragment), a stopped clock or a cut burst. On
its receive side it reassembles the switch's mPackets and checks each delimiter, count, mCRC, FCS, preamble length and gap, the minimum
fragment and remainder, and that no verify or respond falls inside a preemptable frame. It also
replays the receive rules of the specification on its own mPackets, and its counts of
``MM_ASS_ERROR``, ``MM_SMD_ERROR``, ``MM_ASS_OK``, ``MM_FRAG_RX`` and ``MM_FRAG_TX`` must match
the switch's. The reference model sees every mPacket of both directions as well.

The mPackets that leave the switch are also written as pcap with link type 274 (Ethernet
mPackets) and decoded by tshark's fpp dissector, whose delimiters and fragment counts must agree
with the testbench's. The dissector computes the mCRC differently (a CRC running over the whole
frame, first two bytes inverted), so ``dv/tb/check_mpackets.py`` checks mCRCs and reassembly by
the rule of the interface specification itself. ``make mm-loop`` runs two partner models back
to back on MII and on GMII, without the switch, as a check of the models. For diagnosis only, ``+mm_mcrc_head`` makes the partner model invert the first two mCRC
bytes instead of the last two. The tests in ``make test`` never set it.

The preemption tests run as separate processes and use directed phases rather than long random
runs, with maximum-length frames only where the phase needs them. The full-size top simulates
about 6 us per second of wall time, so a test must stay within about 4 ms of simulated time to
finish within the aim of about 12 minutes a test. The random traffic is therefore split into
three tests on their own seeds, ``top-preempt_random_1`` to ``top-preempt_random_3``. Each links
and verifies every line port of its build and sends three frames from each spur and 30 from each
trunk, half of a trunk's frames to the other trunk. Part 1 runs on the full-size build, so on all
14 line ports, and parts 2 and 3 on the small build. A part fails unless it split frames both
ways on spurs and on trunks. On seed 1, with all three parts at full size, they together cut 10
frames on spur egress and 23 on trunk egress, and the switch reassembled 15 frames on spurs and
54 on trunks, in 3.5 to 6 minutes of wall time each.

To aim a request at a given nibble, ``top-blocking`` and ``top-preempt_corners`` first send
express frames at random phases and take the mean time from the send to the byte boundary where
the switch cut, which is half a byte more than the request's own delay. The directed phases are
then aimed from that mean, and the fragment that was cut is checked against the aim. A request
on the last nibble of a frame cuts nothing, so the line cannot show where it fell. On seed 1 the
bounds of its delay, taken from the random cuts, were 605 and 800 ns wide against a nibble of
400 ns. The way of an express frame from the trunk to the spur's merge sublayer varies by more
than a nibble, and steering from the MII monitor cannot narrow it, because the monitor sees the
nibble only after the transmit FIFO. The two tests still aim at the middle of that nibble and log
whether the bounds place the request there. The cover point itself is counted by the merge
sublayer's checker in every test that binds it, and ``unit-merge`` hits it with exact timing.

The scheduled-traffic and timestamp tests set the PTP time first and give the model a sample of
the time bus after every set or offset. Where they need preemption they set ``disableVerify``,
because verification is the subject of the preemption tests, except ``top-fit_verify``, which
needs a port that verifies. They take the model's latest start as 5 us after the
moment the port could take a frame, which covers the 4 us start allowance of a spur, except
``top-cbs``, which runs on trunks only and takes 2 us. ``top-timestamps`` works out the exact
PTP time of an instant on its own. It reads the bus in two successive cycles, whose step of 2 or
3 ns tells the half-nanosecond fraction at the nominal rate, and counts forward from that cycle's
rising edge. The PHY models report the clock edge that sampled the SFD's last nibble or its only
byte and move it to the medium by their own latency, which the test also writes into
``RX_PHY_LATENCY`` and ``TX_PHY_LATENCY``.

A frame that the scheduler starts under its own rules must never overrun its gate. Every
scheduled-traffic and preemption test (``top-gates``, ``top-gate_cases``, ``top-gate_spur``,
``top-cbs``, ``top-fit_verify``, ``top-fit_preempt``, ``top-blocking`` and ``top-preempt_*``)
therefore reads ``TX_OVERRUN`` of every line port once its traffic has drained and fails on any
count, apart from the model's reconciliation of the counter. The one exception is the swap under
a frame in ``top-gate_cases``, which must leave exactly one on trunk 12. ``top-gates`` puts
every base time at least 400 us (spurs) or 40 us (trunks) after its change is written, so that
no frame from before a change is still on the wire at its swap, where an overrun is allowed.

===========================  ==========================================================================================
Test                         What it checks
===========================  ==========================================================================================
``top-smoke``                spur to spur, trunk to spur and spur to trunk after learning, flooding of unknown unicast
                             and broadcast
``top-registers``            every register's reset value and access type, pslverr cases, unmapped counters, write-only
                             reads, re-enables that are not counted
``top-latency``              an express 64-byte frame from a trunk to an idle spur, measured from its last ingress byte
                             to ``tx_en`` (``latency_trunk_to_spur_ns``), against 2 us
``top-vlan``                 VLAN membership, tagged and untagged egress, priority tags, host copies unedited
``top-aging``                learning and aging with a short ``AGE_TIME``
``top-host``                 injection to several ports, extraction of trapped frames
``top-host_pop``             ``HOST_RX_POP`` in mid-frame, after a whole frame and with nothing ready
``top-host_controls``        port 14's own controls: receive disabled while two frames are injected (both dropped as
                             ``RX_DISABLED``), injection masks of 0 and of port 14 alone (``NO_DEST`` at port 14 for each),
                             a 1,518-byte trapped frame held by a gate list on port 14 that opens class 0 for 1 us in
                             10 us (``TX_OVERRUN`` of port 14 stays 0), and transmit disabled with a frame in the
                             extraction buffer and two queued (nothing left to extract, queue depth 0, those three and
                             one forwarded afterwards counted as ``PORT_DOWN``)
``top-congestion``           several spurs to one spur, strict priority, a class 7 frame enqueued during a gap going
                             first, admission drops. The gap case is counted when the class 7 frame starts on the trunk
                             after the spur's last frame ended and leaves ahead of a class 6 frame that was waiting
``top-traffic``              random traffic on all 14 ports and the host port, static multicast entries, learning,
                             VLANs, congestion
``top-errors_rx``            bad FCS, runts, ``rx_er``, oversize on a trunk
``top-jabber``               jabber cut-off, frames while cut off, the counted re-enable
``top-rx_timeout``           a receive clock stopped in mid-frame
``top-rx_reason_long``       the reason of a burst past 1,522 bytes taken from the whole burst. On trunk 12, 1,600-byte
                             frames with ``rx_er`` on byte 100, 1,521, 1,522, 1,523, 1,530 or 1,599, counted from 0 at
                             the DA (``RX_ERROR``), a receive reset asserted at byte 1,560 and released after the burst
                             (``RX_RESET``), one four clocks after ``rx_dv`` falls (``OVERSIZE``), and a preemptable
                             frame in a 1,000-byte SMD-S fragment and a 600-byte continuation with ``rx_er`` on byte
                             1,560 (``RX_ERROR`` and ``MM_ASS_ERROR``). On spurs 1 and 2 at the same time, a jabber
                             cut-off at byte 1,552 (``JABBER``) and a receive clock stopped at byte 1,540
                             (``RX_TIMEOUT``). Every drop counter, ``RX_FRAMES``, ``RX_CUTOFF`` and ``MM_ASS_ERROR`` of
                             the port are read before and after each case, and only the expected ones may move
``top-rx_reason_preamble``   faults before the SFD, counted like the same faults in the frame, with the counters read as in
                             ``top-rx_reason_long``. Trapped frames with ``rx_er`` on the first preamble symbol, a middle one
                             and the SFD (either nibble on a spur), on trunk 12 and spur 1, and the same with an SMD-S in
                             place of the SFD on trunk 12 and spur 0 with the merge sublayer enabled (``RX_ERROR``, and
                             ``MM_ASS_ERROR`` for the SMD-S). Spur 2 with 60 preamble bytes against a ``JABBER_LIMIT`` of
                             40 (``JABBER`` and ``RX_CUTOFF``), and spur 3 with its receive clock stopped for 12 us after
                             3 and after 10 preamble nibbles, then the rest of the burst, which must be ignored
                             (``RX_TIMEOUT``). Each port receives a good frame afterwards
``top-tx_watchdog``          a transmit clock stopped in mid-frame; the rest of the old frame never leaves
``top-tx_max_bytes``         the byte limit of one transmission, preamble and SFD included
``top-tx_reenable``          spur 1 brought back up by ``PORT_REENABLE`` 8 us after a stall cut-off (its transmit clock
                             running again) and after a byte-limit cut-off, and by ``PORT_CTRL`` 8 us after a transmit
                             disable in mid-frame. A 64-byte frame from trunk 12 that has arrived 4 us after each must be
                             sent, and only the three cut frames count as ``PORT_DOWN``
``top-reset_lines``          spur and trunk receive and transmit resets, each alone in mid-traffic, with a frame on the
                             first receive edge after each recovery window
``top-reset_rx_end``         on spur 2 and trunk 12, receive resets after the end of 64-byte and longer ordinary frames:
                             before the end is written into the receive FIFO (the frame is dropped as ``RX_RESET`` and its
                             SA is not learned, shown by a flood to it), four clocks or more after ``rx_dv`` falls (the
                             frame is forwarded) and in between (either), with ``RX_FRAMES`` and ``RX_RESET`` read after them
``top-reset_port``           port disable and enable under load
``top-reset_core``           the core reset in mid-traffic, an APB access in the first cycle after it and a frame on
                             the first edge after the recovery window
``top-reset_tx_release``     trunk 13's transmit reset in mid-frame and mid-traffic, ``PORT_STATUS`` read in the first
                             cycle after the reset ends, then a 64-byte frame from trunk 12 with the release swept in
                             2.5 ns steps across the moment the frame is forwarded, which a sweep of the ``PORT_CTRL``
                             transmit enable finds first. Every frame must be sent whole or counted once as
                             ``PORT_DOWN``, and the release may lose a frame only up to 10 ns (the end of a transmit
                             reset) earlier than the enable does
``top-line_rate``            all 14 line ports receiving back-to-back 64- and 1,522-byte frames at once, forwarded to
                             partner ports of the same speed, with no drop allowed
``top-desc_flood``           a minimum-frame broadcast flood that runs out of descriptors and is counted
``top-cell_drain``           overload that empties the free cell list, then ``FREE_CELLS`` back at rest
``top-short_frame``          a 64-byte frame whose header finishes after its end
``top-bad_sa``               a frame with a corrupted SA and a bad FCS leaves the FDB unchanged
``top-ptp``                  the PTP clock's time bus, 1PPS and time-valid outputs cycle by cycle against a model of the
                             specification through a set, a rate trim, offsets across second boundaries and a capture
``top-cases``                the scapy-built cases (trap and PTP, static FDB, full bucket, host injection) replayed
                             from pcap, each with its own configuration
``top-blocking``             maximum-length preemptable frames from a trunk saturating spur 0, express frames from trunk 13
                             and spur 1 at random phases and at directed ones (a cut leaving a 123-byte continuation with a
                             request as it starts, a request one nibble before the minimum fragment in a start fragment and
                             in a continuation, the last nibble of a frame), then trunk 13 under back-to-back preemptable
                             frames with express frames from two spurs; prints ``blocking_spur_ns`` and ``blocking_trunk_ns``,
                             the worst time from an express frame's last ingress byte to its SMD-E, against 125 us on the spur
``top-preempt_random_N``     preemptable and express traffic both ways on every line port of the build, with random preemption points on
                             the partners' side and express frames splitting the switch's own, random ``addFragSize`` on both
                             sides, verifies from two partners answered; N is 1 to 3, each part on its own seed with three
                             frames from each spur and 30 from each trunk, and at least one split frame each way on spurs and
                             on trunks
``top-preempt_errors``       on spur 2 and trunk 12: a lost fragment, a repeated and a swapped fragment count, a bad mCRC, an
                             unknown SMD and a bad fragment count byte between two fragments, the merge link counterexamples
                             (final fragment lost with nothing after it, final fragment and next SMD-S lost, a start fragment
                             while a frame is open), with the MM counters read after each case; verify started while the other
                             side sends a maximum-length preemptable frame, in both directions
``top-preempt_corners``      ``addFragSize`` 1 on a spur with requests on the nibble that completes the minimum fragment and on
                             the last nibble of a frame, an express frame while the partner holds its respond behind a long
                             frame, a jabber cut-off in a continuation, a verify that fails at ``verifyTime`` 1 ms and
                             ``verifyLimit`` 1 with its counter, interrupt and plain frames after it
``top-preempt_resets``       spur and trunk receive resets in a fragment, between two fragments and one receive clock after a
                             fragment's end, with the drop reasons read after them (the reset after the end is counted
                             when it falls between the edge that samples ``rx_dv`` low and the next one and adds one
                             ``RX_RESET`` drop), transmit resets in a fragment and during
                             an express frame between two fragments, each followed by an access, a new verify and a frame
``top-preempt_order``        trunk 12 with preemption active and class 0 preemptable: a class 0 frame A cut by class 7
                             frames, and a class 0 frame B injected after the enable was cleared, or after class 0 was
                             made express, while A is open between its fragments, and after class 0 was made express
                             0.6 us into A. In each case A's last fragment must leave before B (class order on a port)
``top-gates``                random lists on spurs 0 and 1 and trunks 12 and 13 (1 to 6 entries, intervals of 40 ns, windows
                             shorter than a frame, cycles that cut or stretch the list), changed at random base times, most
                             inside a cycle of the running list, through 3.5 ms of traffic of all eight classes and a second
                             boundary; preemption active on spur 0 and trunk 12 with random preemptable classes, SetAndHoldMAC
                             and SetAndReleaseMAC entries on three ports; ``GATE_STATUS`` after every swap, the operational
                             registers and entries read back at the end
``top-gate_cases``           gates open and hold released after reset; the first list (open until its base time,
                             ``GATE_CHANGE`` and ``irq``, operational registers, ConfigChangeTime); refused changes (base in the
                             past or under 1 us ahead, no entries, a 39 ns interval or cycle, operation 3, nanoseconds of
                             10^9) with ``GATE_CHANGE_ERRORS``, ``GATE_ERROR`` and ``irq``; a base inside the old cycle (the old
                             list holding its last states, pslverr while pending, the new list exactly at its base, the
                             admin half holding the old list); PTP steps back and forward (gates open at once, a pending
                             change dropped, the admin half restarted); a frame that fits no window, then ``QUEUE_MAX_SDU``
                             and ``TX_MAX_SDU``; ``TX_OVERRUN`` by a swap under an express frame; a gate closed only by an entry of
                             40 or 72 ns, which no frame may run into; hold kept or released by a swap; on spur 0 a held
                             frame released by a swap to either kind of first entry
``top-gate_spur``            spur 0 with preemption active below class 7: a 1,522-byte preemptable frame against a 70 us
                             window closed by SetGateStates and a 400-byte one against a 70 us window closed by
                             SetAndHoldMAC (neither starts), and a 300 us window closed by SetAndHoldMAC (a 400-byte
                             frame cut by hold, the wire free at the close, the rest sent at the release)
``top-cbs``                  trunk 12 with class 5 reserved 100 Mb/s and class 4 250 Mb/s, both backlogged behind unshaped
                             class 1: the rate from first to last start within 1 % of the reserved rate (``cbs_class5_mbps``,
                             ``cbs_class4_mbps``); ``CBS_CREDIT`` polled to its high limit behind a class 1 frame and to its
                             low limit after a 1,522-byte frame; the credit still while the class's gate is closed
``top-fit_verify``           trunk 12 verifying with no answer from the partner and no preemptable class, so every class
                             takes the express path with the start allowance. Class 7 opens 10 us into each 20 us cycle
                             for 20 byte times more than a 64-byte frame needs, and one such frame waits for each opening.
                             The partner's verify, whose respond falls due, ends at one of 16 times from 200 ns before to
                             250 ns after the opening, and then the switch's own verify is started by 16 enables from
                             100 ns before to 275 ns after it. Every class 7 frame must start inside a window of its class
                             and end before its close, and at least one respond and one verify must meet the class 7 frame
                             back to back on the wire
``top-fit_preempt``          trunk 12 with preemption active: a 1,000-byte class 0 frame in a window 30 byte times longer
                             than its whole need, closed by a SetGateStates entry, and a class 7 frame that reaches the port
                             about 3 us after the window opens. The class 7 frame must cut the class 0 frame, and no
                             fragment of it may be on the wire at the close
``top-timestamps``           random PHY latencies with fractions on all 14 line ports, line clocks at random phase and up to
                             100 ppm off; receive timestamps of trapped frames from every port and transmit timestamps of
                             injected frames sent to every port (PTP frames of 82 to 118 bytes with a version 2 header, long
                             enough for the body of every message type), each against the exact PTP time at the SFD edge the PHY
                             model reports, less or plus the latency; prints ``timestamp_worst_cycles`` and fails above 1.0
``top-frer_replication_1``   part 1 of the replication target, one talker's stream of 64-byte frames arriving on both
                             trunks as two R-TAG'd copies for spur 0. The leading trunk sends a new number every 68 us,
                             just above the 67.2 us that a 64-byte frame with preamble and gap takes on the spur. The
                             skew grows by one number a slot while the other trunk pauses, and shrinks in bursts of 6
                             to 15 copies that are duplicates only. It walks to 30 with trunk 12 leading, then to 30
                             with trunk 13 leading, then to random targets, over 66 numbers that pass 0 at a random
                             point 12 to 26 numbers in, so that copies from before the wrap come after copies from past
                             it. Of the numbers, 8 % lose the copy of the lossy trunk, and the trunks swap that role
                             half-way with at least one loss on each. The test prints ``frer_duplicates`` and
                             ``frer_losses``, which must both be 0, checks ``PASSED`` and ``DISCARDED``, and fails if
                             it missed the skew of 30 either way, the wrap with late copies or a loss on either trunk
``top-frer_replication_2``   part 2, the same on its own seed with trunk 13 leading first, in ``make regress``
``top-frer_replication_3``   part 3, the same on its own seed with the first leader drawn at random, in ``make regress``
``top-frer_cases_1``         a wrap with duplicates out of order and late numbers on both trunks, and a copy refused by a
                             full class queue on spur 1 while the other path's copy passes. The refusal is counted by a log
                             line when the ``ADMISSION`` drops of spur 1 rise by exactly one while that copy arrives
``top-frer_cases_2``         generation on two trunks from 65,534 with the R-TAG after the SA and after a VLAN tag, a frame
                             keeping its own R-TAG, removal with and without a tag
``top-frer_cases_3``         rogue numbers above and below the history, the reset timer with ``FRER_STATE`` before and after
``top-frer_cases_4``         latent error detection passing while both paths deliver and flagging a silent path
                             (``FRER_LATENT_STATUS``, interrupt status bit 11, ``irq``, clearing)
``top-stream_id``            24 random entries over six MACs and two VIDs, six generation functions numbering from their own
                             bases, 60 random frames from four spurs and a trunk whose numbers on trunk 12 tell the handle
                             that the lowest matching entry gave, entries rewritten between frames, a trapped and an
                             injected frame that take no number
``top-qci_1``                every drop reason of stream filtering with the blocked, closed and mark-all-red latches and
                             their clears, with the filter counters and drop reasons read after them
``top-qci_2``                a three-entry gate list on PTP time with an octet limit and an IPV class met by frames at
                             chosen phases
``top-qci_3``                a meter at 4 and 2 Mb/s under 16 Mb/s of 100-byte frames for 2 ms, whose passed frames must
                             be within two of the burst plus 6 Mb/s (the run of ``unit-meter`` four times faster)
``top-mpacket_flood``        both trunks flooded at once for 2.5 ms, back to back with the 12-byte gap, by short bursts
                             in random runs of up to 200 of one kind: runts with an SFD, unknown delimiters, SMD-C with
                             a bad fragment count byte, start fragments of 2 to 8 bytes or the minimum fragment left
                             open, continuations with the right counts, with a wrong frame or fragment count and with
                             no frame open, corrupted mCRCs, and valid frames with an SFD, in one SMD-S mPacket or in 2
                             to 6 fragments. Ten storms of 2,000 bursts put the shortest bursts the receive path takes
                             on both trunks together (one preamble byte, 1 to 7 bytes after the delimiter, one idle
                             byte). Trunk 12 has verified and trunk 13 has verify disabled, and software reads the
                             merge counters of both trunks back to back throughout. Meanwhile every spur sends 64- to
                             200-byte frames at about three quarters of line rate to the next spur and to the trunks
                             (spurs 0 to 3 on the small build, where the test runs).
                             Every delivered frame is scored, every counter word of every port must have one model
                             value and match it, and the congestion drops must read 0
``top-absent_ports``         on the layout build, ``PORT_CTRL`` (3 as written at reset) and ``PORT_STATUS`` (``0xC``,
                             both directions in reset) of every absent port and 0 for the present ones after the walk;
                             a frame from trunk 12 to each spur and back, and three 100-byte frames through filter 31 and
                             meter 7 of 250 bytes, of which the third is red, with the filter's counters
``top-absent_flood``         on the layout build, a broadcast from trunk 12 that must reach spurs 0 to 3 and count no
                             ``PORT_DOWN`` at an absent port
===========================  ==========================================================================================

``top-frer_replication_1`` measures the replication target in ``make test``. A part covers the
whole target on its own, because it takes the skew to 30 both ways, passes number 0 with late
copies and loses copies on both trunks. The slot cannot be shortened, because the spur needs
67.2 us for each 64-byte frame, and reaching a skew of 30 both ways takes at least 60 new
numbers, so a part ends at about 4.9 ms of simulated time. Parts 2 and 3 repeat the target on
their own seeds in ``make regress``, and ``unit-frer`` checks the same walk of the skew over 60
runs of 240 numbers against its own model.

The FRER and Qci cases run as parts on their own seeds, and every part holds whole cases with
their stimulus, their checks and the model's checks at its end. The reset timeout case and the
latent error case need about 2.4 and 4.3 ms of simulated time, so each of them is a part of its
own. The reset case reads ``FRER_STATE`` 2.1 ms after its last frame, because a timer of 2 ms
runs out at the second tick after the frame that loaded it. The meter run of ``top-qci_3`` is the
8 ms run of ``unit-meter`` made four times faster (4 and 2 Mb/s under 16 Mb/s for 2 ms), so the
same count of frames passes and every frame is still scored by the reference model. On seed 1
both runs pass 23 of the 40 frames, which is two below the formula's 25 and so at the edge of
its tolerance, because the formula ignores the refill that a full bucket loses in the first
frames. The model, which both testbenches check every frame against, has the exact count.

The wall times below were measured on seed 1 with ``time make top-NAME``, three tests at a time
on the shared machine (load average 6 to 17), after one build of ``tb_top`` at full size, before the meter run
and the reset case were shortened. The tests with new cover lines ran on the same build.
``top-blocking`` and ``top-preempt_corners`` ran before a fix that moved the frame's end in their
last-nibble line by four bytes, and were not rerun after it. The widths of the bounds do not
depend on that fix.

=========================  ==========  =========  ======  ====================================
Test                       Simulated   Wall time  Result  Cover line printed
=========================  ==========  =========  ======  ====================================
``top-qci_1``              0.70 ms     3.2 min    passed
``top-qci_2``              1.80 ms     10.1 min   passed
``top-frer_cases_1``       1.85 ms     11.5 min   passed  copy refused at admission
``top-frer_cases_2``       0.80 ms     4.2 min    passed
``top-frer_cases_4``       4.34 ms     13.9 min   passed
``top-congestion``         2.10 ms     9.4 min    passed  class 7 frame in the gap
``top-blocking``           4.77 ms     24.7 min   passed  none (request delay bounds 605 ns wide)
``top-preempt_corners``    2.54 ms     13.4 min   passed  none (request delay bounds 800 ns wide)
``top-preempt_resets``     1.74 ms     9.8 min    passed  receive reset after the end (ports 2 and 12)
=========================  ==========  =========  ======  ====================================

``top-mpacket_flood`` must run until any backlog of counter events in the switch has reached its
steady state. A backlog can only build while both trunks raise events faster than they drain, so
each storm keeps the densest bursts on both trunks for about 110 us (45,000 core cycles), many
times the longest wait of an event kind, and the ten storms meet the spur traffic and the counter
reads in different phases. Between the storms, runs of up to 200 bursts of one kind at the 12-byte
gap pile up one kind at a time. The flood is 2.5 ms, about 24,000 bursts per trunk, 20,000 of
them in storms. On seed 1 at full size the test simulated 2.9 ms in 7.0 CPU minutes (6.9 us per
second) and passed, with 431 copies scored and 645 counter words, each with one model value,
matched. On the small build it simulated 2.87 ms in 3.7 CPU minutes and passed with 231 copies
and the same 645 counter words. The
reference model's ``icn_model_counter_range`` gives the range it allows for a counter word, which
the test requires to be a single value. The model used to allow ``MM_FRAG_RX`` either way for a
continuation with no frame open and for an SMD-C with a bad fragment count byte. It now counts the
first and never the second, as the receive rules say, and ``make model-test`` checks both.

The testbench cannot provoke ``TX_UNDERRUN`` from the pins, and it sends no oversize frame on a
spur because one takes 1.2 ms. The full-size top simulates a few thousand core cycles per
second, so the top-level tests cover milliseconds of traffic, not seconds.

Runs outside CI
~~~~~~~~~~~~~~~

``make regress`` runs the longer forms of tests whose target ``make test`` already measures at
its fixed seed. It is not part of ``.ci/run``. Every test that left ``make test`` or was
shortened is listed here.

==============================  ==============================  ==================================================
Run                             Where it is now                 Reason
==============================  ==============================  ==================================================
``top-frer_replication_2``      ``make regress``                the replication target is measured whole by part 1,
                                                                and parts 2 and 3 cost 4.9 ms of the full-size top
                                                                each
``top-frer_replication_3``      ``make regress``                the same
statistics of the skew walk     ``unit-frer`` (60 runs),        the vector recovery algorithm does not depend on
                                ``make regress``                the trunks, so its own model checks many more runs
                                (``unit-frer-long``, 600 runs)  than the top level can afford
meter run of 8 ms at 1 and      ``unit-meter``                  the meter's colors do not depend on the switch
0.5 Mb/s (was ``top-qci_3``)                                    around it, and ``top-qci_3`` keeps the same run
                                                                four times faster
reset case wait of 3 ms         ``top-frer_cases_3``, 2.1 ms    the timer of 2 ms runs out within 2 ms of the last
                                                                frame, and ``unit-frer`` tests the timer itself
==============================  ==============================  ==================================================

Run time
~~~~~~~~

``tb_top`` is built once per build folder for each size that a listed test needs (see "Small
build" and "Layout build" below), and ``make test`` then runs ``JOBS`` tests side by side,
the top-level tests first and the longest of them first, each with a wall-clock limit of 60
minutes. ``dv/scripts/run_tests.sh`` times every test with GNU time, the build of a unit
testbench included, and ``make test`` prints the sum and leaves the list in
``BUILD/tests/cpu_time.txt``, longest first. The full-size top is flattened into one model of
113.4 MB of C++ in 159 files. The start-up code is compiled at -O0, which saves about a minute of
CPU time on the two largest of those files alone (32.2 s at -O1, 17.3 s at -O0).

Verilator evaluates the model once for every instant at which any clock has an edge. The core
clock has two edges per cycle, and the line clocks, which run at random phase and up to 100 ppm
off, add 2.5 steps per core cycle on the two trunks (four clocks of 8 ns) and 0.3 on the twelve
spurs. Over 40 us of ``top-smoke`` under callgrind the model took 77,257 steps in 16,000 core
cycles, which is 4.83 steps per cycle, and each step ran the active region 3.8 times. An edge of a
line clock re-evaluates little of the design. The table gives the statements that each kind of
step runs, from the generated code.

=========================================  ==========================================================
Step                                       Statements run
=========================================  ==========================================================
core clock rising edge                     about 125,000 in the active and NBA regions, nearly all of
                                           the RTL and of the bound checkers
line receive clock rising edge             157 (the write side of the receive FIFO)
line transmit clock rising edge            about 2,850, almost all in the PHY model's capture, whose
                                           inlined locals are set up on every edge
falling edge of a line clock               only the PHY model's driver, and now on a core clock
                                           edge (see below)
every step                                 7,000 copies of sampled values for the checkers, the
                                           trigger computation and the test of 1,027 trigger groups
=========================================  ==========================================================

``--stats`` and the build log show no ``UNOPTFLAT`` warning, so no combinational loop is evaluated
as one block. A perf profile of ``top-smoke`` (cpu-clock at 499 Hz over the whole run, 45,259
samples) shows where the time goes:

=====================================================  =============
Code                                                   Share of time
=====================================================  =============
Active region, core clock (RTL and bound checkers)     43 %
NBA region, core clock (RTL and bound checkers)        22 %
Assertion-control queries in the Verilator runtime     14 %
Dispatch of the active region, every step              5 %
Sampled values of the checkers, every step             5 %
Memory allocation                                      3 %
Timing scheduler (clock and PHY processes)             2 %
Trigger computation and NBA dispatch                   3 %
=====================================================  =============

Every concurrent assertion asks the runtime whether it is enabled, killed, or passes or fails
reporting, about 2,370 calls per core cycle. Each call builds its mask in a loop over the eight
assertion types, which gcc unrolls only at -O3, so the runtime library is now built at -O3. That
took ``top-smoke`` from 91.0 to 80.0 s of CPU time in runs one after the other, and from 102.7 to
93.3 s in two runs side by side, so the gain is 9 to 12 %. Compiling the three generated files that hold
the per-step code (the active-region dispatch, the sampling and the triggers, 4 MB) at -O2 as
well did not pay, so the generated code stays at -O1. A multithreaded model (``--threads``) was not
built, because it spends more CPU time for less wall time, and the CI machine with two cores is
bound by CPU time. The checkers' share, their statements in the core-clock regions together with
the sampling and the assertion-control queries, is roughly a third of the run time.

The figures below were measured on the shared machine with the load average given. CPU time is
the better measure there. ``top-smoke`` simulates 665 us (266,000 core cycles). The builds used
two compile jobs with the flags of the row, and every build had its generated files ungrouped.

==============================================================  ========  =========  ===========  ============
Run                                                             CPU time  Wall time  Core cycles  Load average
                                                                                     per CPU s
==============================================================  ========  =========  ===========  ============
build of ``tb_top``, runtime at -O1, start-up code at -O0       1,445 s   25.7 min                10 to 16
runtime library rebuilt at -O3                                  10 s      11 s                    10
``make build-top JOBS=2`` as committed, empty ccache            1,421 s   16.9 min                11 to 13
``top-smoke``, runtime at -O1                                   91.0 s    150 s      2,920        11 to 13
``top-smoke``, runtime at -O2                                   92.3 s    93 s       2,880        9 to 11
``top-smoke``, runtime at -O3                                   80.0 s    81 s       3,320        10 to 11
``top-smoke``, runtime at -O3, the three per-step files at -O2  84.9 s    89 s       3,130        10 to 14
``top-smoke``, runtime at -O1, side by side with the next row   102.7 s   105 s      2,590        9 to 10
``top-smoke`` on ``make build-top`` as committed                93.3 s    95 s       2,850        9 to 10
``top-qci_3`` (2.19 ms), runtime at -O3                         324 s     748 s      2,700        13 to 15
``make top-frer_cases_3`` (2.42 ms), as committed               318 s     328 s      3,040        10 to 11
build of ``unit-meter`` (one job)                               60 s      81 s                    11
``unit-meter`` with the 8 ms run (10 ms simulated)              70 s      131 s                   11
build of ``unit-frer`` (one job)                                37 s      71 s                    11
``unit-frer`` with 60 replication runs                          2.2 s     2.4 s                   11
==============================================================  ========  =========  ===========  ============

Moving the replication parts 2 and 3 to ``make regress`` removes 9.8 ms of simulated time from
``make test``, and the shorter meter run and reset case remove 5.8 and 0.9 ms more. At the speed of
the -O3 runtime that is about 33 minutes of CPU time. The whole test phase was not measured again,
because the machine stayed at a load average of 10 to 16 and a run at two jobs would not have
ended in the time available.

Two changes to the testbench have since cut the cost of the steps and of the build:

* The falling edges of the line clocks drive only the PHY models, because the RTL uses their rising
  edges alone. Each falling edge now comes at the nearest edge of the core clock, at most 0.625 ns
  from its place, so it no longer takes a time step of its own. The rising edges stay asynchronous
  with their ppm. This removes about 1.4 of the 4.83 steps per core cycle.
* The reference model's dispatch and the ingress and egress checks of the mPacket monitor are now
  class methods. A package function is inlined into every caller, so each of the 14 PHY instances
  used to carry its own copy of them. The full-size model went from 136.5 MB of C++ in 166 files
  to 113.4 MB in 159 files, and the small one from 73.0 to 62.1 MB.

Both were measured on seed 1 on the shared machine at a load average of 15 to 24, which inflates
CPU time, so each pair of test runs below was made side by side. The earlier small build already
had the new falling edges, which do not change the size of the code, so its row shows the class
methods alone, as does the row of ``top-qci_1``. The full-size rows show both changes. The
full-size build before the change ran at a load average of 2 to 18, the others at 15 to 24.

===============================================================  ==========  =========
Run                                                              CPU before  CPU after
===============================================================  ==========  =========
build of ``tb_top`` at full size, two compile jobs, empty cache  1,018 s     616 s
build of the small ``tb_top``                                    581 s       325 s
``top-smoke`` (665 us)                                           92.3 s      84.6 s
``top-latency`` (522 us)                                         74.9 s      69.2 s
``top-host_pop``                                                 58.1 s      54.9 s
``top-qci_1`` on the small build (695 us)                        51.7 s      50.0 s
===============================================================  ==========  =========

The tests take 5.5 to 8.4 % less CPU time at full size. Judged by ``top-qci_1``, about 3 % of it
comes from the class methods.
``top-latency`` printed 1,442 ns before and after, and ``top-timestamps`` (2.34 ms, 301 s at full
size) printed 0.621 core cycles after the change, the figures of the results table.

These were tried and not kept:

* ``unit-merge`` with the core clock of each port stopped once the port is done, as its line
  clocks already are. The run took 290 s instead of 348 s, but the finished trunk no longer draws
  from the simulator's shared random stream, so the spur's random part changed, and the spur's
  directed worst case moved by 0.3 ns through the gated clock. The test's figures must stay those
  of its seed.
* Unit testbenches at -O0. A build of ``unit-trunk_mac`` took 26 s instead of 43 s, but
  ``unit-reassembly`` ran for 41 s instead of 6.4 s. Only the units whose run is under a second
  would gain, about 1.5 minutes in all.
* One module class for all PHY instances, with the port number as an input and
  ``no_inline_module``. Verilator still wrote the code of each instance (73.0 and 72.2 MB on the
  small build). ``no_inline_task`` on the package functions themselves is refused by Verilator
  5.052, because they use package variables.

The checkers, about a third of the run time, were not changed.

Small build
~~~~~~~~~~~

Most of the run time scales with the size of the design, because every core clock edge runs
nearly all of the RTL and its checkers, while most top-level tests drive only a few ports. Those
tests run on a small build of the same RTL, with ``NUM_SPUR`` 4 and ``NUM_TRUNK`` 2 and every
table at its full size. A port keeps its number at every size (spurs 0 to 3, trunks 12 and 13,
host 14), so every port and table of the small build runs the same modules as at full size.
``make build-top-small`` builds it into its own folder with ``+define+TB_SPURS=4`` and
``+define+TB_TRUNKS=2``. The testbench then has PHY models only on the ports present and ties the
pins of the others low, and the reference model is started with the same port counts, so it
drops a copy for an absent port as the switch does. A test that gives stimulus to an absent port
fails.

A test runs on the small build when every port it drives or checks exists there and the RTL path
it exercises is the same. Where a test had picked its spurs freely, its traffic was moved to
spurs 0 to 3 on both builds without a change to its checks: the generation source and the
removal port of ``top-frer_cases_2`` (spurs 5 and 4, now 2 and 3), the verify case of
``top-preempt_errors`` (spur 4, now 3), the four spurs of ``top-preempt_corners`` (5 to 8, now 0
to 3) and the express source of ``top-preempt_resets`` (spur 4, now 0). ``top-preempt_random_N``
links and loads the line ports of its build, at full size all 14 as before.

Nine more tests moved later. ``top-fit_verify`` and ``top-fit_preempt`` use the trunks alone.
``top-mpacket_flood`` floods the trunks, which both builds have, and its spur traffic now comes
from the spurs of its build. That traffic adds a few percent at most to the counter events of the
flood, and every counter word of all 15 ports is still checked for one model value. On seed 1 it
scored 231 copies on the small build against 431 at full size. ``top-gate_cases`` and
``top-gate_spur`` drive spur 0 and both trunks only, and their walk of the gate registers after
reset now covers the ports of their build. The same walk over all 15 ports was added to
``top-registers``, which runs at full size, so no port's reset state goes unchecked. The short
tests whose spurs were freely chosen moved as well, with their traffic on spurs 0 to 3 and their
checks unchanged: ``top-host_pop`` (spurs 4 to 7, now 0 to 3), ``top-tx_watchdog`` and
``top-tx_max_bytes`` (spur 5, now 1) and ``top-reset_port`` (spurs 4 and 6, now 1 and 3).

The 36 tests on the small build are ``top-frer_replication_1``, ``top-blocking``,
``top-frer_cases_4``, ``top-stream_id``, ``top-preempt_random_2``, ``top-preempt_random_3``,
``top-frer_cases_3``, ``top-gates``, ``top-gate_cases``, ``top-gate_spur``,
``top-mpacket_flood``, ``top-qci_3``, ``top-frer_cases_1``, ``top-qci_2``, ``top-cbs``,
``top-preempt_errors``, ``top-preempt_corners``, ``top-frer_cases_2``, ``top-qci_1``,
``top-fit_verify``, ``top-reset_tx_release``, ``top-preempt_resets``, ``top-host_pop``,
``top-errors_rx``, ``top-jabber``, ``top-rx_timeout``, ``top-tx_watchdog``, ``top-tx_max_bytes``,
``top-reset_lines``, ``top-reset_port``, ``top-cell_drain``, ``top-fit_preempt``, ``top-ptp``,
``top-tx_reenable``, ``top-host_controls`` and ``top-preempt_order``.

The tests that stay at full size are these, each with its reason:

==========================  ==================================================================
Test                        Reason for the full-size build
==========================  ==================================================================
``top-preempt_random_1``    preemptable and express traffic on all 14 line ports at once
``top-traffic``             the random traffic test over all 14 ports
``top-line_rate``           line rate on every port at once
``top-cases``               replays the generated cases, which use spurs 4 to 6
``top-congestion``          six spurs loading one, with the admission drops that load gives
``top-timestamps``          the timestamp target on every spur and trunk
``top-reset_rx_end``        expects a flood on every line port
``top-vlan``                VLAN members and floods over spurs 0 to 7 and both trunks
``top-smoke``               flooding and broadcast to all ports
``top-registers``           register walks over every port, the gate registers after reset
                            among them
``top-latency``             measures the latency target on spur 4
``top-aging``               a frame from every port, stations on spurs 5, 10 and 11
``top-host``                broadcasts from spurs 5 to 7 to all ports
``top-reset_core``          traffic from spur 9 across the core reset
``top-desc_flood``          a broadcast flood to every port
``top-short_frame``         traffic from every spur
``top-bad_sa``              a flood to every port and a frame from spur 9
==========================  ==================================================================

The spur of ``top-latency`` looks freely chosen as well, but the test measures the latency
target, which stays on the build and spur of its results.

The measured targets keep their tests: ``top-blocking`` and ``top-frer_replication_1`` measure
on the small build, and ``top-latency`` and ``top-timestamps`` at full size. On seed 1
``top-blocking`` printed the same figures on the small build as on the full-size one
(``blocking_spur_ns`` 113,711 and ``blocking_trunk_ns`` 1,211), and ``top-frer_replication_1``
again had no duplicate and no loss.

The figures below were measured with ``/usr/bin/time make top-NAME`` on seed 1, one test on each
build at a time, two runs side by side on the shared machine at the load average given, which
other work set. The simulated time is that of the small build. Every test on the small build
passed with its egress checks. The full-size figure is measured for 6 of the tests, taken from the
table above for ``top-frer_cases_3`` and ``top-qci_3``, whose simulated time is the same, and
estimated for the rest from the simulated time at the speed of the measured full-size runs (3,047
core cycles per CPU second, against 5,787 on the small build). The simulated time of
``top-preempt_random_2`` and ``_3`` differs between the builds, because their destinations are
drawn from the ports present (part 2 simulated 1.15 ms at full size), so the full-size figure of
part 3 is scaled from the CPU times of part 2. The full-size build ran with one compile job and
the small one with two, each from an empty cache apart from a few compiles of an earlier start
that was stopped.

==============================  =========  ==========  ============  ==========  =========
Run                             Simulated  CPU time,   Full-size     CPU time,   Load
                                           full size   figure        small       average
==============================  =========  ==========  ============  ==========  =========
build of ``tb_top``                        1,183 s     measured      630 s       4 to 9
``top-frer_replication_1``      4.79 ms    608 s       measured      345 s       4 to 8
``top-blocking``                4.77 ms    616 s       measured      331 s       5 to 13
``top-frer_cases_4``            4.34 ms    548 s       measured      306 s       5 to 15
``top-stream_id``               4.73 ms    648 s       measured      308 s       4 to 15
``top-preempt_random_2``        1.85 ms    158 s       measured      120 s       4 to 12
``top-preempt_random_3``        2.44 ms    214 s       estimate      162 s       4 to 9
``top-frer_cases_3``            2.42 ms    318 s       table above   162 s       9
``top-gates``                   4.48 ms    611 s       measured      293 s       7 to 11
``top-qci_3``                   2.19 ms    324 s       table above   146 s       7 to 10
``top-frer_cases_1``            1.85 ms    242 s       estimate      123 s       10 to 13
``top-qci_2``                   1.80 ms    236 s       estimate      122 s       13
``top-cbs``                     4.12 ms    540 s       estimate      277 s       13
``top-preempt_errors``          3.69 ms    484 s       estimate      241 s       13 to 15
``top-preempt_corners``         2.54 ms    333 s       estimate      164 s       15
``top-frer_cases_2``            0.80 ms    105 s       estimate      66 s        15
``top-qci_1``                   0.70 ms    91 s        estimate      53 s        15
``top-reset_tx_release``        1.13 ms    148 s       estimate      88 s        12 to 15
``top-preempt_resets``          1.74 ms    229 s       estimate      129 s       11 to 12
``top-errors_rx``               1.03 ms    135 s       estimate      84 s        11
``top-jabber``                  0.96 ms    127 s       estimate      69 s        11
``top-rx_timeout``              0.46 ms    60 s        estimate      40 s        11
``top-reset_lines``             1.19 ms    157 s       estimate      78 s        12
``top-cell_drain``              1.12 ms    147 s       estimate      83 s        11
``top-ptp``                     0.07 ms    9 s         estimate      10 s        11
==============================  =========  ==========  ============  ==========  =========

The 24 tests take 3,799 s of CPU time on the small build against 7,090 s at full size, 55 minutes
less, and the small build adds 10 minutes once per run, so ``make test`` saves about 44 minutes of
CPU time.

The nine tests that moved later were measured on seed 1 at a load average of 14 to 24, two or
three at a time with ``make test``'s runner. The first five in the table ran on the small build
with the new falling edges and before the class methods (see above), the last four on the build
with both changes. ``top-mpacket_flood`` and the last four were measured at full size as well, on
the build before both changes. The other full-size figures are estimates from the simulated time
at 7.0 us per CPU second, the mean speed of the four full-size runs made before the change at that
load. All nine pass on the small build. On the build with both changes ``top-mpacket_flood`` took
207 s and ``top-fit_preempt`` 9 s, and ``top-preempt_corners`` (2.54 ms, 178 s) passed as well.

=====================  =========  ===================  ===============
Run                    Simulated  CPU time, full size  CPU time, small
=====================  =========  ===================  ===============
``top-gate_cases``     3.34 ms    477 s (estimate)     246 s
``top-gate_spur``      3.22 ms    460 s (estimate)     236 s
``top-mpacket_flood``  2.87 ms    447 s (2.90 ms)      220 s
``top-fit_verify``     0.98 ms    140 s (estimate)     72 s
``top-fit_preempt``    0.13 ms    18 s (estimate)      10 s
``top-reset_port``     1.22 ms    174 s                88 s
``top-tx_max_bytes``   0.51 ms    73 s                 36 s
``top-host_pop``       0.43 ms    58 s                 30 s
``top-tx_watchdog``    0.35 ms    47 s                 24 s
=====================  =========  ===================  ===============

The nine take 962 s on the small build against about 1,890 s at full size, 15.5 minutes less.

The tests of the later review cases (design review, rows L1 to L8) run on the small build,
because each drives spurs 0 to 3, the trunks and the host port only. On seed 1
``top-rx_reason_long`` simulates 1.35 ms in about 100 s of CPU time, ``top-rx_reason_preamble``
0.55 ms in 42 s, ``top-tx_reenable`` 0.42 ms in 30 s, ``top-host_controls`` 0.24 ms in 19 s and
``top-preempt_order`` 0.14 ms in 13 s.

Layout build
~~~~~~~~~~~~

The layout build of ``tb_top`` has the ports and table sizes of ``syn/layout_params``: spurs 0
to 3, trunk 12, 512 cells and descriptors, 256 FDB entries, 16 stream identification entries,
32 filters, 8 gates, 8 meters and 64 FRER functions. ``make build-top-layout`` reads the file
as lint does and builds into its own folder. The port counts go to the testbench as
``+define+TB_SPURS`` and ``+define+TB_TRUNKS``, and the table sizes as ``-G`` parameters of
``tb_top``, which hands them to the switch.

We need the build because the small build keeps every table at its full size, while the RTL and
several bound checkers depend on the sizes. The Qci sweep checker, for one, must see sweep steps
that name no meter, which only exist with fewer than 64 meters. The build is also the only
top-level view of the trunk and spurs that the layout leaves out, whose registers must read down.

The reference model is started with the port counts, but it knows only the full table sizes:
its admission counts 1,536 cells and 2,048 descriptors, and its FDB hash has 512 buckets. Tests
on this build therefore keep their traffic light, with no congestion and a few stations, and
use filter, gate and meter numbers below the layout sizes.

``top-absent_ports`` checks the absent ports' registers after the walk and sends scored traffic
between trunk 12 and the spurs and through the last filter and meter, with every bound checker
on. ``top-absent_flood`` sends one broadcast and fails today (see "Known issues"). The figures
were measured on seed 1 with ``/usr/bin/time`` on the shared machine at a load average of 10 to
17, the tests with their egress checks. The build ran with two compile jobs and without ccache.

=================================  =========  ========  =========
Run                                Simulated  CPU time  Wall time
=================================  =========  ========  =========
build of the layout ``tb_top``                326 s     6.9 min
``top-absent_ports``               0.35 ms    25 s      26 s
``top-absent_flood``               0.12 ms    8 s       8 s
=================================  =========  ========  =========

CPU time of a CI run
~~~~~~~~~~~~~~~~~~~~

The budget is about 200 minutes of CPU time for the whole of ``.ci/run``, builds included, because
a later CI machine may have only two cores. The rehearsal before the small build took about 308.
The parts below were measured with ``/usr/bin/time`` and the test runner's sums in the last
rehearsal (``.ci/run`` with ``JOBS=4`` on a shared machine).

==================================================================  ========
Part of ``.ci/run``                                                 Measured
==================================================================  ========
lint, elaboration, the three builds of ``tb_top`` and every test    203
all tests, by the test runner's sum                                 182
``make coverage``, ``make formal`` and ``make mutants``             35
whole run                                                           about 240
==================================================================  ========

In the last rehearsal, on the present design, the lint, elaboration, builds and tests took 203
CPU minutes and 72 minutes of wall time at four jobs, on a machine shared with layout runs and a
full-size synthesis. ``unit-meter`` did not build in that run (its testbench lacked the meter count
that the shared Qci bench reads). It was mended and run alone, and ``make coverage``, ``make
formal`` and ``make mutants`` then took 35 CPU minutes and 17 minutes of wall time in the same
folder, with the FIFO's order proof decided in 309 s. The whole run is therefore about 240 CPU
minutes, and it misses its budget of about 200. When the FIFO's order proof runs out of time (see
"Formal") it adds up to 30 CPU minutes more. What remains is mostly in the 17 full-size tests, the
unit testbenches (two thirds of their time is builds), the three builds of ``tb_top`` and the
checkers' third of every top-level run. The wall time of a whole run at eight jobs on an idle
machine was not measured.

The newest whole run, ``.ci/run`` from a clean clone with an empty HOME and ``JOBS=4``, on a
machine that was running layouts on four to eight threads all the while, passed in 127 minutes
of wall time and 309 CPU minutes by ``/usr/bin/time``. Its tests took 232 CPU minutes by the
runner's sum, and the FIFO's order proof ran out of its 30 minutes. CPU time measured beside the
layouts can be higher than on an idle machine, so this run does not tell whether the design's own
cost has grown.

Model checking
--------------

Two Murphi models in ``dv/model_check`` run with rumur under ``make model``, outside CI. A run
passes when the verifier finds no error, every cover point is hit and the liveness property
holds. Both finish in well under a minute on eight threads.

Merge link
~~~~~~~~~~

``merge_link.m`` holds two link partners' MAC merge sublayers. Both run verify and respond.
Partner A sends express and preemptable frames to partner B over a link that holds two messages
per direction and can drop or corrupt the message at its head. B reassembles. Every fragment
carries its frame and units as ghost data that only the checks read. The receiver makes one
explicit decision for each message kind in each state, and a pairing without one stops the run.

The model checks that no frame is delivered twice or out of order, and that a delivered
preemptable frame holds exactly its own units. It also checks that a clean link delivers every
frame and completes both verifications, that one fault costs at most one frame, and that a lost
frame was either counted by the receiver or dropped whole by the link. From every state, the
traffic and both verifications must still be able to finish.

The model sends 3 preemptable frames of 3 units with a minimum fragment of 1 unit, plus 2
express frames. The verify limit is 2 and a run has at most 2 faults. The frame count starts at
a free value, so it wraps within a run. The model leaves out data from B to A, hold and release,
``addFragSize`` above 0, link restart, the fragment count wrap (a frame has at most two
continuations) and any receive timeout. A CRC is taken to catch every corruption, and a damaged
SMD is never read as another valid one.

The decisions the model forced are in the interface specification under "Frame preemption".
It found two things worth knowing. A dropped final fragment leaves the reassembly context open
until the next SMD-S, which may never come, so the frame is never delivered but its cells stay
with the ingress writer until then. And the SMD-C frame count check alone, and the pMAC FCS
alone, each keep incomplete frames out: with both removed, dropping the final fragment of frame
n and the SMD-S of frame n+1 lets the continuation of n+1 complete frame n.

Its counterexamples are directed cases of ``unit-reassembly``, with the outcome written out in
the testbench, and of ``top-preempt_errors`` on spur 2 and trunk 12, where the model scores the
frames and the merge counters are read after each case:

=============================================  ==============================================
Counterexample                                 Checked outcome
=============================================  ==============================================
the final fragment of a preempted frame lost,  nothing delivered until the next SMD-S, which
nothing preemptable after it                   aborts the open frame with one reassembly
                                               error, and the next frame delivered whole
the final fragment of frame n and the SMD-S    the continuation of n+1 refused on its frame
of frame n+1 lost                              count, one reassembly error, neither frame
                                               delivered, frame n+2 delivered
a start fragment while a frame is open         the open frame aborted and counted, the new
                                               frame delivered
verify started while the other side sends a    the respond follows that frame within the
maximum-length preemptable frame               default ``verifyTime`` and verify succeeds, in
                                               both directions (``top-preempt_errors`` only)
=============================================  ==============================================

FRER recovery pipeline
~~~~~~~~~~~~~~~~~~~~~~

``frer_pipeline.m`` follows the frame-end pipeline cycle by cycle for one recovery function fed
by one stream over two trunks. Stage 0 reads the recovery word, and stage 1 holds it while
admission answers. Stage 2 runs vector recovery on the word it read and writes the result at the
end of the cycle. A frame may enter in slot 0 of every four cycles, and the 1 ms tick runs the
reset timeout as an operation in slot 3. The only interlock is the design's own. Nothing enters
while an operation of the same function is in stage 0 or 1, and nothing is forwarded. A ghost
copy of the function is updated one operation at a time in commit order. After every write, the
table and the verdict must equal the ghost's, which rules out a lost update or a verdict taken
on a stale word.

The talker sends 4 frames. Either copy may be lost on its trunk, the trunks may run up to 2
frames apart, and admission accepts or refuses each copy. Sequence numbers are modulo 8, with a
history of 3, starting at 6 so they wrap. The reset timeout is 2 ticks, and a run has up to 3
ticks. Within one recovery epoch the model checks that no frame is delivered twice, that no copy
is discarded as a duplicate of a frame that was never delivered, that every frame with an
admitted copy is delivered unless a rogue discard happened, that nothing unadmitted is
delivered, that the pipeline always drains, and that a pending tick enters within four cycles.
It leaves out further recovery functions and streams, sequence generation, individual recovery,
the latent-error test, meters, stream filters and the other frame-end steps.

The model settled these points of the FRER design:

* The interlock looks at the stages as they stand before the clock edge. An operation entering
  at an edge reads in the next cycle, after the last stage has written. Checking the stages
  after the edge loses an update.
* With a read-to-write depth of 3, the background slot sits 3 cycles after the frame slot. At 2
  cycles, a tick waits behind every frame of its function for as long as they keep coming. At 3,
  it enters at its first slot, and a frame behind it waits one round at most.
* A copy refused by admission leaves the history untouched.
* A run of ``frerSeqRcvyHistoryLength`` or more sequence numbers without an admitted copy makes
  the following copies rogue until the reset timeout. This is the standard algorithm, and it is
  counted as rogue.

Its counterexamples are directed cases of ``unit-frer``, each checked against the testbench's
model of the vector recovery algorithm and its counters:

=============================================  ==============================================
Counterexample                                 Checked outcome
=============================================  ==============================================
a frame of function F enters and F's tick      at each of 16 offsets of the tick after the
falls due two cycles later                     frame, the first copy of the number passes and
                                               the second is discarded
the leading copy of number 0, right after      the lagging copy on the other trunk is
65,535, refused by admission                   delivered exactly once
end events of one function at the pipeline's   300,000 frames take no more than 1.21 million
full rate for longer than 1 ms                 cycles, and the reset timeout still comes
``frerSeqRcvyHistoryLength`` copies refused    the next copies are dropped as rogue, and
in a row                                       delivery resumes after the reset timeout
=============================================  ==============================================

``top-frer_cases_1`` refuses a copy at admission at the top level too, by a full class queue on
spur 1 while the other path's copy passes.

Formal
------

``make formal`` runs the SymbiYosys proofs in ``dv/formal``, each task with a five-minute limit.
``reassembly.sby`` proves the reassembly unit at two ports (``NUM_PORTS`` 2) and 3-bit pending
counts (``CNT_W`` 3, 10 in the switch, where the proof does not finish in five minutes) against
``icn_reassembly_ghost``, a model of the receive rules of frame preemption that watches the same
fragment streams. The streams are free apart from one strobe per cycle and the end statuses of
their contract, so mPackets may nest, repeat and carry any counts and data. The proof is
unbounded, by k-induction at depth 4 with smtbmc and yices, and takes about 20 seconds. Lemmas
that tie the unit's context registers to the ghost's state make the properties inductive. A
cover task of depth 12 then reaches a passed continuation byte, aborts before and after the
first byte, an orphan continuation, a cut fragment, a drop event taken from the event port and a
merged event that stands for more than one.

=====================  ======================================================================
Property               Statement
=====================  ======================================================================
fragment-count order   a byte of a continuation passes only if the continuation's frame count
                       and fragment count were the expected ones when it started
bytes                  the receive stream is exactly the bytes the rules take, in order, with
                       the first and end strobes where the rules put them and their status
clean OK               a frame ends OK only if it was never aborted, every fragment ended OK,
                       it has 64 to 1,522 bytes and its FCS is good
ends once              frames opened minus frames ended (stream end or drop event) is 1 while
                       a frame is live and 0 otherwise, and an end comes only when due
events                 each event strobe is the one the rules give, and events produced minus
                       the amounts taken equal what the ports' event queues and the unit's
                       output register hold, unless a count has overflowed
=====================  ======================================================================

The same properties are written as concurrent assertions in ``icn_reassembly_sva.sv`` and run in
``unit-reassembly``. Whether a pending count overflows depends on traffic rates, so it is checked
in simulation only, by the flood of ``unit-reassembly`` at the rates of the microarchitecture
("Event rate under a flood").

Each port's pending events were once kept by a module of the reassembly unit's own, which
repeated the logic of ``icn_mac_mib_queue``, and the unit now uses that queue. Before the old
module was removed, the two were put side by side with the same free events and a take only of a
valid head, as the unit's arbiter gives, and their heads and lost-event outputs were proved equal
at ``CNT_W`` 10 (k-induction at depth 2 with lemmas that tie their counts, nonzero flags and
round-robin masks together, and abc pdr without the lemmas, a few seconds each). Swapping two
kinds in the new queue's inputs fails that proof. The comparison is not part of the tree.

Buffer ownership
~~~~~~~~~~~~~~~~

``bqm_own.sby`` checks the cell allocator (``icn_bqm_alloc``) and the reference counts
(``icn_bqm_qm_refs``) with two writers and two readers, at ``N`` cells (``BUF_CELLS``,
``LINK_WORDS`` and ``CELLS`` all set to ``N``). The harness ``formal_bqm_own`` plays the
writers, the readers and the queue manager's S1 operations from free inputs under the rules of
their interfaces. A writer asks for a cell whenever it holds no spare, starts a frame with its
spare, links each next cell to the last one and holds the link request until it is granted. A
first enqueue or a free names a closed frame of one writer whose links are all granted, and a
release names a queued frame that still has a reference. Readers read any cell and hold a
request until it is granted. The S2 stage and the splice register are copied from the queue
manager.

The ghost keeps an owner for every cell: on the free list, in the prefetch stack, one of the two
writers, queued, or freeing (its last reference released, on its way to the free list in S2
and S3). It also keeps each list cell's rank and each frame cell's position, with one table from
rank to cell and one per frame from position to cell. Lemmas tie these to the design: the list
runs through the link words from the head at rank 0 to the tail, the prefetch stack holds
exactly the stack cells, each frame's cells are linked in order, and the frame records and
reference counts in the RAMs are the ghost's. Link words are read with the write of the access
stage applied, because that write lands a cycle after the ghost moves.

==========================  ===============================================================
Property                    Statement
==========================  ===============================================================
one owner                   every cell has exactly one ghost owner, and the design's free
                            list, prefetch stack, frame records and reference counts agree
                            with it, and a queued frame holds at least one reference
allocation                  a grant hands out a prefetch stack cell, never an owned cell and
                            never the list tail
freed once                  a frame is spliced exactly when its last reference is released
                            (or it is dropped), two cycles later, with its own head, tail and
                            cell count, and every spliced cell was owned until then
tail kept                   the tail is a list cell, the refill never takes it, and the free
                            count is the list and the stack less one
==========================  ===============================================================

The proof is unbounded at 4 cells, by 1-induction with smtbmc and yices, and takes about 20
seconds. At 4 cells three cells are free to circulate besides the tail, so frames have at most
three cells and the four-deep prefetch stack never fills. At 8 cells the same lemmas hold for a
bounded check of 22 steps, which takes about 90 seconds and reaches the end of the reset walk (9
steps) and a few frames. That depth is too short for a cell to go round the list, so the 8-cell
check is not a proof. Its induction step did not finish in 15 minutes with yices, nor in five
with bitwuzla. The cover task runs at 4 cells to a depth of 27 and reaches a grant while head
and tail are one cell, a multicast frame of two references freed by its second release, a
dropped frame of two cells spliced back, and a cell returned to the free list a second time, in
about 75 seconds.

Concurrent forms are bound to ``icn_bqm_alloc`` (``icn_bqm_alloc_sva``) and
``icn_bqm_qm_refs`` (``icn_bqm_qm_refs_sva``) in ``icn_bqm_sva.sv``. Their ghost blocks keep an
owner per cell, set by grants and cleared along the shadow link chain of each splice, and a
count and frame record per head cell, set by the first enqueue and counted down by releases.
They run in ``unit-bqm`` and the top-level tests.

FRER recovery
~~~~~~~~~~~~~

``frer_recovery.sby`` proves ``icn_frer_pipe`` with ``icn_frer_vector`` and
``icn_frer_history`` at one function (``FUNCS`` 1) against ``formal_frer_recovery``. Operations
are free apart from the entry rules of the issue unit: one operation of the function in stages
0 and 1, nothing while stage 1 waits, the reset walk first, and an admission answer only for a
waiting frame. Register writes may set any mode, TakeNoSequence, individual recovery and reset
time, and a history length of 1 to 8. Sequence numbers, R-TAGs and admission answers are free.

The ghost follows the operations through the stages and runs the vector recovery algorithm of
IEEE 802.1CB on each one as it leaves stage 2, with the state, timer and configuration that the
interface specification gives. A second ghost follows one number, held at an arbitrary value
for the whole run, and records whether it has passed since the last reset and is still inside
the window. A lemma equates it with the history bit of that number, so the properties hold for
every number.

==========================  ===============================================================
Property                    Statement
==========================  ===============================================================
cases                       every frame is passed or dropped, and flagged rogue, as the table
                            of the vector recovery algorithm says
exactly once                within the window a number passes at most once until a reset,
                            and the first copy of a number in the window always passes
rogue                       a number at or beyond the history length away is dropped as rogue
                            and leaves the state unchanged apart from an individual
                            function's timer
reset timeout               the timeout comes on the tick that takes the timer from 1 to 0,
                            counts ``RESETS`` and restores TakeAny, 65,535 and an empty
                            history
state                       the function's state word is the algorithm's between operations
==========================  ===============================================================

The proof is unbounded, by 1-induction with smtbmc and yices, and takes about 4 seconds. The
cover task of depth 24 reaches a discarded duplicate, a rogue number, a late number at a history
length of 8, a reset timeout and the watched number passing a second time, in about 10 seconds.
``icn_frer_recovery_sva`` in ``icn_frer_sva.sv`` writes the same properties as concurrent
assertions, with a ghost of every function's recovery state run on the operations in stage 2,
and runs in ``unit-frer`` and the top-level tests.

Clock-crossing FIFO
~~~~~~~~~~~~~~~~~~~

``cdc_fifo.sby`` checks ``icn_cdc_fifo`` at ``PTR_W`` 2 (four entries) in the multiclock mode of
Yosys. Both clocks, both raw resets, both flushes, the push and pop enables and the data are free
inputs sampled at every step of the global formal clock. A clock edge is a step where its clock
is high after a low step, so either half can stall or run any number of edges ahead of the
other, and a reset can be asserted or released at any step, inside the reset handshake too and
between two edges of its own clock. A flop takes the value its input had in the step before its
edge. Both raw resets are asserted in the first step and are free after it, so every flop with
a reset starts from its reset value, which is all the RTL promises. The pointers and the storage
have no reset and start at any value. Entries are one bit wide. That is enough, because the
harness chooses the data of every entry and can always give the entry it follows a value that
the others do not have.

Each ``icn_sync`` is modelled as it is, two flops in the destination clock. The model has no
metastability beyond that flop delay: a synchronizer bit never resolves late, so the multi-bit
crossings arrive whole.

The harness counts the entries queued since both halves were last in reset at the same time,
and follows one entry of its own choice from its push to its pop. Such an overlap drops every
queued entry, which covers the entries the write half pushes before it has seen a reset of the
read half. The properties, with these names in the harness:

==================  =============================================================================
Property            Statement
==================  =============================================================================
``a_visible``       a pop finds at least one queued entry, so no entry is read before it was written
``a_no_overfill``   no more than four entries are ever queued
``a_order``         the entry followed is popped with its own data after exactly the entries
                    queued ahead of it, so none is lost, duplicated or reordered between resets
``a_*_raw_reset``   a half is in reset in every step its raw reset is low
``a_*_episode``     a half that enters reset leaves it only after both halves were in reset at
                    the same time
``a_*_cleared``     a half leaves reset with its binary and gray pointers at zero
``a_no_stall``      the halves never reach a state that neither leaves without a new reset or
                    flush: no reset or flush, every synchronizer stage equal to its source, neither
                    half about to change its state, phase, echo or ping at its next edge, and yet
                    not both running
==================  =============================================================================

The ``prove`` task checks ``a_visible``, ``a_no_overfill`` and ``a_order``, and the ``episodes``
task the others. abc pdr proves the two sets faster apart. In one task, three of the order
properties were still open after 12 minutes at a load average of 20, while alone they took 445
seconds on an equivalent text (see "Results").

An earlier handshake proved a round trip of a ping bit rather than the episode, and ``prove``
failed on it. After a read reset of one step,
between two read clock edges while the write half waited for the echo, the write half released
on the echo and ``RD_ACK`` still in its synchronizers, started a new episode with the same ping,
and released again on the old echo. The read half then left reset while the write half ran
(``a_rd_episode``, 50 steps with the flushes held low). The episode token that followed had no
reset, and every attempt to reset it failed ``prove``, because the write half could pick a token
that an old request or release of its own still carried to the read half. The present handshake
(see "FIFO reset handshake" in the microarchitecture) resets its phase and echo. With the tokens
simply reset, ``prove`` failed at 71 steps (``a_no_overfill``). On the way to the present rules it
found four more counterexamples of 58 to 152 steps, each in under two minutes, and in each an
old request or release, or the run code, was taken as a message of the present episode.

``a_no_stall`` used to name the one stall of the token handshake, and it failed at 63 steps on
the present one, in a state that the write half leaves at its next edge. It now describes every
stall, and a cover (``c_settled_run``) shows that its terms are met together while both halves
run. A bound on the rounds, of one edge of each clock, within which both halves run again after
the last reset or flush was tried instead, with 24 rounds of one edge and with 8 rounds of three
edges. abc pdr had decided neither when it was stopped after 17 and 6 minutes, so that bound is
checked in simulation only (``a_cdc_progress``).

The ``normal`` task checks every property of the table under one assumption, that a reset or
flush of either half starts only while both halves run. The ``short`` task checks them to the 51
steps of the earlier counterexample by BMC with the flushes held low. Both passed on the token
handshake and were not rerun on the present one. ``prove`` and ``episodes`` together cover both.

The ``cover`` task reaches within 80 steps a full FIFO, a followed entry popped behind three
others, a push dropped while the read half is in reset, a reset of either half shorter than its
clock cycle followed by a checked pop, a raw reset of either half inside the other half's
handshake followed by a checked pop, and ``c_settled_run``.

Arbiters
~~~~~~~~

``arb_rr.sby`` checks ``icn_arb_rr`` with free requests and advance, and ``bqm_pick.sby`` checks
``icn_bqm_pick`` with free requests, enable and hold. ``bqm_rr.sby`` checks ``icn_bqm_rr`` inside
the pick register of each of its users. In the ``keep`` tasks a pick waits for a free open
cycle, which stands for the issue of the queue manager's release and dequeue picks. In the
``drop`` tasks a pick loads on a free turn and is dropped if the next cycle has no enable, as in
the buffer's groups, whose enable rises once after reset and stays high. ``icn_fe`` fixes its writers at 29, so
``fe_arb.sby`` checks a copy of its stage A around an ``icn_arb_rr`` at 3 and 4 writers, with
the move of the stage's frame left free because it depends on the queues and the frame info port
behind it. Writers hold an event until it is taken. The bounds count grants to other clients
while a client keeps its request, because the advance, the move out of stage A, a low enable or
hold can each hold off every grant for as long as they last.

==================  ==========================================================================
Unit                Bound
==================  ==========================================================================
``icn_arb_rr``      a requester sees at most N - 1 grants taken by others before its own
``icn_fe`` stage A  a writer sees at most N - 1 events of other writers taken before its own
``icn_bqm_pick``    a client sees at most N - 1 grants to other clients before its own. It is
                    granted within N + 1 open cycles (enable high and hold low), its grant
                    included, as long as no client withdraws a request that was not granted.
``icn_bqm_rr``      the same two bounds with a kept pick, where open stands for the issue, and
                    the bound of N - 1 grants with a dropped pick and an enable that stays
                    high once it has risen
==================  ==========================================================================

A cover reaches each bound, so none is loose. The pick's bounds are proved at 3, 4, 5, 6 and 8
clients. The bound in cycles needs its condition. When a picked client drops its request, the
pick gives no grant and moves on, and clients that keep doing so can hold the pick away from a
waiting client for ever, with no grant to anyone. The earlier pick moved its pointer past the
client granted, and a pick made under the previous pointer could move it back, so at 5 clients a
waiting client saw 6 grants to others and at 6 clients 8. The ``fair5`` and ``fair6`` tasks keep
those two sizes. ``icn_bqm_rr`` was built the same way until it took the same rule, and with the
earlier module the ``keep4``, ``keep5``, ``keep6`` and ``drop6`` tasks fail on ``a_wait``, where
a waiting client sees N grants to others. The shared pick's bounds are proved at 3 to 6 clients.

Results
~~~~~~~

Every task of ``make formal`` passed in the last CI rehearsal on the present design, on the
shared machine. The times of the FIFO's ``prove``, ``episodes`` and ``cover`` rows are from that
run, and the others from earlier runs at a load average of 8 to 10. The FIFO's ``normal`` and ``short`` tasks ran on their own on the token handshake and were
not rerun on the present one. A task proves or reaches all of its properties in one run.

===========================================  ============  ============  =========  ======  =======
Properties                                   Task          Engine        Depth      Time    Result
===========================================  ============  ============  =========  ======  =======
FIFO, ``a_visible``, ``a_no_overfill``,      ``prove``     abc pdr       unbounded  309 s   proved
``a_order``                                                                                 once
FIFO, the other properties of the table      ``episodes``  abc pdr       unbounded  105 s   proved
FIFO, resets and flushes start while both    ``normal``    abc pdr       unbounded  396 s   proved
halves run, token handshake
FIFO, flushes held low, to the depth of the  ``short``     smtbmc yices  51         486 s   passes
earlier counterexample, token handshake
FIFO covers                                  ``cover``     smtbmc yices  80         28 s    reached
``icn_arb_rr``: one-hot grant, only to a     ``prove3``,   abc pdr       unbounded  1 s     proved
requester, its index, wait of N - 1 grants   ``prove4``
``icn_arb_rr``, cover of the wait            ``cover``     smtbmc yices  12         1 s     reached
stage A: one event taken, only a valid       ``prove3``,   abc pdr       unbounded  1 s     proved
one, wait of N - 1 events                    ``prove4``
stage A, cover of the wait                   ``cover``     smtbmc yices  12         1 s     reached
``icn_bqm_pick``: one-hot pick and grant,    ``prove3``,   abc pdr       unbounded  1 s     proved
only to a requester, only when open, not     ``prove4``,
twice in a row, wait of N - 1 grants and of  ``fair5``,
N + 1 open cycles                            ``fair6``,
                                             ``prove8``
``icn_bqm_pick``, covers of both waits at 5  ``cover``     smtbmc yices  20         1 s     reached
``icn_bqm_rr``: one-hot pick and grant, the  ``keep3`` to  abc pdr       unbounded  1 s     proved
pick only among requests other than the      ``keep6``,
current pick, not twice in a row, wait of    ``drop4``,
N - 1 grants, with a kept pick also of       ``drop6``
N + 1 open cycles
``icn_bqm_rr``, covers of both waits at 5    ``cover``     smtbmc yices  20         1 s     reached
===========================================  ============  ============  =========  ======  =======

The FIFO's ``prove`` task runs in ``make formal`` with a limit of 30 minutes instead of five,
and it is a listed known issue (``formal-cdc_fifo:prove``). The target lets a listed task end
only in a time-out or an undecided result (sby's ``TIMEOUT`` or ``UNKNOWN``) without failing, so
a counterexample to ``a_visible``, ``a_no_overfill`` or ``a_order``, or an error, fails
``make formal`` as in any other task. On the present handshake the proof has passed twice and
run out of time in four runs. In the ``make formal`` of the last CI rehearsal, at a load average
of about 10, abc pdr proved all three properties in 586 s of wall time (312 s of CPU time), and
the ``episodes`` task passed in 148 s. In the first ``make formal`` run on this handshake, at a
load average of 20 to 28 with the machine's memory used up by other jobs, it reached its limit,
then 15 minutes, with none of the three decided. Runs on their own at a load average of 8 to 20
had decided none of them after 21 and after 60 minutes. abc pdr gives each output a slice of
time and retries it in the next pass when the slice runs out, so how much work fits in a slice,
the path the proof takes and whether it ends at all depend on the load. The same three
properties had been proved in 445 seconds on a text of the RTL that differed only in writing
the read half's next state inline, and Yosys's ``equiv_induct`` shows the two texts equivalent.
Proving ``a_order`` alone, or all three after ``scorr`` and ``dc2`` in abc, did not end within
30 minutes either. ``normal`` and ``short`` are run on their own with ``sby``.

On the present tree, run one task at a time beside other jobs, ``cover`` took 37 s (31 s of CPU
time), ``episodes`` 202 s (141 s) and ``prove`` ran out of its 30 minutes at a load average of
14 to 17 with nothing decided, then passed in 570 s (570 s) at a load average of 7 to 9. With a
planted fault that writes each entry one slot ahead of its pointer, ``prove`` found a
counterexample to ``a_order`` at 115 steps within 28 s and ``make formal`` failed, where the
earlier target reported the same run as a listed known issue and passed.

Every property is written again as a concurrent assertion in the bound checker of its unit:
``icn_cdc_fifo_order_sva`` in ``icn_cdc_fifo_sva.sv`` (``a_cdc_*``), ``icn_arb_rr_sva.sv``
(``a_arb_*``), ``icn_bqm_pick_sva.sv`` and, for all 29 writers, ``a_ev_wait`` in
``icn_fe_sva.sv``. The raw reset properties of the FIFO were there already
(``wr_in_reset_on_raw_reset``, ``rd_in_reset_on_raw_reset``). All of them run and pass in
``unit-cdc_fifo``, ``unit-common``, ``unit-bqm_pick``, ``unit-bqm``, ``unit-fe``,
``unit-spur_mac`` and ``unit-trunk_mac`` on seed 1. ``tb_top`` binds them too, and every
top-level test of the last CI rehearsal ran and passed with them (see "Failing or not yet run
tests"), before the changes of ``icn_bqm_rr`` and of the FIFO's handshake. ``top-reset_rx_end``
passed with them on the present handshake. In simulation the FIFO's scoreboard holds every queued
entry rather than one. In place of ``a_no_stall``, ``a_cdc_progress`` requires both halves to
run once each clock has had 40 edges since the last reset or flush. The pick's wait checker is
bound with the bound of N - 1 grants at every size, to ``icn_bqm_pick`` and to the four picks
built on ``icn_bqm_rr`` (the buffer's fast and slow groups and the queue manager's release and
dequeue picks). In ``unit-bqm`` the buffer's groups reach that bound, and the release pick does
not.

``unit-cdc_fifo`` also sends the stimulus of the earlier counterexample in two ways. A separate
FIFO replays the 51 steps of the ``short`` trace, one step per nanosecond, with its
synchronizers set to the plain two-flop delay and its pointers started at zero as in the trace,
and then runs both clocks freely and passes three entries. The earlier handshake fails it at
step 50, where the read half leaves reset while the write half runs (``a_cdc_rd_episode`` and
the replay's own episode check). Three more harnesses, at write to read clock ratios of 1:3.2,
1.4:1 and 3.2:1, flush the write half, wait until the read half is in ``RD_ACK`` while assert
is still high, wait zero to three more read edges and reset the read half for less than a read
cycle, between two read edges. Each checks that the reset landed in that window at least once.
These random cases did not fail on the earlier handshake, because they need the exact edge order
of the trace.

Planted faults
--------------

``dv/mutants/mutants.tsv`` holds deliberate one-line faults in the RTL, which are test bugs and
are only ever applied to a copy of the tree. ``dv/mutants/draw.py`` picks the lines with ``shuf``
and a fixed seed and applies the first operator of a fixed list that fits (``==`` to ``!=``,
``&&`` to ``||``, ``+`` to ``-``, a constant bit inverted and so on), about half in control logic.
The first 30 rows were drawn across the units built at the time (common cells 3, ports 5, buffer
manager 6, egress 5, decision path 6, software view 5). Each newer unit got one or two rows when
its own tests first passed: merge sublayer 2, reassembly 2, gate engine 2, timestamps 2, FRER 2,
stream identification 1, Qci 2 and meters 1.

``make mutants`` copies the tree once per row, applies the row, builds the unit test named in
the row and runs it. The test must fail. A build error or the wall-clock limit of 15 minutes
counts as a survivor, while the testbench's own cycle watchdog counts as a kill. Rows run in
parallel, ``JOBS`` at a time, and ``ROWS`` runs a subset, for example
``make mutants JOBS=3 ROWS="M31 M32"``. Every run ends with the eqy proofs in
``dv/mutants/equiv``, and the target fails on a survivor, a row that does not apply or a proof
that does not pass.

Line numbers move as the RTL changes, so the runner follows a moved line through the history of
its file since the row's number was last written. This tells apart lines with the same text, such
as the reset branches of two always blocks in one module. Without that history the old text must
occur exactly once in the file. A row whose line is gone leaves the table and its id is not used
again. M43 (the reset value of a valid bit at stage 7 of the Qci gate engine) left this way when
the engine began to carry each visit and event as one record, and M13 (the release compare of
the buffer reader) left when the compare widened as the buffer's read latency grew from three to
four cycles, after the results below were taken. M19 (the mask of an injected frame in the header
pipeline's result) left when that mask moved to a wire of its own, so that an injected frame
could take the receive-enable and empty-mask reasons. Before the runner used the history,
M08, M25 and M27 were reported as gone although they had only moved, because their text occurs
more than once in their files. Their line numbers, and those of the other moved rows, were then
brought up to date in the table.

Results
~~~~~~~

The whole table was run on the present RTL by ``make mutants`` (``JOBS=4``) after the last CI
rehearsal, in the same folder (see "Failing or not yet run tests"). 39 rows were killed, M06 was
proved equivalent in both configurations, none survived and none was not built. M19 had left the
table before that run, and the rows whose lines moved with the receive fixes (M05, M33 and M34)
still find their lines and were killed.

===  ==========  =======  ===============  ============================
Row  Unit        Kind     Test             Result
===  ==========  =======  ===============  ============================
M02  common      control  unit-cdc_fifo    killed
M03  common      data     unit-cdc_fifo    killed
M04  mac         control  unit-spur_mac    killed
M05  mac         control  unit-trunk_mac   killed
M06  mac         control  unit-spur_mac    proved equivalent
M07  mac         data     unit-spur_mac    killed
M08  mac         data     unit-spur_mac    killed
M09  egress      control  unit-writer      killed
M10  egress      control  unit-reader      killed
M11  egress      control  unit-reader      killed
M12  egress      data     unit-reader      killed
M13  egress      data     unit-reader      killed, then left the table
M14  decision    control  unit-hdr         killed
M15  decision    control  unit-hdr         killed
M16  decision    control  unit-hdr         killed
M17  decision    data     unit-fdb         killed
M18  decision    data     unit-hdr         killed
M19  decision    data     unit-hdr         killed, then left the table
M20  sw          control  unit-mib         killed
M21  sw          control  unit-mib         killed
M22  sw          control  unit-mib         killed
M23  sw          data     unit-mib         killed
M24  sw          data     unit-host        killed
M25  bqm         control  unit-bqm         killed by the 20 ms watchdog
M26  bqm         control  unit-bqm         killed
M27  bqm         control  unit-bqm         killed
M28  bqm         data     unit-bqm         killed
M29  bqm         data     unit-bqm         killed
M30  bqm         data     unit-bqm         killed
M31  merge       control  unit-merge       killed
M32  merge       data     unit-merge       killed
M33  reassembly  control  unit-reassembly  killed
M34  reassembly  data     unit-reassembly  killed
M35  gate        control  unit-gate        killed
M36  gate        data     unit-gate        killed by the directed case
M37  timestamps  control  unit-ts          killed
M38  timestamps  data     unit-ts          killed
M39  frer        control  unit-frer        killed
M40  frer        data     unit-frer        killed
M41  stream_id   control  unit-stream_id   killed
M42  qci         control  unit-qci         killed
M44  meter       control  unit-meter       killed
===  ==========  =======  ===============  ============================

M06 turns ``+ 1`` into ``- 1`` on a lane counter that is one bit wide, which is the same
function, and eqy proves it equivalent for both lane widths. Three rows of the first draw
survived at first: M06, M17 (a result valid bit set by reset in the FDB engine) and M20 (a
counter read between the two octet words dropping the latched high word). M17 and M20 are killed
by a checker that ties every FDB result to an outstanding request and by a counter test that
reads another counter between the two words across a carry.

Run time
~~~~~~~~

Nearly all of the time goes into building the unit testbench of each row, because every copy is
built from scratch. Most builds took about a minute, those of ``unit-bqm`` about 8 minutes, and
most tests failed within seconds. The exception is M25, whose test ran for 11 minutes until its
watchdog. Both batches ran on a machine shared with other builds and simulations. The first (11
rows, load average 15 to 34 on 8 cores, under 2 GB of memory free) took 64 minutes of wall time
and the second (29 rows, load average about 10) took 30 minutes, each including the eqy proofs.

Every C++ compile of a testbench now goes through ccache when it is installed (``.ci/run``
installs it), with the cache in ``BUILD/ccache``. The copies of ``make mutants`` use the cache of
the main build, which ``make test`` has already filled with the unit testbenches, and unit
testbenches are no longer grouped into larger C++ files. A copy therefore recompiles only the
few files that its change touches. Rows start in the order of their unit's build time in the
main build, so the ``unit-bqm`` rows go first. These figures were taken with ``JOBS=1`` builds on
the shared machine at a load average of 19 to 28 on 8 cores. The two uncached builds of
``unit-bqm`` ran side by side, and ungrouped files cost about 6 % more CPU time there.

==============================================  ==========  ========  ========================
Build                                           Wall time   CPU time  Compiles from the cache
==============================================  ==========  ========  ========================
``unit-cdc_fifo``, no cache                     154 s                 none
``unit-cdc_fifo`` with M03, cache of the tree   26 s                  19 of 21
``unit-bqm``, no cache, grouped                 1,114 s     280 s     none
``unit-bqm``, no cache, not grouped             1,146 s     297 s     none
``unit-bqm`` with M28, cache of the tree        98 s                  52 of 54
==============================================  ==========  ========  ========================

``make mutants ROWS="M01 M02 M03" JOBS=3`` (M01 has since left the table) killed all three rows with builds of 51 to 62 s each
and took 337 s with the eqy proofs (load 28). ``make mutants ROWS="M26 M28" JOBS=2``, on a cache
that held the ``unit-bqm`` build of the tree, killed both rows with builds of 35 and 26 s and took
119 s with the proofs (load 10). A build error still counts as a survivor, and so does the
runner's wall-clock limit, which the cache does not change.

Code coverage
-------------

Every unit testbench is built with Verilator's line coverage and with ``--coverage-user`` for the
cover properties of the bound checkers, and ``tb_top`` with the cover properties and with line
points only in the RTL files that no unit testbench builds (``dv/coverage/coverage_top.vlt``). Each run
of ``make test`` then leaves a ``coverage.dat`` in its test folder. ``dv/coverage/coverage.vlt``
turns line coverage off for the testbench, the checkers and the reference model, so only the
RTL has line points. A test that stops on a failed assertion or runs into its wall-clock limit
writes no ``coverage.dat``, while one that fails its own checks still reaches ``$finish`` and
writes it.

Line points on the whole of ``tb_top`` make its build too long for CI. On the shared machine,
with two compile jobs and a load average of 20 to 30, such a build had not finished after 1 hour
50 minutes and was stopped, against about an hour for the same build without coverage, and its
model had one C++ file of 8.7 MB that took over half an hour of CPU time alone. So the line and
branch figures of every file that a unit testbench builds come from the unit testbenches, and
``tb_top`` adds the files that only it builds. Of those, ``icn_tick`` has points. The top level
``icn_switch``, ``icn_ts``, ``icn_fwd`` and three helpers of the buffer manager
(``icn_bqm_first``, ``icn_bqm_ones`` and ``icn_bqm_sel``) hold only instances and continuous
assignments without a ``?:``, which get no point in Verilator 5.052, so no run can give them data.
``make coverage`` lists every RTL file without data and fails on any of them that the
``coverage-files`` row of ``dv/tests/known_issues.txt`` does not name, so a file with real logic
that drops out of every instrumented build still fails it. It also fails when no top-level run
carries line points.

``make coverage`` merges the files with ``verilator_coverage``, keeps the points of ``rtl/``,
drops the excluded ones and prints the line and branch figures and every row of the cover point
table with its hits. It also writes ``coverage.info`` in lcov format, which genhtml can turn into
annotated source. It runs ``make test`` first only when no test has left coverage data, so CI
spends no extra simulation on it. ``--files`` and ``--misses`` of ``dv/scripts/coverage.py``
print the figures of each file and every branch never taken.

Verilator 5.052 gives every always block one line point and every branch its own point: both
outcomes of each ``if``, even one without an ``else``, each arm of an if-else-if chain and of a
``case``, and both sides of each ``?:``. A continuous assignment has no line point, only the
branch points of the ``?:`` in it. Every point lists the source lines of its statements, so we
count a line as hit when any point that lists it was hit, and the branch figure is the share of
branch points hit. The points of all instances of a module are added up, so a line counts as hit
if any instance ran it.

The target is 90 % of the lines and 90 % of the branches, and a hit on every cover point.
``make coverage`` fails on a figure below 90 % or a cover point without a hit, unless the miss is
listed in ``dv/tests/known_issues.txt`` as ``coverage-lines``, ``coverage-branches`` or
``cover-`` and the row's id, the same rule as for a failing test.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one excluded file, line or range of lines per line, each with
its reason. A line without a reason stops the script, and one that matches no point is reported.
A point is excluded only when every line it lists falls in the range. We exclude only code that
no test can ever reach, never code that the tests merely miss:

================================  ============================================================
Excluded                          Reason
================================  ============================================================
``rtl/macros/*``                  simulation models of the ASAP7 SRAM macros, replaced by the
                                  macros themselves in synthesis
default arm of ``rd_state_q``     defensive, the register only ever takes its six named
(buffer reader)                   states
default arm of ``rg_state_q``     defensive, six named states
(Qci registers)
default arm of ``tx_state_q``     defensive, five named states
(host port injection)
default arm of ``rx_state_q``     defensive, six named states
(spur receive codec)
default arm of ``mrx_state_q``    defensive, every one of the six named states has its own arm
(merge sublayer receive)
================================  ============================================================

Cost
~~~~

Coverage slows the simulation down. ``unit-gate`` (seed 1, 6 ms of simulated time) took 57.3 s of
CPU time with coverage and 45.0 s without it, about 27 % more, in two runs side by side on the
shared machine (108 s and 89 s of wall time). The tree copies of ``make mutants`` build with the
same flags as the main build, so that their compiles come from its cache.

Results
~~~~~~~

These figures come from ``make coverage`` after the last run of ``.ci/run`` (seed 1, see "Failing
or not yet run tests"), which merged the data of 24 unit testbenches and 57 top-level tests.

==============================  ========  ====================================================
Figure                          Target    Result
==============================  ========  ====================================================
lines hit                       90 %      99.2 % (5,952 of 5,999)
branches taken                  90 %      98.3 % (2,821 of 2,871)
cover points hit                all 49    49 of 49
==============================  ========  ====================================================

The line and branch points of every file but ``icn_tick`` come from the unit testbenches. Six
RTL files have no line data, because they hold no statement that Verilator counts: the top level
``icn_switch``, ``icn_ts``, ``icn_fwd`` and three small helpers of the buffer manager. The line
and branch figures therefore leave out the wiring of the top level.

The request on the last nibble of a frame, which the top-level tests cannot aim exactly (see
"Top-level tests"), is counted by the checker's cover property ``c_merge_request_last_nibble``
in every test that binds it. ``unit-merge`` hits it 4 times on seed 1.

Corner cases of preemption and gates
------------------------------------

These cases of the merge sublayer and the gate engine were set down ahead of their RTL. The
tests that now run them:

=================================  ==============================================================
Case                               Tests and what they check
=================================  ==============================================================
a request on the nibble where the  ``unit-merge`` places express and hold requests on the exact
fragment reaches its minimum       nibble (MII) or byte (GMII) and compares every mPacket with the
length, and on the last nibble of  transmit rules (see "Requests on one nibble").
a frame                            ``top-preempt_corners`` aims at both at ``addFragSize`` 1 from
                                   the measured request delay, and ``top-blocking`` at the nibble
                                   before the minimum and at the last nibble
an express frame arriving during   ``top-preempt_corners`` holds the partner's respond behind a
verify                             600-byte frame, sends an express frame while the spur verifies,
                                   and checks its wait against 125 us and that two 300-byte
                                   preemptable frames start only after the respond
jabber cut-off in the middle of a  ``top-preempt_corners`` (a cut-off in a 230-byte continuation,
preemptable fragment               ``PORT_STATUS`` and the frame refused) and ``unit-merge``
a gate-list swap while a           ``top-gate_cases``: on spur 0 a swap to a SetAndHoldMAC first
preemptable frame is held          entry keeps hold for its 100 us and a swap to a SetGateStates
                                   entry releases the continuation at the swap, and on trunk 12 a
                                   waiting preemptable frame starts only after the releasing swap,
                                   with one ``MM_HOLD`` rise. ``unit-gate`` checks hold at swaps
                                   against its model
a class closing 70 us ahead with   ``top-gate_spur``: with a SetGateStates close a 1,522-byte
a preemptable frame queued         frame does not start. A preemptable class needs the hold lead
                                   (118.4 us on a spur) and the start allowance before any close,
                                   so with a SetAndHoldMAC close a 400-byte frame does not start
                                   either. The cut is checked in a 300 us window closed by
                                   SetAndHoldMAC, where a 400-byte frame starts, hold cuts it, the
                                   wire is free at the close and the rest follows the release
a new list with its base time in   ``top-gate_cases`` (the old list holds its last states, the new
mid-cycle of the old list, and a   one starts exactly at its base, and a base in the past or under
base time in the past              1 us ahead is refused and counted), ``top-gates`` (random bases
                                   inside a cycle), ``unit-gate``
the PTP clock stepped back by      ``top-gate_cases`` steps back by 999,999,000 ns while class 3 is
about 1 s while a gate is closed   closed. Every gate reads open at once, the waiting frame leaves
                                   within 5 us, and the list restarts only at the base time of the
                                   next change written. ``unit-gate`` steps the time both ways
=================================  ==============================================================

Known issues
------------

Each item is a test that fails or has not yet run on the present design, a target that is
missed, or a weakness of the design or of its checks. Failing tests listed in
``dv/tests/known_issues.txt`` run in ``make test`` without failing it.

Failing or not yet run tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The last run of ``.ci/run`` was made from a clean clone with an empty HOME, with ``JOBS=4``, on
the present design and testbench, on a machine shared with layout runs. Of its 84 unit and
top-level tests (seed 1), 83 passed, and the run stopped after the test phase as it must. The
one failure was ``unit-meter``, which did not build because the shared Qci bench had come to read
a meter count that the meter testbench did not declare. With the declaration added it passed,
and then ``make coverage``, ``make formal`` and ``make mutants`` passed in the same folder (see
"Code coverage", "Formal" and "Mutants").

``top-fit_verify`` and ``top-fit_preempt`` drive the two waits that the fit check once left out
(see "Scheduled traffic and shapers"). On the design before the fit change ``top-fit_preempt``
(seed 1, 127 us simulated) failed as it should. No hold rose ahead of the SetGateStates close, the
continuation after the express frame was on the wire from 2,669 to 9,030 ns after the window
opened, against a close at 8,832 ns, ``TX_OVERRUN`` of trunk 12 was 1, and ``MM_HOLD`` was 0
where the model expected 2. A first version of ``top-fit_verify`` held two spurs with a 300-byte
frame while the verify or respond fell due, and it passed on that design, because the control
mPacket went first and the class 7 frame took the next window. The present version sweeps the
fall across the frame's way from its reader on trunk 12, and it was not run on that design.

The tests of the later review cases failed on the design before their fixes, at the checks
below (seed 1), and pass on the present design. Every other check of these tests passed on both.

==========================  ==========================================  ==============================================
Test                        Check that failed before the fix            Seen on the design before the fix
==========================  ==========================================  ==============================================
``top-rx_reason_long``      the reason of each 1,600-byte frame         ``OVERSIZE`` for ``rx_er`` on bytes 1,523,
                                                                        1,530 and 1,599, for the receive reset from
                                                                        byte 1,560, for the preemptable frame (without
                                                                        ``MM_ASS_ERROR``) and for both spur frames
``top-rx_reason_preamble``  ``RX_ERROR``, ``JABBER`` or ``RX_TIMEOUT``  nothing counted for any ``rx_er`` before the
                            for each burst                              first data byte or for a receive timeout in the
                                                                        preamble, and ``RX_CUTOFF`` without ``JABBER``
``top-preempt_order``       class 0 frame A ends before class 0 frame   B started at 40.42 us and A ended at 52.77 us
                            B, enqueued after it                        with the enable cleared, B at 73.93 us and A at
                                                                        86.28 us with class 0 made express, and B cut A
                                                                        when class 0 was made express during A's first
                                                                        fragment
``top-tx_reenable``         the frame that arrives 4 us after the       ``PORT_STATUS`` read 8 as the frame arrived,
                            byte-limit re-enable is sent                the frame was never sent, and ``PORT_DOWN`` of
                                                                        spur 1 read 4 against 3
``top-host_controls``       ``RX_DISABLED`` 2 and nothing sent with     both frames sent on trunk 12, ``RX_DISABLED``
                            receive disabled                            0 and ``RX_FRAMES`` 2
``top-host_controls``       ``NO_DEST`` 2 at port 14 for empty masks    ``NO_DEST`` 0
``top-host_controls``       ``TX_OVERRUN`` of port 14 is 0              1
``top-host_controls``       with transmit disabled nothing ready,       ``HOST_RX_STATUS`` 000C0481, ``QUEUE_DEPTH``
                            queue depth 0, ``PORT_DOWN`` 4              00010001, then 00020002, and ``PORT_DOWN`` 0
``top-absent_ports``        no checker fails, and ``PORT_STATUS`` of    ``a_bg_every_round`` failed at 4.96 us, and
                            an absent port reads 0xC                    with that fixed ``PORT_STATUS`` read 0
``top-absent_flood``        no ``PORT_DOWN`` at an absent port          one ``PORT_DOWN`` at each of ports 4 to 11 and
                                                                        13
==========================  ==========================================  ==============================================

The reset handshake of the clock-crossing FIFO, the shared round-robin pick of the buffer manager
and the reassembly unit's event queues were changed before the last CI rehearsal, so every test
of that run, and the checkers added with the proofs, ran on the changed design.

Forwarding, buffers and streams
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The allocation, link and frame-info picks of the buffer manager and the release and dequeue
  picks of its queue manager keep a pick until it is granted. Their bound check allows a waiting
  client at most N - 1 grants to the other clients, so it bounds the share but not the wait in
  cycles, which depends on how often hold comes. The storm of ``unit-bqm`` never holds a pick often enough
  to starve a client, so the starvation is shown by ``unit-bqm_pick`` and not by ``unit-bqm``.
* No test inserts an R-TAG into a preemptable frame that an express frame then cuts, so the
  editor of the preemptable reader is checked across a cut only with tags removed
  (``top-gates``).
* ``unit-bqm_pick`` runs at most 4 clients, and the earlier pick exceeded its bound only at 5
  and 6, so only ``bqm_pick.sby`` shows that fix.
* The bounds of ``icn_bqm_pick`` (N - 1 grants to others, N + 1 open cycles) are proved up to 8
  clients, and those of ``icn_bqm_rr`` at 3 to 6. The picks of the buffer manager have 10 to 58
  clients, where they are checked only in simulation. The wait in open cycles holds only while no
  client withdraws a request that was not granted.
* A dequeue pick whose queue is busy waits for it (three cycles at most) rather than giving way to
  another reader.
* A frame of a stream adds 4 to 7 cycles to the frame-end decision stage, and a frame that waits
  for its meter holds back Qci intake for the frames behind it. The frame-end pipeline therefore
  keeps its rate of one frame every 4 cycles only on average, not for every mix of streams.
* A trunk has no receive guard, so a trunk PHY that holds ``rx_dv`` high keeps the first 1,522
  bytes of its burst, up to 12 cells, in the buffer until the port's receive reset. The frame check
  no longer ends such a burst at its 1,523rd byte, because the burst's reason must be taken from
  the whole of it. This was found by reading, and no test drives it.
* Table sizes below the full size are tested by the unit testbenches at the layout sizes and by
  the two short tests of the layout build. The reference model knows only the full table sizes,
  so no top-level test runs congestion, many stations or table numbers past the layout sizes
  with the smaller tables. The Qci unit test keeps 128 filters at every size, so the 32-filter
  table runs only in ``top-absent_ports``.
* Stream identification entries have no ingress-port mask, and yellow frames of a meter are not
  marked with DEI.
* Timestamps are within one core cycle with a synchronizer model whose first stage resolves late
  only for a change within 50 ps of the clock edge (``unit-ts``). With the wider window of the
  FIFO testbench's model the worst error reaches about 3.9 ns.

Scheduled traffic and shapers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The shaper's send window used to end up to four line clocks before the frame left the line,
  because the port took it from the transmit codec, which writes ahead of the line half of the
  FIFO. A backlogged class then started slightly early, and ``top-cbs`` failed on starts without
  credit and on ``CBS_CREDIT`` reads above the model. The port now takes the window from the FIFO
  pops (microarchitecture, "Express and preemptable paths"). ``unit-spur_mac``,
  ``unit-trunk_mac`` and ``unit-merge`` check every window against the transmit pins, at most
  15 ns late at either end and within 5 ns of the burst's length, after an idle line and back to
  back. These checks fail on the earlier design, whose window opened about 17 ns early on a
  trunk and 0.8 to 0.9 us early on a spur. ``top-cbs`` (seed 1) now passes with 99.928 and
  249.944 Mb/s for the classes reserved 100 and 250 Mb/s, and the model reports no error. The
  window still lags the pins by about four core cycles at both ends, so a ``CBS_CREDIT`` read
  during a frame can differ from the model by the slope over those 10 ns.
* An express frame on a port with preemption active could overrun its gate close while it waited
  for a preemptable mPacket to reach a cut, because the fit check allowed it only the start
  allowance before its first byte. That wait can reach ``143 + 64 * addFragSize`` byte times, so
  the interface specification ("Fit check and hold") now gives such an express class the hold lead
  in place of the allowance, and the fit check follows it. ``unit-gate`` checks the rule on a 3 us
  window at ``addFragSize`` 0 and 1 and without preemption, and the case fails on the design before
  the change (a 100-byte frame taken 1,612 ns into the window, where 464 ns are allowed). The
  reference model follows the rule too, and takes the choice of such an express frame as up to
  the hold lead before its start.
* A verify or respond that became due while an express frame was on its way from its reader
  (offered, fetched, or not yet at the eMAC intake) went ahead of that frame and added up to 84
  byte times that the fit check does not include. This was found by reading. The merge sublayer
  now starts a verify or respond only once the express path has been closed for it for 2 cycles
  and no express frame is offered, fetched or in the intake, so the frame chosen first goes first
  (interface specification, "Fit check and hold"). ``unit-merge`` checks it on a spur and a
  trunk, once with the partner's verify ending while the reader model fetches for 80 byte times
  and once with our own first verify asked for during such a fetch. The bound checker's
  ``a_vr_after_chosen_express`` asserts it for every verify and respond. On the design before
  the change the first case fails on the trunk, where the respond goes out ahead of the frame
  (SMD-R before SMD-E). The second case was not run on that design. ``unit-merge`` (seed 1)
  passes after the change.
* A preemptable frame whose gate closed at a SetGateStates event was fitted whole, although
  express frames could preempt it and push its last fragment past the close. Hold now rises its
  lead ahead of every close of a preemptable class, and with preemption active such a class needs
  the lead and the start allowance, as it did for a SetAndHoldMAC close. ``unit-gate`` compares
  hold with its model in every cycle of every case, the random lists with random preemptable
  masks included, and a directed case on a trunk checks one rise of hold per close and a
  1,500-byte frame taken on the preemptable path up to 1,944 ns before its close, and never
  without preemption. On the design before the change ``unit-gate`` fails at the first such
  close, in the express-wait case, whose preemptable class 0 closes at every cycle start (hold 0,
  model 1). After it the directed case takes the frame up to 8,062 ns into its 10 us window,
  where 8,056 ns are allowed with 20 ns for the pipeline, and counts 4 rises in 4 cycles with
  and without preemption. The whole run counts 181 rises of hold.
* A preemptable frame that has been chosen but has not started when hold rises starts when hold
  is released. Express frames chosen during the preemptable reader's start-up, a verify or
  respond, or hold for a SetAndHoldMAC event that keeps its class open can hold it back that long.
  When the hold is the one ahead of its own close, the frame starts after its gate has closed. It
  is not on the wire at the close, so it counts no ``TX_OVERRUN``, but it is sent outside its
  window. The interface specification states this behaviour. Keeping the express path closed
  while a preemptable frame is on its way would remove the case, at the cost of the reader's
  start-up on every express frame that meets one, and it has not been done. No test drives it.
* ``top-gates``, ``top-gate_cases`` and ``top-preempt_corners`` were first run on this design
  while the reference model still followed the earlier rule, and ``top-gates`` and
  ``top-gate_cases`` then failed on cuts and hold reads that the new rule explains. After the
  model followed the rule, all three passed on seed 1 in the last CI rehearsal.
* Hold ahead of a preemptable close stops every preemptable class for the hold lead, 118.4 us on
  a spur and 1.544 us on a trunk at ``addFragSize`` 0, once per close, and each rise counts
  ``MM_HOLD``. Lists that close preemptable classes often therefore lose that much preemptable
  bandwidth.
* The fit check looks at the next four gate events only, so a class that stays open across more
  than four short entries is held back more than it needs to be.
* The gate window runs dry when five or more entries in a row are each shorter than the walker's
  step of 8 cycles, which needs a time bus faster than 5 ns a cycle (for example entries of 50 ns
  at 25 ns a cycle). The fit check then holds back frames until the walker catches up. The
  interface specification ("Gate control lists") limits the gate timing rules to 5 ns a cycle, so
  this is the specified behaviour, and the ``unit-gate`` case for mutant M36 keeps every gate
  closed during its bursts to avoid it. No test runs 40 ns entries at 5 ns a cycle, the edge of
  the rule.
* No test drives the shapers of the host port, and only its overrun rule drives its gates, in one
  ``unit-gate`` case and in ``top-host_controls``. ``unit-sched`` and every other top-level gate test
  use spurs and trunks only.
* The host port's shapers take "transmit active" from its reader's busy signal, which only
  approximates the time the frame spends in the extraction buffer.

Frame preemption
~~~~~~~~~~~~~~~~

* ``top-mpacket_flood`` passes on the design before counter events were merged as well, so it
  does not show the lost events of that design. At the top level nothing slows the MIB enough.
  The storms raise about one event every 8 cycles from both trunks together, and the densest
  bursts the receive path takes (a continuation that ends after its fragment count byte, every
  4 byte times on each trunk) would raise one every 3.2 cycles, both below the one event every
  two cycles that the reassembly unit passes. The storms carry 2 data bytes and an mCRC in every
  continuation, so they stay below that densest rate. The earlier design loses events only when
  the MIB takes them far more slowly, as in the unit floods with a stalled event port.
* The receive rules give no shortest gap or preamble that the receiver must take for an mPacket.
  The flood keeps the 12-byte gap and the preambles of "Delimiters" outside its storms, and the
  storms use one preamble byte and one idle byte, which the receive path takes.
* Two outcomes of the receive rules are open, and the flood keeps away from both: whether a frame
  reassembled from two or more mPackets with a good FCS but an illegal length counts
  ``MM_ASS_OK`` (the model allows either, the link partner model of the testbench counts it), and
  whether a fragment of only four bytes is a good mCRC of no data (the model takes it as one, the
  partner model needs a data byte).
* The mCRC is built as the interface specification defines it, the FCS of the fragment with its
  last two bytes on the wire inverted, in the switch, the link partner model and the reference
  model alike. The fpp dissector of tshark inverts the first two bytes instead, so it calls every
  mCRC of the switch bad. Which reading of Clause 99 a real link partner follows has not been
  checked against one.
* The port's ``sts_tx_active`` now stays low while a verify or respond is sent, so the scheduler
  sees no frame of the last express class during it. ``unit-merge`` checks that no verify or
  respond on the pins has a window (207 at seed 1, spur and trunk together). On the earlier design
  this check fails at the first verify on the spur when it is run with the timing limits widened
  so that it is the only check that applies.
* A running preemptable fragment is no longer cut for the bytes of an underrun express frame that
  the eMAC intake only drains. No test reaches this case, because with the settle rule of the
  express path (microarchitecture, "Express and preemptable paths") no fragment can start while
  the intake drains. Only the bound checker's ``a_cut_has_reason`` guards it.
* A frame that is already in the pMAC's intake when preemption stops being active is sent with an
  SFD. Its transmit timestamp takes its kind from the MAC that started the mPacket, which
  ``unit-ts`` checks on every lane, but no top-level test stops preemption under timestamped
  traffic.
* The requests that ``unit-merge`` places on one nibble or byte run at ``addFragSize`` 0 only,
  and hold is placed in start fragments only.
* A dropped final fragment keeps its reassembly context open, and the frame's cells with the
  preemptable writer, until the next start fragment or receive reset, as the rules require.
* A link partner that flooded a trunk with mPackets of a few bytes used to raise counter events
  faster than the MIB took them, and a pending count of the reassembly unit or a port then lost
  events. Repeated events of one counter are now merged into one MIB update, and the counts are
  sized for the worst rate (microarchitecture, "Event rate under a flood"). The floods of
  ``unit-reassembly`` and ``unit-trunk_mac`` fail on the earlier design, at its first overflow
  about 240 cycles into the reassembly flood (``a_no_overflow`` on trunk 13) and 0.5 us into the
  trunk flood (``a_mib_no_loss``). The flood of ``unit-spur_mac`` passes on the earlier design
  as well, because a spur raises a port event at most every 80 cycles and the earlier queue
  passed one every 38. The sizing takes the MIB's wait of at most 38 cycles, which holds for
  19 sources (``unit-mib`` measures 26). A new source needs the calculation again, and the bound
  checkers report a loss if it is missed. ``top-mpacket_flood`` floods both trunks at the top
  level and passes, but it passed on the design before this change too, because at the top
  level the MIB is never held off long enough for a pending count to overflow.
* A merged source of a port's event queue sends the counter number it shows at the time of the
  pick, so it must keep one number. The ports feed constants, and no checker tests it.
* Found by reading, and no test drives them: with preemption disabled, a burst whose delimiter is
  not the SFD is ignored without a count, and with it enabled, a continuation that ends before
  its fragment count byte is ignored the same way. Neither carries a frame, but the burst leaves
  no trace in the counters.
* The MIB's 32-bit counters wrap, as the interface specification says. Under a flood at the full
  rate a trunk's runt counter wraps after about 100 s, so software that wants exact totals must
  read it more often.

Timing and synthesis
~~~~~~~~~~~~~~~~~~~~

* ``make synth`` of the present design finishes in about an hour and meets 400 MHz at the slow
  corner before placement, with +1.33 ns of setup slack and no failing endpoint, and every
  bounded clock crossing meets its bound (synthesis README, "Full-size results"). This is before placement and clock trees, with ideal clocks and
  no wires, so it says nothing yet of the layout.
* ``make gate GATE_CONFIG=layout`` passed on the layout build's netlist of the design before
  the fixes of the later review cases (659,540 cells), and it was not run again on the present
  design. Started from unknown values in Icarus, it leaves reset with every control
  output known, reads the ID register, and floods a frame from trunk 0 to all four spurs, in 996 s
  of CPU time. The full-size netlist was not simulated, because the layout netlist alone needs
  7,003 MB to compile in Icarus, and the layout build has one trunk, so the trunk-to-trunk part of
  the check has not run at gate level (synthesis README, "Gate-level check"). The netlist of the
  design before the present FIFO reset handshake failed the check, with its transmit enables
  unknown after the init walk.
* ``make pnr`` fails, because ``icn_bqm`` does not route. On the present flow its global route
  ends with 15,258 overflowing routing resources (GRT-0116), and all 6,322 congested regions lie
  within 60 um of the die edge, 93 % of them within 20 um, where its 7,197 pins sit. Before
  that, at 50 % core utilization on a 377 um die, the repair after clock tree synthesis found
  no setup violation, but its hold repair left 159 endpoints at most 187 ps short at WC, and
  setup 8.9 ps short. A second call of the same repair on that placement closed them with 382
  more buffers (+0.7 ps at WC, 0.0 at BC), but the flow calls it once after clock tree
  synthesis. Global routing alone on that placement, with five congestion iterations, left 19,704
  overflowing resources with its pins on two layers and 7,148 with them on four. Pins on four
  layers and a repair that is called again while it makes progress are the next steps, and
  neither was tried in a full run.
* The other 22 units pass (synthesis README, "Layout results"). Eight of them were laid out on
  the present flow: the time stamper, frame end, forwarding, header, spur and trunk ports, and
  the host port's writer and reader. The host port's scheduler passes on the flow before the
  clock pin and the sink clusters, and the other 13 units on the flow before the hold buffers as
  well. These 14 were not laid out again after the last change to the flow. No complete
  ``make pnr`` of the present flow has run, because the units route one at a time and a single
  detailed route took up to 99 minutes and 18.9 GB. The wiring at the top level between the units is not laid out by
  this flow at all.
* An earlier layout of the whole layout build placed the packet buffer's write enable across 24
  macros and about 400 um with only 0.21 ns of slack, before clock tree and routing. Every bank
  now registers its own copy of the access, and the layout build's buffer has 8 macros. The
  buffer manager's own layout has not routed, so the gain is not confirmed after routing.
* After the changes of the fit check, ``make synth-units`` was rerun for ``icn_sched_window``
  (+0.74 ns from ``time_step`` to ``commit_applied``, +1.64 ns register to register) and
  ``icn_mac_merge`` (+0.74 ns from ``e_valid`` to ``p_ready``, +1.90 ns register to register).
  The other units were not rerun.
* Each of the 14 core units that ``make synth-units`` times alone meets 2.5 ns at the slow
  corner, so no unit has negative slack. These are unit-level figures, with an ideal clock, no
  placement, no wires and 30% of the cycle outside every unit port (see the synthesis README,
  "Unit timing"), and they do not stand in for the full-size figure. The tightest unit is
  ``icn_fe`` at +0.40 ns, on a path from ``ev_valid[18]`` straight through to ``ev_ready[28]``.
  The tightest register to register path is in ``icn_time`` at +1.22 ns, through 20 cells of
  the seconds increment.
* The countdown of each gate window slot and a shaper's credit step were restructured
  (microarchitecture, "Scheduler and egress reader"). Every slot picks a distance that was counted
  down ahead, and a shaper picks among candidate sums whose limits are tested against margins
  kept beside its registers. The new window and shaper were run in lockstep with the old ones,
  bound beside them in ``unit-gate`` (2.4 million cycles on each of two ports), and the shapers
  also under random slope, limit and enable writes (8 million cycles with both limits reached
  often). No slot, credit or output ever differed. That comparison is not part of the tree.
* ``icn_reassembly``, ``icn_mib`` and ``icn_mac_mib_queue`` are not in the list of
  ``make synth-units``. Timed alone the same way after the counter events were merged (with
  ``SYN_UNITS`` set to the three, the queue taken from trunk 12), they meet the cycle with
  +1.43, +0.41 and +0.73 ns port to port and +1.86, +1.40 and +1.91 ns register to register.
  The worst of ``icn_mib`` is its arbiter path from ``ev_valid`` to ``ev_ready``, which the
  change does not touch. After the shared pick's pointer change and the reassembly unit's move
  to ``icn_mac_mib_queue``, ``icn_bqm_qm_issue``, ``icn_bqm_buffer`` and ``icn_reassembly`` were
  timed alone the same way. They meet the cycle with +0.57, +0.69 and +1.42 ns port to port and
  +1.87, +1.92 and +1.89 ns register to register. The worst register to register path of the
  buffer ends at the pointer of the spur group's pick, 9 cells deep.
* The paths that a gate count had put over the budget meet the cycle when timed in their unit.
  The first two rows were measured after the restructuring, the others on the design before it,
  whose other units are unchanged.

  ================================  ==========================================================
  Path                              Worst slack in its unit (``make synth-units``)
  ================================  ==========================================================
  Gate window slot countdown        ``icn_sched_window``, +1.63 ns register to register
                                    (``cmt_x_q`` to ``cmt_carry_q``, 14 cells), and the
                                    unit's worst is +0.69 ns from ``time_step`` to
                                    ``commit_applied``
  Shaper credit step                ``icn_sched_cbs``, +1.57 ns from ``cbs_carry_q`` to
                                    ``cbs_frac_q`` (19 cells), and +0.96 ns from the
                                    ``cbs_idle_slope`` input
  FRER stage 2 into ``ev_valid``    ``icn_frer_pipe``, +1.83 ns into ``ev_valid_q`` (12 cells);
                                    the unit's worst register path is +1.65 ns, from the state
                                    RAM to ``u_latent.lat_minus_q``
  Stream identification key fanout  ``icn_stream_id``, +1.17 ns from the ``id_vid`` input to
                                    ``sid_s1_match_q`` and +1.86 ns register to register
  Keep select of the picks          ``icn_bqm_qm_issue``, +1.83 ns into ``rel_pick_q`` (12
                                    cells); the unit's worst is +0.61 ns from ``busy_queue`` to
                                    ``flush_issue``
  ================================  ==========================================================

Checkers and models
~~~~~~~~~~~~~~~~~~~

* Several bound-checker properties restate the RTL they check and cannot fail. They are
  ``a_frame_slot``, ``a_bg_slot``, ``a_no_entry_in_hold``, ``a_frames_after_init``,
  ``a_write_stage2``, ``a_hold_frame`` and ``a_result`` in the FRER checker, ``a_take_slot``,
  ``a_frame_slot``, ``a_sw_slot``, ``a_bg_slot``, ``a_bg_every_round``, ``a_bg_idle_step``,
  ``a_refresh_sweep``, ``a_read_priority`` and ``a_step_stops`` in the Qci checkers,
  ``a_latency`` and ``a_cfg_ack`` in the stream identification checker, and ``a_pre_no_hold`` and ``a_pre_elig_only_active`` in the
  scheduler checker. The two priority trees are checked against a lowest-hit reference and every
  recovered frame must fall in exactly one recovery case, but the history and ``RecovSeqNum``
  updates and the order of the Qci checks rely on the unit and top-level tests alone.
* The reference model decides a frame's receive enable when the frame is reported at its end. A
  ``PORT_CTRL`` write that clears the receive enable after that but within 2 us of the frame's 64th
  byte can still drop the frame as ``RX_DISABLED`` in the switch, while the model takes it as
  received. Only ``top-jabber`` disables receive, and not at such a moment. This was found by
  reading the model.
* A receive reset can discard a frame that the model had to resolve early, for a copy on another
  port that needed the frames ahead of it. The model then takes back the frame's copies and its
  ingress counts, but the frame keeps its effects on stream filters, meters and FRER, and the
  ``PORT_DOWN``, ``ADMISSION`` or ``NO_DESC`` counts the model was sure of. Its learn is kept too
  when a later learn has changed the same bucket. ``top-reset_rx_end`` keeps the other ports quiet,
  so it never meets this case.
* The Murphi models were not rerun after the RTL of the merge sublayer and FRER was written.
* The reference model ignores a burst that never reaches its SFD, so it would not expect the
  ``JABBER`` or ``RX_TIMEOUT`` drop and the ``RX_CUTOFF`` that the switch counts for a guard cut in
  such a burst. ``top-rx_reason_preamble`` cuts only bursts that go on to their SFD. This was found
  by the test's writer, and no test drives the case.
* No test checks the idle before the first frame after a stall cut-off with a stopped transmit
  clock, which the interface specification bounds in "Port guards". ``unit-spur_mac`` sends its
  next frame more than 40 us after the clock returns, and no top-level test drives the case.
* The pointers and the storage of the clock-crossing FIFO have no reset, against the rule that
  all control state is reset. The handshake clears both pointers in every episode before either
  half leaves reset, because an asynchronous clear would reach the other half while it still
  runs. ``unit-cdc_fifo_x`` shows that the FIFO leaves its first reset with known outputs when
  every flop starts unknown, in RTL and in a netlist of Yosys's gate cells. A netlist mapped to
  ASAP7 cells passed the same twelve cases once with the cells' Verilog models, outside
  ``make test``. The full-size netlist has not been simulated from X.
* ``unit-cdc_fifo`` was also run once in Icarus from X, with one declaration of its
  synchronizer model rewritten for Icarus. Its ten random FIFOs passed every transfer without an
  error, but the run failed on two checks of the testbench. The replay FIFO never left reset,
  because its raw write reset is low from time zero and rises before the first write clock
  edge, so in a four-state simulation its reset synchronizer never sees a reset. And none of the
  32 short read resets of ``u_pulse_rd_slow`` landed in the acknowledge wait (5 do under
  Verilator), so its check of that count failed. That run is not part of ``make test``.
* Metastability in the FIFO reset handshake is simulated only by a synchronizer model that
  resolves one edge late. The formal model of the FIFO has no metastability beyond the
  synchronizer flops, so the proof never sees the bits of the assert, release, phase and ping, or
  of the read state, echo and pong, arrive one edge apart. Only ``unit-cdc_fifo`` covers that.
  The phase a write half picks after its reset can move two bits at once.
* The reference model checks a preemptable frame that starts as hold falls only for having
  fitted at some moment after it arrived or after the preemptable frame before it ended, because
  the interface specification lets a frame chosen before hold rose wait behind express frames, a
  verify or a respond. A frame that starts late for another reason passes that check.
* The model allows an ``MM_HOLD`` count of 0 on a port whose merge sublayer was never enabled,
  although every rise of hold counts. Hold now rises ahead of every close of a preemptable class,
  so such a port can count rises that the model does not require.
* The ``TX_OVERRUN`` check at the end of ``top-blocking`` and ``top-preempt_*`` can only catch a
  count without a cause, because these tests run no gate list and no gate ever closes.
* ``top-gates`` keeps every base time 400 us (spurs) or 40 us (trunks) after its change, which
  covers the longest frame of its traffic cut by two express frames. A frame held back longer
  than that would still be on the wire at a swap, where an overrun is allowed, and would fail the
  test's check.
* ``top-fit_verify`` requires a control mPacket to meet a class 7 frame back to back, which also
  happens when the verify or respond fell due after the frame had started. On the design after
  the fit change nothing therefore shows that an attempt fell inside the frame's way from its
  reader, and only the failures on the design before the change show that the sweep reaches it.

Coverage and CI
~~~~~~~~~~~~~~~

* The unbounded proof of the clock-crossing FIFO's order properties (``cdc_fifo.sby``, task
  ``prove``) passed on the present text in 586 s and in 570 s, but ran out of time in four other
  runs at a higher load, because abc pdr's time slices per output make its path depend on the
  load (see "Formal"). ``formal-cdc_fifo:prove`` is therefore listed in
  ``dv/tests/known_issues.txt``. A time-out or an undecided result of that task is reported
  without failing ``make formal``, and such a run proves nothing about the FIFO's order, while a
  counterexample fails the target.
* The line and branch figures of every file that a unit testbench builds come from the unit
  testbenches only, because ``tb_top`` carries line points only in the files that no unit
  testbench builds (see "Code coverage"). Six RTL files, the top level ``icn_switch`` among them,
  hold only instances and continuous assignments and have no line data. ``make coverage`` passes
  on these six only because the ``coverage-files`` known issue names them. Toggle coverage, which
  would measure them, is not run.
* The CI run misses its aim of about 30 minutes on 8 cores and the budget of about 200 minutes of
  CPU time for a machine with two cores. Two rounds of changes cut it from about 308 CPU minutes
  to about 217 (a second, small build of ``tb_top``, line clocks whose falling edges come on core
  clock edges, and model calls compiled once). The layout build of ``tb_top`` and the tests of the
  later review cases brought it back to about 240 in one rehearsal, and the newest run, beside
  layout runs, took 309 (see "CPU time of a CI run"). What remains is mostly in the 17
  full-size tests, the unit testbenches' builds, the checkers' third of every top-level run, and
  the 30 minutes the FIFO's order proof takes when it runs out of time.
* ``unit-bqm`` waits for the first init walk after power-up without a bound of its own, unlike the
  walk after a later reset, so a walk that never ends (M25) is caught only by the 20 ms watchdog.

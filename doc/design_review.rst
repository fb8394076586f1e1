Design review
=============

The plan was reviewed before any RTL was written, against the requirements alone. Concrete
cases were worked through it (operations that meet on the same state, full queues, errors and
resets in mid-operation) and its budgets were recomputed. A second reading of the plan against
the requirements added cases R1 to R4. Rows F1 to F3 are faults of the fit check found after the
RTL was written, F1 by reading, and rows P1 and P2 are faults that the formal proofs found.
Rows L1 to L12 come from a later review of the design and its constraints, and row L13 from a
test written for L9. Each test named for them failed on the design before its fix.

Each row is a case that broke the design as it then stood, with the fix now in the design and
what covers it. A name with a ``unit-`` or ``top-`` prefix is a test of ``make test``, and a
name ending in ``.sby`` is a proof of ``make formal`` (verification plan, "Formal"). Where no
test reaches the exact case, the last column says so.

===  ========  =================================================  =================================================  ====================================
No.  Severity  Failing case                                       Fix                                                Covered by
===  ========  =================================================  =================================================  ====================================
1    High      A 64-byte frame ends as its header is posted. The  Each writer holds its end event until the header   ``unit-writer`` (header done before,
               frame-end pipeline reads frame info before the     pipeline reports its head cell done, aborted       in and after the end cycle),
               header result is written and forwards the frame    frames included.                                   ``top-short_frame``
               by the result of the cell's previous frame.
2    High      The 1 ms tick reads FRER function F, a frame       Only the frame-end pipeline writes Qci and FRER    ``unit-frer`` (the tick at 16
               updates F, and the tick writes back its stale      state. Background work runs as its operations,     offsets from a frame of its
               copy. A sequence number is forgotten and the       under the per-function interlock.                  function), ``unit-meter`` (refreshes
               other trunk's copy is delivered twice.                                                                meeting frames of one meter)
3    High      A broadcast flood of 64-byte frames takes all      Admission reserves a descriptor per accepted       ``top-desc_flood``, ``unit-bqm``
               2,048 descriptors while cells remain, so the       queue, keeps a reserve for express classes and
               enqueue corrupts a list or stalls the frame-end    limits frames per queue. A refused copy is
               pipeline.                                          counted as ``NO_DESC``.
4    High      One editor serves both MACs of a port, so an       One editor per egress reader, ahead of its own     ``unit-reader`` (each reader's own
               express frame interleaves with a preemptable       FCS generator.                                     editor), ``top-gates`` (tags removed
               frame that is having its tag inserted.                                                                on both paths of a preempting port).
                                                                                                                     No test inserts a tag into a
                                                                                                                     preemptable frame that an express
                                                                                                                     frame cuts.
5    High      Under a hold schedule a 1,522-byte preemptable     With preemption active, a preemptable class needs  ``unit-gate`` (a 1,500-byte frame
               frame never fits before its gate closes and its    only the hold lead and the start allowance before  taken in a 10 us window),
               queue blocks for good.                             its close, and hold cuts the frame there.          ``top-gates``
6    High      The blocking budget used a start fragment. A       Budget is 117 us at ``addFragSize`` 0. During      ``unit-merge``, ``unit-sched``,
               123-byte continuation cannot be split, and during  verify no preemptable-class frame of more than     ``top-blocking``,
               verify an express frame can wait 1.23 ms.          119 bytes starts on a spur. A failed verify is     ``top-preempt_corners`` (express
                                                                  counted.                                           frame during verify, failed verify)
7    High      One free cell is left, a writer takes it, and a    One cell always stays on the free list as its      ``unit-bqm`` (last cell taken at 16
               reader splices a freed frame onto the old tail,    tail. Allocation and splice in one cycle are       offsets from a splice),
               whose link the writer then overwrites. Cells       ordered with forwarding.                           ``top-cell_drain``, ``bqm_own.sby``
               leak.
8    High      ``rst_core_n`` pulses while a trunk receives.      One init-done signal holds the receive FIFOs'      ``top-reset_core``
               Frames are forwarded by a table that is still      core halves, host injection and ``apb_pready``
               being cleared.                                     until the walk ends.
9    Medium    Frame info needs 87 bits but two macros give 78.   Frame info uses three macros. Receive timestamps   ``unit-bqm`` (frame info of every
                                                                  for the host port live in the timestamp unit.      frame read back), ``unit-ts``
                                                                                                                     (receive store)
10   High      FRER recovery ran before admission, so a copy      Admission comes first. History records a number    ``unit-frer`` (leading copy refused
               dropped at a full queue was recorded and the       only when a queue accepted the frame.              at the wrap), ``top-frer_cases_1``
               other path's copy discarded as a duplicate.
11   Medium    Hold is active at a list swap and the new list     At a swap hold is released unless the new list     ``unit-gate``, ``top-gate_cases``
               never releases it.                                 starts with SetAndHoldMAC.                         (swaps on trunk 12 and on spur 0
                                                                                                                     with a frame held)
12   Medium    The transmit watchdog cuts off a port whose clock  A cut-off flushes the transmit FIFO through its    ``unit-spur_mac``,
               stopped mid-frame, and the rest of the old frame   reset handshake.                                   ``top-tx_watchdog``
               goes out when the clock returns.
13   Medium    An aborted frame's cells were freed by its writer  Only the frame-end pipeline frees dropped frames.  ``unit-fe`` (dropped frames freed by
               and again by the frame-end pipeline.                                                                  the decision stage), ``top-traffic``
                                                                                                                     (frames with a bad FCS under the
                                                                                                                     buffer checkers), ``bqm_own.sby``
R1   High      A preemptable class closes through SetGateStates   Hold is asserted ahead of every close of a         ``unit-gate``, ``top-gate_spur`` (a
               70 us ahead. A 1,522-byte frame starts because a   preemptable class, early enough for an             1,522-byte frame and a 70 us window)
               minimum fragment fits, and runs 1.15 ms past the   unsplittable 123-byte fragment, and with
               close.                                             preemption active its frame must start before
                                                                  hold. Every other frame starts only if it ends by
                                                                  the close.
R2   High      A new list with base time 10.250 ms swaps in at    A new list starts exactly at its base time, the    ``unit-gate``, ``top-gate_cases``,
               the old list's next boundary (11.000 ms), so its   old list's last gate states holding after its      ``top-gates``
               phase is wrong for ever.                           last whole cycle. A base time that is not in the
                                                                  future is refused.
R3   High      Noise corrupts a frame's SA, the header pipeline   Learning moved to the frame-end pipeline, after    ``unit-fe`` (learning from good
               learns it, and the frame is then dropped for its   the FCS, length and VLAN checks.                   frames only), ``top-bad_sa``
               FCS. Another station's traffic goes to the wrong
               port.
R4   High      Software steps the PTP clock back by 1 s, and the  Every set or offset of the clock resets the gate   ``unit-gate``, ``top-gate_cases`` (a
               gate engines wait 1 s for their next event.        engines: pending events are dropped, hold is       step back by almost 1 s with a gate
                                                                  released, gates open, and the list restarts at a   closed)
                                                                  new base time from software.
F1   High      A verify or respond that falls due while an        A verify or respond starts only once the express   ``unit-merge`` (a respond and a
               express frame is on its way from its reader goes   path has been closed for it for 2 cycles and no    verify falling due during a fetch),
               ahead of it. It adds up to 84 byte times that the  express frame is offered, fetched or in the eMAC   ``top-fit_verify``
               fit check does not include, so the express frame   intake.
               can overrun its close.
F2   High      A preemptable frame fitted whole ahead of a        Hold rises ahead of every close of a preemptable   ``unit-gate`` (hold against its
               SetGateStates close is preempted by express        class, not only ahead of SetAndHoldMAC, so the     model in every cycle, one rise per
               frames, which push its last fragment past the      fit of R1 applies at every close.                  close), ``top-fit_preempt``
               close.
F3   High      With preemption active an express frame can wait   Such an express class needs the hold lead in       ``unit-gate`` (a 100-byte frame in a
               143 + 64 * ``addFragSize`` byte times for a        place of the start allowance.                      3 us window at ``addFragSize`` 0 and
               preemptable mPacket to reach a cut, but the fit                                                       1 and without preemption)
               check allows it only the start allowance, so it
               can overrun its close.
P1   High      A read reset shorter than a read clock cycle       Each reset episode is named by a two-bit phase,    ``cdc_fifo.sby`` (``episodes``:
               comes while the clock-crossing FIFO's write half   picked one step from the read half's echo and      ``a_rd_episode``, ``a_wr_episode``
               waits for its acknowledge. The write half          never equal to the write half's own, and an        and ``a_no_stall`` with resets at
               releases on the old acknowledge still in its       acknowledge counts only when it echoes that        any step, unbounded, and ``cover``,
               synchronizers, and the read half then leaves       phase. The release is a code apart from the run    which reaches a read reset inside
               reset while the write half runs, or waits in       code, and the read half leaves only on a release   the handshake and one shorter than
               ``RD_ACK`` for ever.                               that names its echo. After a reset of its own      a read cycle), ``unit-cdc_fifo``
                                                                  the write half releases only once its ping has     (replay of the 51-step trace, and
                                                                  come back twice. Every flop of the handshake has   read resets shorter than a read
                                                                  a reset.                                           cycle while the read half is in
                                                                                                                     ``RD_ACK``)
P2   Medium    The buffer manager's pick could move its pointer   The pointer moves past each winner as it is        ``bqm_pick.sby`` (``fair5``,
               back behind a waiting client, which then saw 6     loaded into the pick register, so a waiting        ``fair6``, ``prove3``, ``prove4``,
               grants to others at 5 clients and 8 at 6.          client sees at most N - 1 grants to others. The    ``prove8``), the bound checker of
                                                                  release and dequeue picks of the queue manager     N - 1 grants in ``unit-bqm``
                                                                  are still built the earlier way (verification
                                                                  plan, "Known issues").
L1   High      Trunk 12 sends a 1,500-byte class 0 frame as a     A frame open between its fragments finishes with   ``top-preempt_order`` (all three
               preemptable frame and class 7 frames cut it. The   its continuations before any later frame of its    cases), ``make model-test``
               enable is cleared, or class 0 is made express,     class, whatever the enable and ``PORT_PREEMPT``
               while the frame is open between its fragments,     say meanwhile.
               and a class 0 frame queued after it leaves first.
               With class 0 made express during the first
               fragment, the later frame cuts it.
L2   High      Spur 1 is re-enabled 8 us after a byte-limit       A frame forwarded after the re-enable waits in     ``top-tx_reenable`` (byte limit; the
               cut-off while its transmit FIFO still finishes     the port until the flush has ended, as after a     stall and transmit disable cases
               the flush (``PORT_STATUS`` reads 8). A frame       transmit reset, and is then sent.                  pass), ``make model-test``
               forwarded 4 us later is dropped as ``PORT_DOWN``.
L3   Medium    With receive of port 14 disabled, injected frames  An injected frame takes the receive enable at its  ``top-host_controls``
               are still forwarded and counted in ``RX_FRAMES``.  ``HOST_TX_CTRL`` write and is dropped as
                                                                  ``RX_DISABLED``.
L4   Medium    With transmit of port 14 disabled, its queued      Port 14 goes down as a line port does. Its queue   ``top-host_controls``, ``make
               frames stay queued, the frame in the extraction    is flushed, its frame in progress abandoned, and   model-test``
               buffer can still be read, and frames forwarded to  each such frame counted as ``PORT_DOWN``.
               it are queued.
L5   Low       An injected frame whose mask names no port but 14  Such a frame is dropped as ``NO_DEST`` at port     ``top-host_controls``, ``make
               is counted only in ``RX_FRAMES``.                  14.                                                model-test``
L6   Low       A 1,518-byte frame extracted through a gate        The host port counts no overrun.                   ``top-host_controls``
               window of 1 us on port 14 counts ``TX_OVERRUN``.
L7   Medium    A 1,600-byte trunk frame with ``rx_er`` on byte    The frame check keeps a long frame open to the     ``unit-trunk_mac``,
               1,523 or later, or with a receive reset while      end of its burst without storing the bytes past    ``unit-spur_mac``,
               bytes 1,540 to 1,590 arrive, counts                1,522, and takes the reason from the whole burst   ``unit-reassembly``,
               ``OVERSIZE``. So does a reassembled frame with     in the order of the table. Reassembly keeps an     ``top-rx_reason_long``
               ``rx_er`` late in a continuation, and a spur       oversize frame open to its last fragment.
               burst whose jabber cut-off or receive timeout
               comes past byte 1,522.
L8   Medium    ``rx_er`` on a preamble symbol or on the SFD, and  Preamble and delimiter are recognised by value     ``unit-trunk_mac``,
               a receive timeout in the preamble, lose the burst  with ``rx_er`` high, and ``rx_er`` from the first  ``unit-spur_mac``, ``unit-ts``,
               without a count. A jabber cut-off in the preamble  preamble symbol on ends the frame as               ``top-rx_reason_preamble``
               counts ``RX_CUTOFF`` but no ``JABBER`` drop.       ``RX_ERROR``. A guard cut before the SFD ends the
                                                                  burst with its reason and no frame start. The
                                                                  merge sublayer and the receive timestamp follow
                                                                  the same rule.
L9   Low       On the layout configuration every absent port      An absent port reads receive and transmit in       ``top-absent_ports``
               reads ``PORT_STATUS`` 0, as if it were up.         reset (``PORT_STATUS`` 0xC).
L10  Low       On the layout configuration the Qci checker's      The assertion covers the walk and the sweep steps  ``unit-qci`` at the layout meter
               ``a_bg_every_round`` fails on an idle switch,      that name a meter, and a new one requires that a   count, ``top-absent_ports``
               because the meter sweep keeps 64 steps and         step past the last meter issues nothing.
               issues nothing on a step with no meter.
L11  Medium    The SDC cuts every path between a line clock and   Every path between a line clock and ``clk_core``   ``make synth``, ``make pnr`` (the
               ``clk_core``, so nothing bounds the skew of a      has a 2.5 ns maximum delay, and the two pointers   crossing report of each port unit)
               gray pointer's bits, the storage read after the    that the timestamps use have 500 ps (synthesis
               pointer, or the pointer delay that every           README, "Timing exceptions").
               timestamp carries.
L12  Medium    A counterexample to the FIFO order proof, a task   ``make formal`` waives only a time-out or an       ``make formal`` on a copy with a
               listed as a known issue for its time-outs, passes  undecided result of a listed task.                 planted order fault (verification
               ``make formal``.                                                                                      plan, "Formal")
L13  Low       On the layout configuration a broadcast counts     The header pipeline takes the VLAN member mask     ``top-absent_flood``
               ``PORT_DOWN`` at every absent port, because the    with the present ports only.
               VLAN member mask that software writes may name
               them.
===  ========  =================================================  =================================================  ====================================

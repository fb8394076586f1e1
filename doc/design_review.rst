Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only the requirements
and the plan. They worked concrete cases through it (operations that meet on the same state,
full queues, errors and resets in mid-operation) and recomputed its budgets. A second reading of
the plan against the requirements added cases R1 to R4. Each row below is a case that broke the
plan as it then stood, with the fix now in the design and the test or run that shows it.

===  ========  =================================================  =================================================  =============================
No.  Severity  Failing case                                       Fix                                                Covered by
===  ========  =================================================  =================================================  =============================
1    High      A 64-byte frame ends as its header is posted. The  Each writer holds its end event until the header   ``top-short_frame``
               frame-end pipeline reads frame info before the     pipeline reports its head cell done, aborted
               header result is written and forwards the frame    frames included.
               by the result of the cell's previous frame.
2    High      The 1 ms tick reads FRER function F, a frame       Only the frame-end pipeline writes Qci and FRER    ``unit-frer``, ``unit-meter``
               updates F, and the tick writes back its stale      state. Background work runs as its operations,
               copy. A sequence number is forgotten and the       under the per-function interlock.
               other trunk's copy is delivered twice.
3    High      A broadcast flood of 64-byte frames takes all      Admission reserves a descriptor per accepted       ``top-desc_flood``,
               2,048 descriptors while cells remain, so the       queue, keeps a reserve for express classes and     ``unit-bqm``
               enqueue corrupts a list or stalls the frame-end    limits frames per queue. A refused copy is
               pipeline.                                          counted as ``NO_DESC``.
4    High      One editor serves both MACs of a port, so an       One editor per egress reader, ahead of its own     ``unit-reader`` (per-reader
               express frame interleaves with a preemptable       FCS generator.                                     editor), ``unit-merge``,
               frame that is having its tag inserted.
5    High      Under a hold schedule a 1,522-byte preemptable     For a preemptable class on a port with             ``unit-gate``, ``top-gate_cases``
               frame never fits before its gate closes and its    preemption, only a minimum fragment must fit.
               queue blocks for good.
6    High      The blocking budget used a start fragment. A       Budget is 117 us at ``addFragSize`` 0. During      ``unit-merge``, ``top-blocking``,
               123-byte continuation cannot be split, and during  verify no preemptable-class frame of more than     ``top-preempt_corners``
               verify an express frame can wait 1.23 ms.          119 bytes starts on a spur. A failed verify is
                                                                  counted.
7    High      One free cell is left, a writer takes it, and a    One cell always stays on the free list as its      ``unit-bqm``,
               reader splices a freed frame onto the old tail,    tail. Allocation and splice in one cycle are       ``top-cell_drain``
               whose link the writer then overwrites. Cells       ordered with forwarding.
               leak.
8    High      ``rst_core_n`` pulses while a trunk receives.      One init-done signal holds the receive FIFOs'      ``top-reset_core``
               Frames are forwarded by a table that is still      core halves, host injection and ``apb_pready``
               being cleared.                                     until the walk ends.
9    Medium    Frame info needs 87 bits but two macros give 78.   Frame info uses three macros. Receive timestamps   ``unit-bqm``, ``unit-ts``
                                                                  for the host port live in the timestamp unit.
10   High      FRER recovery ran before admission, so a copy      Admission comes first. History records a number    ``unit-frer``, ``top-frer_cases_1``
               dropped at a full queue was recorded and the       only when a queue accepted the frame.
               other path's copy discarded as a duplicate.
11   Medium    Hold is active at a list swap and the new list     At a swap hold is released unless the new list     ``unit-gate``, ``top-gate_cases``
               never releases it.                                 starts with SetAndHoldMAC.
12   Medium    The transmit watchdog cuts off a port whose clock  A cut-off flushes the transmit FIFO through its    ``unit-spur_mac``,
               stopped mid-frame, and the rest of the old frame   reset handshake.                                   ``top-tx_watchdog``
               goes out when the clock returns.
13   Medium    An aborted frame's cells were freed by its writer  Only the frame-end pipeline frees dropped          ``unit-bqm``, ``top-traffic``
               and again by the frame-end pipeline.               frames.
R1   High      A preemptable class closes through SetGateStates   Hold is asserted ahead of every close of a         ``unit-gate``, ``top-gate_cases``
               70 us ahead. A 1,522-byte frame starts because a   preemptable class, early enough for an
               minimum fragment fits, and runs 1.15 ms past the   unsplittable 123-byte fragment, and with
               close.                                             preemption active its frame must start before
                                                                  hold. Every other frame starts only if it ends
                                                                  by the close.
R2   High      A new list with base time 10.250 ms swaps in at    A new list starts exactly at its base time, the    ``unit-gate``, ``top-gate_cases``
               the old list's next boundary (11.000 ms), so its   old list's last gate states holding after its
               phase is wrong for ever.                           last whole cycle. A base time that is not in the
                                                                  future is refused.
R3   High      Noise corrupts a frame's SA, the header pipeline   Learning moved to the frame-end pipeline, after    ``top-bad_sa``,
               learns it, and the frame is then dropped for its   the FCS, length and VLAN checks.                   ``unit-fdb``
               FCS. Another station's traffic goes to the wrong
               port.
R4   High      Software steps the PTP clock back by 1 s, and the  Every set or offset of the clock resets the gate   ``unit-gate``, ``top-gate_cases``
               gate engines wait 1 s for their next event.        engines: pending events are dropped, hold is
                                                                  released, gates open, and the list restarts at a
                                                                  new base time from software.
===  ========  =================================================  =================================================  =============================

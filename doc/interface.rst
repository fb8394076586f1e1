Interface specification
=======================

Inconnu-TSN (``icn_switch``) is a store-and-forward Ethernet switch with twelve 10 Mb/s spur
ports on MII, two 1 Gb/s trunk ports on GMII and a host port reached over APB. This document
says what is seen at its ports and registers, fully enough to build a reference model and tests
from. Where two requests can meet on one address or resource, the outcome is given, or the
order is stated to be free.

The switch has frame preemption on every line port, IEEE 802.1Qbv gates and credit-based
shapers on every port, SFD timestamps, stream identification, per-stream filtering and policing,
and frame replication and elimination.

Parameters
----------

===============  =========  ====================  ====================================
Parameter        Full size  Layout configuration  Meaning
===============  =========  ====================  ====================================
``NUM_SPUR``     12         4                     spur ports present, from port 0
``NUM_TRUNK``    2          1                     trunk ports present, from port 12
``BUF_CELLS``    1,536      512                   128-byte buffer cells
``NUM_DESC``     2,048      512                   queue descriptors
``FDB_ENTRIES``  2,048      256                   FDB entries, 4 ways per bucket
``SID_ENTRIES``  128        16                    stream identification entries
``QCI_FILTERS``  128        32                    stream filters
``QCI_GATES``    16         8                     stream gates
``QCI_METERS``   64         8                     flow meters
``FRER_FUNCS``   128        64                    FRER functions, and stream handles
===============  =========  ====================  ====================================

``BUF_CELLS`` is a multiple of 128 from 256 to 2,048. ``NUM_DESC`` and ``FDB_ENTRIES`` are
powers of two from 256 to 2,048, ``QCI_GATES`` is a power of two from 2 to 16, and the other
sizes are powers of two. Elsewhere this document gives the full size.

In a configuration with a smaller table, an access that names an entry at or above the table's
size, by its address or by an index field written to a register, completes with ``pslverr`` and
changes nothing. The index fields keep their full-size width. A stream handle names a FRER
function, so a handle at or above ``FRER_FUNCS`` is refused in ``STREAM_CTRL`` and
``FILTER_KEY`` alike, and a gate at or above ``QCI_GATES`` is refused in ``GATE_SELECT`` and in
the gate field of ``FILTER_CTRL``. ``FDB_CMD`` refuses an entry index at or above
``FDB_ENTRIES`` whatever its operation. For example, with 16 stream identification entries, a
read of 0xA100 (entry 16) and a write of 40 to ``METER_SELECT`` with 8 meters both answer
``pslverr``. The meter refresh every 640 ns, the 48-cycle bound of a gate change and every other
timing rule are the same at every size. The buffer size shows in ``FREE_CELLS`` and the
descriptor count in ``FREE_DESC`` (Buffer and queues).

Port numbers never change with the configuration: spurs are 0 to 11, trunks 12 and 13, the host
port 14. A port that is not present has no logic, is never a VLAN member in effect, and reads as
down. Its ``PORT_STATUS`` reads receive and transmit in reset (bits 2 and 3), while its
``PORT_CTRL`` keeps the value written and has no effect. Port masks are 15 bits wide, bit ``p``
for port ``p``.

Ports
-----

Vectors of per-port signals put spur ``p`` at bit ``p`` (``mii_rxd[4p+3:4p]``) and trunk ``t``
at bit ``t`` (port ``12 + t``).

==========================  ============  ==============  ======================================
Signal                      Dir           Clock           Meaning
==========================  ============  ==============  ======================================
``clk_core``                in                            400 MHz core clock, also the APB clock
``rst_core_n``              in            async           core reset, active low
``mii_rx_clk[p]``           in                            2.5 MHz receive clock from the PHY
``mii_rxd[4p+:4]``          in            ``mii_rx_clk``  receive nibble
``mii_rx_dv[p]``            in            ``mii_rx_clk``  receive data valid
``mii_rx_er[p]``            in            ``mii_rx_clk``  receive error
``mii_tx_clk[p]``           in                            2.5 MHz transmit clock from the PHY
``mii_txd[4p+:4]``          out           ``mii_tx_clk``  transmit nibble
``mii_tx_en[p]``            out           ``mii_tx_clk``  transmit enable
``mii_tx_er[p]``            out           ``mii_tx_clk``  transmit error
``rst_spur_rx_n[p]``        in            async           spur receive domain reset
``rst_spur_tx_n[p]``        in            async           spur transmit domain reset
``gmii_rx_clk[t]``          in                            125 MHz receive clock
``gmii_rxd[8t+:8]``         in                            ``gmii_rx_clk`` receive byte
``gmii_rx_dv[t]``           in                            ``gmii_rx_clk`` receive data valid
``gmii_rx_er[t]``           in                            ``gmii_rx_clk`` receive error
``gmii_tx_clk[t]``          in                            125 MHz transmit reference
``gmii_gtx_clk[t]``         out                           ``gmii_tx_clk`` forwarded to the PHY
``gmii_txd[8t+:8]``         out                           ``gmii_tx_clk`` transmit byte
``gmii_tx_en[t]``           out                           ``gmii_tx_clk`` transmit enable
``gmii_tx_er[t]``           out                           ``gmii_tx_clk`` transmit error
``rst_trunk_rx_n[t]``       in            async           trunk receive domain reset
``rst_trunk_tx_n[t]``       in            async           trunk transmit domain reset
``apb_psel``                in            ``clk_core``    APB select
``apb_penable``             in            ``clk_core``    APB enable
``apb_pwrite``              in            ``clk_core``    APB write
``apb_paddr[15:0]``         in            ``clk_core``    byte address, bits 1:0 ignored
``apb_pwdata[31:0]``        in            ``clk_core``    write data
``apb_pstrb[3:0]``          in            ``clk_core``    write strobes
``apb_prdata[31:0]``        out           ``clk_core``    read data
``apb_pready``              out           ``clk_core``    transfer done
``apb_pslverr``             out           ``clk_core``    transfer error, with ``apb_pready``
``irq``                     out           ``clk_core``    interrupt, active high level
``ptp_pps``                 out           ``clk_core``    1PPS
``ptp_time_sec[47:0]`` out  ``clk_core``                  PTP seconds
``ptp_time_ns[29:0]``       out           ``clk_core``    PTP nanoseconds
``ptp_time_valid``          out           ``clk_core``    time has been set since reset
==========================  ============  ==============  ======================================

Line timing
-----------

Receive inputs are sampled on the rising edge of their receive clock, so the PHY model changes
them on the falling edge. Transmit outputs change shortly after the rising edge of
``mii_tx_clk`` or ``gmii_tx_clk`` and are stable at the next rising edge, where the PHY samples
them. ``gmii_gtx_clk`` is ``gmii_tx_clk`` passed through.

The MII carries the low nibble of each byte first. Every port is full duplex. Clock frequencies
may differ from nominal by up to 100 ppm.

Frames
------

A frame on the line is a preamble, the SFD (D5), 64 to 1,522 bytes from the destination address
to the FCS, and an idle gap. The receiver accepts any preamble of at least one 55 byte, or of
two 5 nibbles on MII, before the SFD. Bytes before the SFD that are not preamble make the burst
a false carrier, which is ignored and not counted. A burst whose ``rx_dv`` falls before its SFD
is ignored.

The transmitter sends seven 55 bytes, the SFD, the frame, and keeps at least 12 idle byte times
between frames, except after a stall cut-off (see "Port guards"). The FCS is the IEEE 802.3
CRC-32 over the frame.

A received frame is discarded and counted at its ingress port when one of these holds, and the
first row that matches gives the reason:

===============  ===================================================================
Reason           Condition
===============  ===================================================================
``RX_DISABLED``  receive is disabled or cut off for the port
``RX_RESET``     the port's receive domain was reset in mid-frame
``JABBER``       cut off by the jabber guard
``RX_TIMEOUT``   cut off by the receive timeout
``RX_ERROR``     ``rx_er`` high while ``rx_dv`` is high, preamble and SFD included
``OVERSIZE``     more than 1,522 bytes after the SFD
``RUNT``         fewer than 64 bytes after the SFD, or a burst that ends on a nibble
                 boundary that is not a byte boundary
``FCS``          the FCS is wrong
===============  ===================================================================

The reason is decided from the whole burst, also for a frame longer than 1,522 bytes, whose bytes
past the 1,522nd are not stored. An ``rx_er`` among those bytes, for example, makes the frame
``RX_ERROR`` rather than ``OVERSIZE``. ``RX_DISABLED`` is decided when the frame starts, so a
frame that starts while receive is disabled or cut off is counted that way whatever its content. A
frame already being received when software disables receive is dropped as ``RX_DISABLED`` too if
its header is parsed after the write, which happens up to 2 us after its 64th byte. The host
port's receive enable drops injected frames the same way, an injected frame starting with its
``HOST_TX_CTRL`` write. A frame that passes all of these but finds no free cell is dropped as
``NO_BUFFER``, and its forwarding is not looked at.

Forwarding
----------

Each received frame is classified by its first 18 bytes. A frame whose EtherType at byte 12 is
8100 carries a tag: PCP in bits 15:13, DEI in bit 12 and VID in bits 11:0 of bytes 14 and 15. An
untagged frame takes the port's PVID and default PCP. A tag with VID 0 (a priority tag) takes the
PVID and keeps its own PCP. The traffic class is ``PCP_MAP`` of the ingress port at that PCP.

The VLAN table has one entry per VID with a member mask, an untagged mask and a learn enable. A
frame is dropped with ``VLAN_INGRESS`` when its ingress port is not a member of its VID.

The destination mask is decided as follows:

#. A DA from 01-80-C2-00-00-00 to 01-80-C2-00-00-0F is trapped: the mask is the host port only,
   and no VLAN rule applies to it except ingress membership.
#. Otherwise the DA and VID are looked up in the FDB. A hit gives the entry's port mask ANDed
   with the VLAN member mask. A miss, and every broadcast, gives the VLAN member mask.
#. The ingress port is removed from the mask. A frame with an empty mask is dropped with
   ``NO_DEST``.

After the reset walk VID 1 has members 0 to 13 (mask 3FFF in every configuration), all untagged, with learning on, every other VID
has no members, and every port has PVID 1 and default PCP 0. The host port is not a member of
VID 1, so it only receives trapped frames until software adds it.

Learning
~~~~~~~~

A frame that passes every check up to forwarding (good FCS, legal length, stored whole, VLAN
member) and whose SA is unicast teaches the FDB its SA, VID and ingress port, if the VID's learn
enable is set. Trapped frames are learned like any other. Frames injected by the host are not
learned.
Learning happens after the frame has ended, so a damaged frame never changes the FDB. The SA is
learned even when the frame is later refused by admission.

The FDB has ``FDB_ENTRIES / 4`` buckets of 4 ways, 512 at full size. With ``b`` bucket bits,
the bucket of a key is the XOR of the ``b``-bit slices of the value ``{VID[11:0], MAC[47:0]}``,
slice 0 being bits ``b - 1:0`` and the last slice filled up with zeros. At full size that is the
XOR of the seven 9-bit slices of ``{3'b000, VID[11:0], MAC[47:0]}``, and with 256 entries (64
buckets) the XOR of ten 6-bit slices. A learn does the first of these that applies:

#. An entry with the same MAC and VID exists. A static entry is left alone. A dynamic entry
   takes the new port and its age is set to 3.
#. The lowest free way takes a new dynamic entry with age 3.
#. The bucket is full, the learn is dropped, and ``LEARN_FULL`` is counted at the ingress port.

A lookup hit on a dynamic entry does not refresh its age. Only a learn does.

Aging runs one pass over all buckets every ``AGE_TIME`` microseconds, counted from the end of
the reset walk and restarted by every write of ``AGE_TIME``. A pass decrements the age of
each dynamic entry whose age is not 0 and removes each whose age is already 0. A pass visits
every bucket within 5 us of the start of its period. A dynamic entry that is not refreshed is
therefore removed between 3 and 4 periods after its last learn, give or take that pass. An
``AGE_TIME`` of 0 stops aging.

Egress editing
~~~~~~~~~~~~~~

A frame sent on port ``e`` leaves untagged when ``e`` is in its VLAN's untagged mask, and
otherwise tagged with TPID 8100, its PCP, its DEI and its VID. A trapped frame, a frame
injected by the host, and every frame sent to the host port are sent exactly as they were
received or written, so software sees each extracted frame as it arrived on its ingress wire. A frame that leaves in
the form it came is sent with its original FCS. Any other frame gets a new FCS, and a frame that
becomes shorter than 64 bytes by losing its tag is padded with zero bytes to 64. An inserted tag
has DEI 0 and the frame's PCP. An untagged frame of more than 1,518 bytes that gains a tag is
sent 4 bytes longer, up to 1,526 bytes.

Queues and admission
--------------------

Each port has eight queues, one per traffic class, and sends strictly by class, class 7 first.
Frames of one class on one port leave in the order they were enqueued.

An express 64-byte frame from a trunk to an idle, gate-open spur starts on the spur within 2 us
of its last byte on the trunk. This is the express latency target, and ``make test`` measures
it. No bound is stated for other paths.

A port chooses its next frame when its transmitter is about to be able to start it, no earlier
than 2 us before the end of the previous frame's 12-byte gap on the wire. A higher-class frame
that is enqueued before that point goes first.

Each copy of a frame, one per destination port, is admitted to its queue when all of these hold
at the moment the frame-end pipeline takes it:

#. the queue's cells plus the frame's cells are no more than ``CLASS_LIMIT`` of its class;
#. the queue holds fewer frames than ``FRAME_LIMIT``;
#. the free cell count, without the frame's own cells, is at least ``CELL_RESERVE``;
#. a descriptor is free beyond those already reserved, and, for a class outside
   ``DESC_RESERVE_CLASSES``, more than ``DESC_RESERVE`` descriptors are free;
#. the frame is no longer than the queue's ``QUEUE_MAX_SDU``, where that is not 0.

A copy refused by rule 5 is counted as ``TX_MAX_SDU`` at its egress port, so a frame that fits no
gate window never blocks its queue. Otherwise a copy that meets rules 1 to 3 but is refused by
rule 4 is counted as ``NO_DESC``, and any other refused copy as ``ADMISSION``. A frame with no
admitted copy uses no descriptor and its cells are freed at once. A frame whose ingress writer
finds no free cell is dropped as ``NO_BUFFER``. A frame takes ``ceil(length / 128)`` cells, where
the length includes the FCS.

Scheduled traffic
-----------------

Every port has eight transmission gates, one per traffic class, driven by a gate control list
that repeats with a fixed cycle time, and a credit-based shaper per class. A class is offered for
transmission when all of these hold:

#. its queue has a frame at its head;
#. its gate is open;
#. the frame fits before the gate closes (the fit check below);
#. its shaper allows it, or the shaper is disabled;
#. the path the class is sent on can take a frame (see "Frame preemption"), and during verify
   the short-frame rule allows the frame.

Among the classes offered on one path the highest class is sent. After reset, and until software
starts a list, every gate is open and hold is released.

Gate control lists
~~~~~~~~~~~~~~~~~~

A list has 1 to 64 entries. Each entry holds an operation, eight gate states (bit ``c`` set
opens the gate of class ``c``) and an interval in nanoseconds.

================  ====  ==============================================================
Operation         Code  Action when the entry starts
================  ====  ==============================================================
SetGateStates     0     set the gate states
SetAndHoldMAC     1     set the gate states and assert hold
SetAndReleaseMAC  2     set the gate states and release hold
================  ====  ==============================================================

Code 3 is reserved. A list runs in cycles that start at its base time and repeat every cycle
time. In each cycle, entry 0 starts with the cycle, and entry ``i + 1`` starts when entry ``i``'s
interval has passed. An entry whose start would be at or after the end of the cycle never runs in
that cycle, and the entry running when the cycle ends is cut there. When the intervals add up to
less than the cycle time, the last entry lasts until the cycle ends. For example, a list of two
entries (classes 7 open for 200 us, then classes 0 to 6 open for 500 us) with a cycle time of
1 ms keeps classes 0 to 6 open from 200 us to 1 ms of every cycle.

The start of an entry is an event. Cycle time and intervals are from 40 to 999,999,999 ns, and
every entry that runs must last at least 40 ns, including one cut short by the end of its cycle.
Gate states and hold change 3 core cycles after the first cycle in which the PTP time bus shows
a time at or past the event. The engine takes in one event per core cycle, so an event that
falls due in the same cycle as the event before it takes effect one cycle after that event. Only an entry
shorter than a core cycle's step of the PTP time allows this, for example the entry that a base
time cuts a few nanoseconds after it starts. An
event that falls due while an accepted change is being taken in waits for it, up to 8 core
cycles.

The engine finds the events ahead by walking the list, one event every 8 core cycles. The timing
rules of this section and the fit check below hold while the time bus advances by at most 5 ns a
core cycle (``TIME_INCR_NS`` and ``TIME_INCR_FRAC``), because every entry of 40 ns or more then
lasts at least as long as the walk takes. At the nominal 2.5 ns a 40 ns entry lasts 16 cycles.
With a faster time bus, a run of entries that each last less than 8 core cycles can use up the
events found ahead. Events then take effect late, and the fit check takes the last event found as
the close, so frames wait longer than the fit check below requires but never run past a close.

List changes
~~~~~~~~~~~~

Software writes the admin list and the admin base time, cycle time and list length, then writes
``GATE_CMD`` bit 0 (ConfigChange). The write completes once the engine has read the whole admin
list and accepted or refused the change, which takes up to 200 core cycles. The change is
refused when any of these holds:

#. the list length is outside 1 to 64, or the cycle time or the interval of an entry of the list
   is outside 40 to 999,999,999 ns, or an entry has the reserved operation;
#. the base time nanoseconds are 10^9 or more;
#. the base time is not in the future. A base time at least 2 us after the PTP time of the write
   is accepted, one less than 1 us after it is refused, and in between either may happen.

A set or offset of the PTP time while the write is in progress also refuses the change. A refused
change increments ``GATE_CHANGE_ERRORS``, sets interrupt status bit 9 (``GATE_ERROR``), and
changes nothing else. The list that was running keeps running.

An accepted change sets ConfigPending, and its base time becomes the ConfigChangeTime. The new
list starts exactly at its base time. The old list runs every cycle that ends at or before the
base time, then keeps the gate states it had at the end of its last such cycle until the base
time. A cycle that was already running when the change was accepted and that ends after the base
time is cut at the base time. A hold that has risen ahead of an event that an accepted change
cancels falls when the change is accepted. When no list is running, every gate stays open until
the base time.
At the base time the new list becomes operational with its first entry, ConfigPending clears,
the operational registers take the new values, and interrupt status bit 8 (``GATE_CHANGE``) is
set.

The engine keeps two lists, the operational and the admin list, and a swap exchanges them. After
a swap, the admin list therefore holds the list that was operational before, and software writes
every entry of its next list. The admin base time, cycle time, extension and length keep their
values. While ConfigPending is set, writes to the admin list, the admin registers and
``GATE_CMD`` return ``pslverr`` and change nothing.

The cycle time extension is stored and read back for management software. It does not change the
timing, because the old list always holds its final gate states from its last whole cycle until
the base time.

Every set of the PTP time and every offset added to it stops the list: the pending event is
dropped, a pending change is dropped (ConfigPending clears), hold is released and every gate
opens. The operational registers keep their values. The engine then waits for a new
ConfigChange, and the admin list it starts is the one in the admin half, not the list that was
running.

Fit check and hold
~~~~~~~~~~~~~~~~~~

The fit check decides whether a frame can start. It works with byte times of 800 ns on a spur and
8 ns on a trunk, and with a start allowance ``A`` of 5 byte times on a spur and 50 on a trunk,
which covers the time from the choice of a frame to its first preamble byte on the wire. A frame
of ``L`` bytes (DA to FCS, as stored) needs ``8 + L + T + 12 + A`` byte times, where ``T`` leaves
room for the tags that egress editing may insert: 4 bytes for a VLAN tag, plus 6 bytes for an
R-TAG on a port that ``FRER_PORT_RTAG`` sets to insert. ``T`` is the same for every frame of the
port, whether or not egress editing changes it. For example, a 1,000-byte frame on a trunk
that inserts R-TAGs needs 1,080 byte times (8.64 us). The host port has no fit check, hold or
overrun counting.

The close of an open gate is found by looking at the next four events (E1 to E4), which count
the starts of entries, of cycles and of a new list, whether or not they change the gate:

#. The gate never closes when no change is pending and the class is open in every entry of the
   operational list, or when the change's swap is one of E1 to E4, the class is open in every
   event before it and in every entry of the new list. When no list runs and no change is
   pending, no gate ever closes.
#. Otherwise the close is the first of E1 to E4 in which the gate is closed, or E4 when the gate
   is open in all four.

A frame starts only when the time from now to the close is at least its need. This holds the
frame back, without blocking other classes, until a window where it fits. A frame that fits no
window waits in its queue, so software sets ``QUEUE_MAX_SDU`` to drop such frames at admission.
For 64 core cycles after a change is accepted, the engine is still finding the events the change
brings, and a frame that needs more than the events found so far waits.

Hold is asserted by a SetAndHoldMAC entry and released by a SetAndReleaseMAC entry and by a swap,
unless the new list's first entry is SetAndHoldMAC. Hold is also asserted ahead of every event
that closes the gate of a preemptable class (its bit set in ``PORT_PREEMPT``), that is, an event
whose gate states close a gate that is open in the entry before it, and this hold is released one
core cycle after that event takes effect. Both kinds of event get hold early, so that the
preemptable transmission can end before the event. Hold rises ``HL = 143 + 64 * addFragSize + A``
byte times before the event, where 143 byte times are a 123-byte unsplittable fragment with its
preamble, SMD, fragment count and gap. This applies from the moment the event is one of E1 to E4,
so an event that comes closer than ``HL`` after the event before it gets hold late. Hold ahead of
a close depends only on ``PORT_PREEMPT`` and the list, not on the state of the merge sublayer. For
example, a list whose entry 1 is a SetGateStates entry that closes preemptable class 0 asserts
hold ``HL`` before entry 1 starts and releases it one core cycle after entry 1 starts.

A release while another event that asserts hold early is one of E1 to E4 and within ``HL``
leaves hold asserted without a break, so ``MM_HOLD`` counts no new rise. The same holds at a swap
into a list whose first entry is SetAndHoldMAC while hold is asserted, and for two closes of
preemptable classes less than ``HL`` apart. Hold is also released when the list stops.

When preemption is active, a preemptable class needs ``HL + A`` byte times before its close,
whatever the operation of the closing event and whatever the frame's length. Hold then ends the
frame's fragment at the next legal point, before the close, and no fragment starts or resumes
while hold is asserted, so express frames that preempt the frame can delay its end but never
put a fragment on the wire at the close. The frame must start before hold rises, which is why a
short frame needs the same. When a preemptable class is open in all four events, its close is
E4 (or the last event found), no hold rises ahead of it, and its frame needs the whole frame to
fit. Every other class, and
every class on a port where preemption is not active, needs its whole frame to fit.

An express frame on a port where preemption is active can find a preemptable mPacket on the wire
that may not be cut yet, and then waits up to ``143 + 64 * addFragSize`` byte times for the wire
(see "Frame preemption"). An express class on such a port therefore needs ``8 + L + T + 12 + HL``
byte times, with the hold lead in place of the start allowance. For example, a 1,000-byte express
frame on a trunk that inserts R-TAGs needs 1,223 byte times (9.784 us) at ``addFragSize`` 0.

The need has no room for a verify or respond. While one is due and no preemptable frame is part
sent, the express path takes no new frame, and a verify or respond that becomes due after a frame
has been chosen for the express path waits until that frame has started. This covers express classes, and every class on a port where
preemption is not active, for example while it verifies. A verify or respond can go ahead of a
preemptable frame that has been chosen on a port where preemption is active and has not started
yet, as an express frame can. Hold then keeps that frame off the wire at its close.

A preemptable frame that has been chosen but has not started when hold rises, because express
frames, a verify or a respond went first, starts when hold is released. When that hold is the one
ahead of the frame's own close, the frame starts after its gate has closed. It is not on the wire
at the close and does not count ``TX_OVERRUN``. A preempted frame likewise resumes when hold is
released, even after its own gate has closed.

Transmission overrun
~~~~~~~~~~~~~~~~~~~~

A frame still on the wire (preamble to FCS) when the gate of its class closes counts
``TX_OVERRUN`` once at its port. A preemptable frame between two of its fragments is not on the
wire. The fit check and hold prevent this for frames that start while the list in force stays
unchanged. A change accepted while a frame is on the wire, whose swap closes that frame's gate
before the frame ends, is counted. On a port where preemption is active, the hold ahead of such
a swap cuts a preemptable frame at its next legal point as it does ahead of any close, so that
frame is counted only when a fragment of it is still on the wire at the swap. For example, a
1,522-byte frame of a preemptable class on a trunk, with a change accepted 4 us before its swap,
is cut after hold rises 1.544 us before the swap (``addFragSize`` 0) and counts nothing.

Credit-based shapers
~~~~~~~~~~~~~~~~~~~~

Each class of each port has a shaper, enabled by its bit in ``CBS_ENABLE``. A disabled shaper
allows every frame and keeps its credit at 0. An enabled shaper allows a frame while its credit
is 0 or more. Its credit, in bits, changes on every core cycle:

=====================================================  =============================================
Case, first match                                      Credit change
=====================================================  =============================================
a frame of the class is on the wire (preamble to FCS)  minus ``CBS_SEND_SLOPE``, not below
                                                       minus ``CBS_LO_CREDIT``
the class's gate is closed                             none
the queue holds a frame                                plus ``CBS_IDLE_SLOPE``, not above
                                                       ``CBS_HI_CREDIT``
the queue is empty and the credit is above 0           set to 0
the queue is empty and the credit is below 0           plus ``CBS_IDLE_SLOPE``, not above 0
=====================================================  =============================================

A chosen frame leaves its queue when its reader dequeues it, a few core cycles after the choice
and before its first preamble byte. From then until that byte the table sees the queue without
it, so a queue the frame left empty sets a positive credit to 0, and otherwise the credit climbs
by the idle slope. A shaper allows a frame by its credit of three core cycles before the choice.

Slopes are bits per core cycle in units of 2^-20 bit. For a reserved rate ``R`` on a port of rate
``P`` (bit/s), ``CBS_IDLE_SLOPE = R * 2^20 / 400e6`` and ``CBS_SEND_SLOPE = (P - R) * 2^20 /
400e6``, so 100 Mb/s reserved on a trunk is 262,144 and 2,359,296. Disabling a shaper clears its
credit. The credit reads back in ``CBS_CREDIT`` with its low 8 fraction bits dropped. The limits
are checked on whole bits, so the credit can pass ``CBS_HI_CREDIT`` by less than one bit for a
cycle, and can be set to its low limit when it is less than one bit above it.

Registers (0x8000)
~~~~~~~~~~~~~~~~~~

Port ``p`` has a block at 0x8000 + 0x100 * p, for p from 0 to 14. A block of a port that is not
present reads as 0 and ignores writes. Offset 0xF00 and up is unmapped.

======  ========================  ====  =====  ==============================================
Offset  Name                      Type  Reset  Fields
======  ========================  ====  =====  ==============================================
0x00    ``GATE_CMD``              WO    0      bit 0: ConfigChange
0x04    ``GATE_STATUS``           RO    0      bit 0: ConfigPending, bit 1: list running,
                                               bit 2: hold, bits 15:8: gate states,
                                               bits 21:16: operational entry
0x08    ``ADMIN_BASE_SEC_HI``     RW    0      base time seconds bits 47:32
0x0C    ``ADMIN_BASE_SEC_LO``     RW    0      base time seconds bits 31:0
0x10    ``ADMIN_BASE_NS``         RW    0      bits 29:0: base time nanoseconds
0x14    ``ADMIN_CYCLE_TIME``      RW    0      bits 29:0: nanoseconds
0x18    ``ADMIN_CYCLE_EXT``       RW    0      bits 29:0: nanoseconds
0x1C    ``ADMIN_LIST_LEN``        RW    0      bits 6:0: entries
0x20    ``LIST_INDEX``            RW    0      bits 5:0: entry, bit 8: operational list
0x24    ``LIST_GATES``            RW    0      bits 7:0: gate states, bits 17:16: operation
0x28    ``LIST_INTERVAL``         RW    0      bits 29:0: nanoseconds
0x2C    ``LIST_CMD``              WO    0      write 1: read the entry into ``LIST_GATES``
                                               and ``LIST_INTERVAL``, write 2: write them
                                               into the admin entry
0x30    ``GATE_CHANGE_ERRORS``    RO    0      refused changes, wraps at 2^32
0x34    ``CHANGE_TIME_SEC_HI``    RO    0      ConfigChangeTime seconds bits 47:32
0x38    ``CHANGE_TIME_SEC_LO``    RO    0      ConfigChangeTime seconds bits 31:0
0x3C    ``CHANGE_TIME_NS``        RO    0      ConfigChangeTime nanoseconds
0x40    ``OPER_BASE_SEC_HI``      RO    0      operational base time seconds bits 47:32
0x44    ``OPER_BASE_SEC_LO``      RO    0      operational base time seconds bits 31:0
0x48    ``OPER_BASE_NS``          RO    0      operational base time nanoseconds
0x4C    ``OPER_CYCLE_TIME``       RO    0      operational cycle time
0x50    ``OPER_CYCLE_EXT``        RO    0      operational cycle time extension
0x54    ``OPER_LIST_LEN``         RO    0      operational list length
0x58    ``CBS_ENABLE``            RW    0      bit c: shaper of class c enabled
0x60    ``CBS_CREDIT`` c          RO    0      at 0x60 + 4c: credit in units of 2^-12 bit,
                                               signed
0x80    ``CBS_IDLE_SLOPE`` c      RW    0      at 0x80 + 16c: bits 27:0
0x84    ``CBS_SEND_SLOPE`` c      RW    0      at 0x84 + 16c: bits 27:0
0x88    ``CBS_HI_CREDIT`` c       RW    0      at 0x88 + 16c: bits 18:0, bits
0x8C    ``CBS_LO_CREDIT`` c       RW    0      at 0x8C + 16c: bits 18:0, bits below 0
======  ========================  ====  =====  ==============================================

``LIST_CMD`` accesses the entry ``LIST_INDEX`` names, in the admin list, or in the operational
list when bit 8 is set, and completes when the entry has been read or written. Writing an
operational entry returns ``pslverr``, and a ``LIST_CMD`` value other than 1 or 2 does nothing.
List entries are not cleared by reset, so an entry reads back undefined until it has been
written. ConfigChangeTime holds the base time of the last accepted change. The operational
registers read 0 until the first swap.

Frame preemption
----------------

Every spur and trunk has an IEEE 802.3 Clause 99 MAC merge sublayer with an express MAC (eMAC)
and a preemptable MAC (pMAC). The host port has none. Traffic classes are express or
preemptable by the port's ``PORT_PREEMPT`` mask. While preemption is active on a port, its
express classes are sent by the eMAC and its preemptable classes by the pMAC, and an express
frame interrupts a preemptable one at the next legal point. While preemption is not active,
every frame chosen is sent by the eMAC as an ordinary frame.

Preemption is enabled per port by ``PORT_MM_CTRL`` bit 0. It becomes active when verification
succeeds, or at once when ``disableVerify`` (bit 1) is set. A transmit reset, a watchdog cut-off
or a transmit disable makes it inactive, and verification starts again from initial when transmit
comes back up. Clearing the enable ends verification and makes preemption inactive, and setting it
starts verification from initial. Clearing ``disableVerify`` while enabled also starts
verification from initial.

A frame of a class is never chosen on either path while an earlier frame of the same class is
open (chosen and not yet ended) on the other. Clearing the enable, or making a class express,
therefore lets a frame of that class that is open between its fragments finish with its
continuations before any later frame of its class. Those continuations still wait while hold is
asserted, and the later frames of the class wait with them.

Delimiters
~~~~~~~~~~

Each transmission on the line (an mPacket) is a preamble, a start delimiter (SMD), data and a
CRC. The codes are those of Clause 99, in ``icn_smd_codes.vh``:

=========  ======================================  ===========================================
SMD        Used for                                Followed by
=========  ======================================  ===========================================
SMD-E D5   express frame, and every frame while    the frame and its FCS
           preemption is not active
SMD-S      first fragment of a preemptable frame   frame data, then mCRC, or the FCS when the
           (E6, 4C, 7F, B3 for frame count 0..3)   frame is not preempted
SMD-C      continuation fragment (61, 52, 9E, 2A   one fragment count byte (E6, 4C, 7F, B3 for
           for frame count 0..3)                   count 0..3), frame data, mCRC or FCS
SMD-V 07   verify                                  60 zero bytes and an mCRC
SMD-R 19   respond                                 60 zero bytes and an mCRC
=========  ======================================  ===========================================

An mPacket with SMD-E, SMD-S, SMD-V or SMD-R has seven preamble bytes (55). One with SMD-C has
six. On the MII each byte is sent low nibble first, as for any frame, so an SMD is two nibbles.
Every mPacket is followed by at least 12 idle byte times, except after a stall cut-off (see "Port
guards").

The frame count of SMD-S advances by one, modulo 4, for each preemptable frame sent, and SMD-C
repeats the frame count of its frame. The fragment count is 0 in the first continuation of a
frame and advances by one, modulo 4, for each further continuation.

The mCRC of a fragment is computed as the FCS of its data bytes (from the first byte after the
SMD, or after the fragment count byte, to the last data byte), and then its last two bytes on
the wire are inverted. A receiver tells a non-final fragment from a final one by this check. The
last fragment of a frame ends with the frame's own FCS, computed over the whole frame.

Transmit
~~~~~~~~

A preemptable frame is sent as one SMD-S mPacket unless it is preempted. It is preempted when
an express frame is ready to send, or when hold is asserted, at the first byte boundary where
both of these hold:

#. the current fragment has sent at least ``64 * (1 + addFragSize) - 4`` data bytes, and
#. at least 64 bytes of the frame remain, counting its FCS.

Both counts are taken on the frame as it is sent, after egress editing and padding, and
``addFragSize`` is sampled at the start of each fragment. A
preempted frame counts once in ``TX_FRAMES`` and ``TX_OCTETS`` (DA to FCS, without fragment
count bytes or mCRCs), when the gap after its last fragment has been written. The
fragment then ends with its mCRC, the gap follows, the express frames waiting are sent, each
with its gap, and the frame resumes with an SMD-C mPacket. A continuation can be preempted
again by the same rule. The preempt decision is taken on every nibble on a spur and every
byte on a trunk, so an express frame that becomes ready while the fragment's last byte is
being sent still ends the fragment at that byte. An express frame counts as ready once its first
byte has reached the merge sublayer. That is up to 250 ns after its class is first offered
(the rules of "Scheduled traffic" hold, for example as its gate opens), because the pick and
the express reader's start-up come in between. On a trunk a cut can therefore come up to 32
byte times after the class is offered.

Between mPackets, express frames go first. An express frame whose class meets rules 1 to 4 of
"Scheduled traffic" before the gap after the previous mPacket ends, and has no earlier frame of
its class open on the pMAC, is sent ahead of a continuation and ahead of a new preemptable frame.
A second express frame that arrives while the first is on the wire therefore follows it directly,
and never waits for the continuation of a frame of another class as well. The choice is made
within 20 ns after the gap ends. An express frame that comes later waits for the preemptable
mPacket that has started, and cuts it by the rule above.

A frame of fewer than ``64 * (1 + addFragSize) + 60`` bytes is never preempted. A remainder of
up to ``64 * addFragSize + 123`` bytes cannot be split. The longest wait for the wire that an
express frame can meet is therefore a continuation mPacket of that many data bytes:
``143 + 64 * addFragSize`` byte times with its preamble, SMD, fragment count and gap
(114.4 us on a spur and 1.144 us on a trunk at ``addFragSize`` 0), plus the transmit FIFO
crossing of up to 4 line clocks (1.6 us on a spur, 32 ns on a trunk). The blocking bound of 125 us on a spur holds at ``addFragSize`` 0 only. A verify or respond
that is due goes before every frame chosen after it became due, express frames included, so an
express frame that meets one waits up to 84 byte times more (67.2 us on a spur). The bound does
not hold in that case, which arises only while either side verifies. A frame already chosen for
the express path when the verify or respond became due starts first (see "Fit check and hold").
Nor does the bound hold for a frame of a class that has just been made express, which waits for an
open frame of its class to finish.

Hold is asserted by the scheduled-traffic unit. While it is asserted the fragment on the wire
ends at the next legal point, and no preemptable frame or continuation starts. Each rise of
hold on a line port counts ``MM_HOLD``, whether or not its merge sublayer is enabled. This
includes the rises ahead of the close of a preemptable class (see "Fit check and hold").

Verify and respond
~~~~~~~~~~~~~~~~~~

When preemption is enabled and ``disableVerify`` is clear, the port sends a verify mPacket and
waits ``verifyTime`` milliseconds (``PORT_MM_CTRL`` bits 14:8, 1 to 128, 0 taken as 128) for a
respond. Without one it sends another, up to ``verifyLimit`` verifies in all (bits 19:16, 1 to 15,
0 taken as 1). ``PORT_MM_CTRL`` reads back as written. Each wait is counted on a free-running 1 ms
tick from the moment the verify enters the transmit FIFO, at most 4 line clocks before its first
preamble byte, and ends on the tick after ``verifyTime`` whole ticks, so it lasts at least
``verifyTime`` and less than ``verifyTime`` + 1 ms. The wait after the last verify is timed the
same way.

A respond received while waiting ends verification with success. When the last wait ends
without one, verification has failed: the status reads failed, ``MM_VERIFY_FAIL`` is counted,
the ``VERIFY_FAIL`` interrupt status is set, and preemption stays inactive until software clears
and sets the enable again. A transmit reset or cut-off does not restart a failed verification.
For example, at ``verifyTime`` 1 and ``verifyLimit`` 1 the status reads failed 1 to 2 ms after
the verify starts. At ``verifyTime`` 10 and ``verifyLimit`` 3 each further verify starts 10 to
11 ms after the one before (later when a frame is on the wire), and the status reads failed 10
to 11 ms after the third. Verify and respond mPackets are sent between frames, never inside a
preemptable frame, so ``verifyTime`` must exceed the round trip plus one maximum preemptable
frame (1.23 ms on a spur).

While verification is in progress (status initial or verifying), a frame of a preemptable class
starts on a spur only if its length as stored is at most 119 bytes, or 113 bytes on a spur set
to insert R-TAGs, so that even with its tags added on egress it holds the wire no longer than the
longest unsplittable fragment. An express
frame arriving during verify therefore meets the same bound as when preemption is active.
Longer frames wait for verification to end. Trunks have no such limit. After a failed verify the port has no
preemption and the bound does not apply.

A port whose merge sublayer is enabled answers every verify it receives (SMD-V, 60 zero bytes
and a good mCRC) with a respond after the frame in progress and any frame already chosen for
the express path, whatever its own verify state and
its receive enable. A damaged verify is not answered. Up to three responds can be owed at once, and
further verifies received meanwhile are not answered. A respond received outside verification
is ignored. Each verify or respond received is counted nowhere else.

===================  ====  ==================================================================
Verify status        Code  Meaning
===================  ====  ==================================================================
unknown              0     preemption not enabled
initial              1     enabled, waiting for the link (transmit up) to start verifying
verifying            2     a verify has been sent and no respond received yet
succeeded            3     respond received, preemption active
failed               4     ``verifyLimit`` verifies without a respond
disabled             5     ``disableVerify`` set, preemption active
===================  ====  ==================================================================

Receive
~~~~~~~

While the merge sublayer is enabled, the receiver takes SMD-E frames to the eMAC and SMD-S and
SMD-C mPackets to the pMAC, whatever its own verify state. While it is disabled, only SFD (D5)
starts a frame and every other delimiter makes the burst a false carrier, as before.

The pMAC reassembles one frame at a time per port from its start fragment and its
continuations. Express frames received between two fragments are forwarded at once, while the
preemptable frame stays open. The reassembled frame is checked like any other (FCS over the
whole frame, length, receive errors) and forwarded, or dropped and counted at the ingress port.
A fragment is refused, and its open frame aborted, in these cases:

#. A start fragment arrives while a frame is open: the open frame is aborted and counted as
   ``REASSEMBLY``, and the new frame opens.
#. A continuation's frame count is not that of the open frame, or its fragment count is not the
   next one: the open frame is aborted and counted as ``REASSEMBLY``, and the continuation is
   dropped.
#. A continuation arrives with no frame open: it is dropped and counted as ``MM_SMD_ERROR``.
#. An unknown SMD, or an SMD-C whose fragment count byte is not one of the four codes: the
   mPacket is ignored and counted as ``MM_SMD_ERROR``, and an open frame stays open (a
   following continuation then decides).
#. A non-final fragment is told from a final one by its mCRC. A fragment whose last four bytes
   are neither a good mCRC nor part of a good frame FCS ends the frame, which then fails its FCS
   and is counted as ``FCS``. This is not an abort and counts no ``MM_ASS_ERROR``.
#. A jabber cut-off, a receive timeout, ``rx_er`` or a receive reset in a fragment aborts the open
   frame with that reason (``JABBER``, ``RX_TIMEOUT``, ``RX_ERROR``, ``RX_RESET``). ``rx_er`` in
   the preamble, on the SMD or on the fragment count byte counts as ``rx_er`` in the fragment, so a
   start fragment with it opens its frame and aborts it at once, and a verify or respond with it
   is not answered. A burst that ends between nibbles ends the frame as ``RUNT``, which is not an
   abort. A receive reset is in
   the fragment while the fragment's end has not yet crossed the receive FIFO, as given under
   "Resets". For example, on a spur a reset one receive clock cycle after ``rx_dv`` falls at the
   end of a non-final fragment aborts the frame as ``RX_RESET``, and a reset 2 us after the fall
   aborts it as ``REASSEMBLY`` under rule 7.
#. A frame whose final fragment was lost stays open until the next start fragment or a receive
   reset, and is then counted as ``REASSEMBLY``.

An aborted frame is never delivered. Each aborted frame counts ``MM_ASS_ERROR`` once as well as
its drop reason, each frame reassembled from two or more mPackets with a good FCS counts
``MM_ASS_OK``, and each SMD-C mPacket with a valid fragment count byte counts ``MM_FRAG_RX``,
whether it is accepted or refused. Each continuation sent counts ``MM_FRAG_TX``. A receive disabled or cut off port drops a start fragment as
``RX_DISABLED`` and drops the continuations of a frame it did not open without counting them,
in ``MM_FRAG_RX`` or anywhere else.

Stream identification
---------------------

Every frame received on a spur or trunk is matched against a table of 128 stream
identification entries while its header is parsed. Each valid entry holds a MAC address, a VID,
a type and a stream handle from 0 to 127. An entry of type 0 (null stream identification)
matches a frame whose DA and VID equal its own, and an entry of type 1 (source MAC and VLAN
identification) matches on the SA and VID instead. The VID is the frame's VID as classified
under "Forwarding", so an untagged frame is matched with its port's PVID. When several entries
match, the lowest-numbered one gives the frame its stream handle. A frame that matches no entry
belongs to no stream. Trapped frames and frames injected by the host are never identified.

A frame is identified by the table as it stands when its header is parsed, like the VLAN
lookup. An entry is used only while its valid bit is set, so software clears valid before it
changes the key of a valid entry and sets it again afterwards.

R-TAG
~~~~~

A frame carries an IEEE 802.1CB redundancy tag (R-TAG) when the EtherType after its VLAN tag
(byte 16 of a tagged frame, byte 12 of any other) is F1C1. The tag is 6 bytes long: the
EtherType, 2 reserved bytes that are ignored on receive and sent as 0, and the 16-bit sequence
number, most significant byte first. For example, an untagged frame with an R-TAG carries its
sequence number in bytes 16 and 17.

Stream filtering and policing
-----------------------------

Frames are filtered and policed per stream as in IEEE 802.1Qci, by 128 stream filters, 16
stream gates and 64 flow meters. Every frame that has passed the checks of "Frames" and
"Forwarding" goes through them when it ends, before admission. Trapped frames and frames
injected by the host are not filtered.

A frame's filter is the lowest-numbered valid filter whose stream handle and priority both
match. A filter matches the stream handle equal to its own, or any frame when its handle
wildcard is set, including a frame that belongs to no stream. It matches the priority equal to
its own, or any priority when its priority wildcard is set. The priority is the frame's PCP as
classified under "Forwarding". A frame that matches no filter passes unchanged.

The frame then meets four checks in this order, and the first that fails drops it and counts its
reason at the ingress port:

===============  ===================================================================  ===============
Check            Fails when                                                           Reason
===============  ===================================================================  ===============
blocked          the filter's blocked-due-to-oversize state is set                    ``BLOCKED``
maximum SDU      the filter's maximum SDU is not 0 and the frame is longer (DA to     ``MAX_SDU``
                 FCS as received)
gate             the filter's gate is closed or latched closed, or the frame is       ``GATE_CLOSED``
                 longer than the octets left in the gate's current entry
meter            the filter has a meter, and it colors the frame red, or yellow       ``METER_RED``
                 with drop-on-yellow set
===============  ===================================================================  ===============

A frame that passes is admitted like any other. When the gate's current entry, or the gate's
admin setting while no list runs, has an internal priority value (IPV), the frame's traffic
class is ``PORT_PCP_MAP`` of its ingress port at the IPV instead of at its PCP. Its PCP, DEI and
tag stay as they are, and a yellow frame is not marked.

Four states latch a failure until software clears it:

* A frame that fails the maximum SDU check sets the filter's blocked-due-to-oversize state when
  the filter's blocked enable is set. Every later frame of the filter is dropped as ``BLOCKED``.
* A frame that finds its gate closed sets the gate's closed-due-to-invalid-rx state when the gate
  enables it. The gate is then closed for every frame whatever its list says.
* A frame that is longer than the octets left sets the gate's closed-due-to-octets-exceeded state
  when the gate enables it, with the same effect.
* A frame that its meter colors red sets the meter's mark-all-frames-red state when the meter
  enables it. Every later frame of the meter is then red.

Filters, gates and meters are chosen by number, and several filters may share one gate or one
meter. A shared gate also shares its octet allowance. A frame dropped here still teaches the FDB
its SA, like a frame refused by admission.

Stream gates
~~~~~~~~~~~~

Each gate has an admin gate state (open or closed) and an admin IPV in ``GATE_CTRL``, which hold
while no list runs, and a gate control list of 1 to 8 entries. Each entry holds a gate state, an
IPV or none, an interval in nanoseconds, and an octet limit, where 0 means no limit. After reset
every gate is open with no IPV and no list runs.

A list runs in cycles that start at its base time and repeat every cycle time. In each cycle
entry 0 starts with the cycle, and entry ``i + 1`` starts when entry ``i``'s interval has passed.
An entry whose start would be at or after the end of the cycle never runs in that cycle, the
entry running when the cycle ends is cut there, and when the intervals add up to less than the
cycle time the last entry lasts until the cycle ends. Each start of an entry gives the gate that
entry's state and IPV and loads the gate's octet allowance with its limit. A frame that passes
the gate takes its length from the allowance, and one that is longer than what is left fails.
For example, an entry with a limit of 3,000 octets passes two 1,500-byte frames and drops a
third that comes in the same interval.

Cycle time and intervals are from 100 to 999,999,999 ns. A gate takes its new state within 48
core cycles of the PTP time bus first showing a time at or past the start of the entry.

List changes follow the rules of "Scheduled traffic". Software writes the admin list and the
admin base time, cycle time and length, then writes ``GATE_CMD`` bit 0 (ConfigChange). The write
completes when the change has been checked, and the change is refused when any of these holds:

#. the length is outside 1 to 8, or the cycle time, or the interval of an entry of the list, is
   outside 100 to 999,999,999 ns;
#. the base time nanoseconds are 10^9 or more;
#. the base time is not in the future. A base time at least 2 us after the PTP time of the write
   is accepted, one less than 1 us after it is refused, and in between either may happen.

A refused change increments the gate's ``GATE_CHANGE_ERRORS`` and changes nothing else. An
accepted change sets ConfigPending. The new list starts exactly at its base time. The old list
runs every cycle that ends at or before the base time, then keeps the state it had at the end of
its last such cycle until the base time. A cycle that was running when the change was accepted
and that ends after the base time is cut at the base time. When no list runs, the admin state
holds until the base time. At the base time the admin and operational lists swap, ConfigPending
clears, and the operational registers take the admin values. The admin list then holds the old
operational list, so software writes every entry of its next list. While ConfigPending is set,
writes to the admin list, the admin registers and ConfigChange return ``pslverr``.

Every set of the PTP time and every offset added to it stops every gate's list and drops a
pending change. The gates return to their admin states, and the operational registers keep their
values.

Flow meters
~~~~~~~~~~~

Each meter is a two-rate, three-color meter as defined by MEF 10.3 and used by IEEE 802.1Q. It
has a committed bucket of up to ``CBS`` bytes filled at the committed information rate ``CIR``
and an excess bucket of up to ``EBS`` bytes filled at ``EIR``. Both hold bytes with 16 fraction
bits. Every 256 core cycles (640 ns) each meter is refreshed:

#. the committed bucket gains ``CIR / 65,536`` bytes and is capped at ``CBS``;
#. the excess bucket gains ``EIR / 65,536`` bytes, plus what the committed bucket lost to its cap
   when the coupling flag is set, and is capped at ``EBS``.

So ``METER_CIR = round(rate * 640e-9 / 8 * 65,536)`` for a rate in bit/s, and 10 Mb/s is 52,429.
A frame of ``L`` bytes (DA to FCS as received) is colored as follows:

=====================================================  ======  ===============================
Condition, first match                                 Color   Bucket
=====================================================  ======  ===============================
mark-all-frames-red is latched                         red     none
committed bucket holds ``L`` or more, and the meter    green   committed bucket loses ``L``
is color-blind or the frame arrived green
excess bucket holds ``L`` or more                      yellow  excess bucket loses ``L``
otherwise                                              red     none
=====================================================  ======  ===============================

A color-aware meter takes a frame with DEI 1 as arrived yellow, and any other frame as green. A
yellow frame is dropped when drop-on-yellow is set, but still takes its octets from the excess
bucket. Frames dropped by an earlier check never reach the meter.

Writing ``METER_CBS`` fills the committed bucket to the new size, and writing ``METER_EBS`` the
excess bucket. After the reset walk every meter setting and bucket is 0, so a meter that has
not been set up colors every frame red.

Counters
~~~~~~~~

Each filter has six counters, 32 bits wide and wrapping. A counter read and a frame's count of
the same counter are both kept, and the read returns the value from before or after the count.

=======  ===================  ==========================================================
Counter  Name                 Counts
=======  ===================  ==========================================================
0        ``MATCHING``         frames that chose the filter
1        ``PASSING``          frames that passed the gate
2        ``NOT_PASSING``      frames dropped at the gate
3        ``PASSING_SDU``      frames that passed the blocked and maximum SDU checks
4        ``NOT_PASSING_SDU``  frames dropped as ``BLOCKED`` or ``MAX_SDU``
5        ``RED``              frames dropped by the meter
=======  ===================  ==========================================================

Frame replication and elimination
---------------------------------

The switch has 128 FRER functions. Function ``h`` serves the frames of stream handle ``h`` and
is either off, a sequence generation function or a sequence recovery function, by its
``FRER_CTRL`` mode. Replication needs no function of its own: a stream is replicated by
forwarding it to several ports (static FDB entries, for example), and each copy leaves with the
same sequence number.

Both kinds of function act at the end of a frame, after admission. Recovery and generation only
see a frame of which at least one copy was admitted, so a copy refused for congestion on one
path leaves the other path's copy free to pass. A frame with no admitted copy leaves the
function's state and counters untouched.

Sequence generation
~~~~~~~~~~~~~~~~~~~

A generation function numbers each frame of its stream that arrives without an R-TAG. The frame
takes the function's ``GenSeqNum``, which then advances by one modulo 65,536. A frame that
arrives with an R-TAG keeps its own and takes no number. ``GenSeqNum`` is 0 after the reset
walk and after every write of ``FRER_CTRL``, and software can set it through ``FRER_GEN_SEQ``.

The number is sent in an R-TAG on the egress ports whose ``FRER_PORT_RTAG`` setting is insert.
Other ports send the frame without one.

Sequence recovery
~~~~~~~~~~~~~~~~~

A recovery function runs the vector recovery algorithm of IEEE 802.1CB on its stream and
discards the duplicates that the stream's other paths deliver. Its state is a TakeAny flag, the
highest sequence number taken (``RecovSeqNum``), a history of ``frerSeqRcvyHistoryLength``
(``HL``, 1 to 32) bits in which bit ``i`` says that number ``RecovSeqNum - i`` has been taken,
and a reset timer. Sequence numbers are compared modulo 65,536: ``delta`` is
``seq - RecovSeqNum`` taken into the range -32,768 to 32,767. Each frame falls into exactly one
case of this table:

============  =============================================  =======  ==============================
Case          Condition                                      Frame    Counters
============  =============================================  =======  ==============================
tagless       no R-TAG, TakeNoSequence set                   passed   ``TAGLESS``
untagged      no R-TAG, TakeNoSequence clear                 dropped  ``TAGLESS``, drop ``FRER_ROGUE``
first         TakeAny set                                    passed   ``PASSED``
rogue         ``delta >= HL`` or ``delta <= -HL``            dropped  ``ROGUE``, drop ``FRER_ROGUE``
duplicate     ``-HL < delta <= 0`` and bit ``-delta`` set    dropped  ``DISCARDED``, drop ``FRER_DUP``
late          ``-HL < delta < 0`` and bit ``-delta`` clear   passed   ``PASSED``, ``OUT_OF_ORDER``
new           ``0 < delta < HL``                             passed   ``PASSED``, ``OUT_OF_ORDER``
                                                                      when ``delta`` is not 1,
                                                                      ``LOST``
============  =============================================  =======  ==============================

The cases change the state as follows:

* tagless and untagged: nothing changes.
* first: TakeAny clears, ``RecovSeqNum`` takes the frame's number, the history holds bit 0 only,
  and the reset timer is loaded with ``frerSeqRcvyResetMSec``.
* rogue and duplicate: nothing changes, except that an individual recovery function (``FRER_CTRL``
  bit 4) reloads its reset timer, so a talker that repeats one frame keeps being discarded.
* late: bit ``-delta`` is set and the reset timer is reloaded.
* new: the history moves up by ``delta`` places, bit 0 is set, ``RecovSeqNum`` takes the
  frame's number and the reset timer is reloaded. Each position that leaves the history with
  its bit clear counts one ``LOST`` frame, except positions older than the first frame taken
  since the function was last reset.

A dropped frame is counted once at its ingress port under its drop reason, and none of its
copies is sent. Copies refused by admission or dropped as ``PORT_DOWN`` keep those counts.

The reset timer counts 1 ms ticks. At each tick a recovery function that is not in TakeAny and
has a nonzero ``frerSeqRcvyResetMSec`` decrements its timer, and when the timer would reach 0
the function resets: TakeAny is set, the history cleared, ``RecovSeqNum`` set to 65,535 and
``RESETS`` counted. A function therefore resets at the ``frerSeqRcvyResetMSec``-th tick after the
frame that last loaded its timer, between ``frerSeqRcvyResetMSec - 1`` and
``frerSeqRcvyResetMSec`` milliseconds later. A ``frerSeqRcvyResetMSec`` of 0 stops the timer.
Note that once ``HL`` or more consecutive numbers have gone by without an admitted copy, the
following frames are rogue until the timer resets the function.

Latent error detection
~~~~~~~~~~~~~~~~~~~~~~

When ``FRER_CTRL`` enables it and ``frerSeqRcvyLatentErrorPaths`` (``P``) is 2 or more, a
recovery function tests its paths as described in IEEE 802.1CB. While every path delivers, each
passed frame is followed by ``P - 1`` duplicates. The function keeps the difference
``(P - 1) * passed - discarded``, where passed counts the first, late and new cases and
discarded the duplicate case since the last latent error reset, as a 32-bit two's complement
number. Its ticks then run two timers:

* Every ``frerSeqRcvyLatentErrorPeriod`` ticks the function tests the difference. When its
  magnitude is greater than ``frerSeqRcvyLatentErrorDifference``, a latent error is signalled:
  the function's bit in ``FRER_LATENT_STATUS`` is set, and so is the ``FRER_LATENT`` interrupt
  status.
* Every ``frerSeqRcvyLatentResetPeriod`` ticks the difference returns to 0 and
  ``LATENT_RESETS`` is counted.

When both fall on one tick, the test comes first. A period of 0 stops its timer. For example,
with ``P`` 2, a difference of 5 and a test period of 100 ms, a path that goes silent is reported
by the first test after the sixth frame that passes without a duplicate.

A write of ``FRER_CTRL`` restarts the function: TakeAny is set, the history cleared,
``RecovSeqNum`` set to 65,535, ``GenSeqNum`` and the difference set to 0, and both latent timers
loaded with their periods. It counts no reset. Writes of the function's other configuration
registers take effect from its next operation without a restart.

A write of ``FRER_RESET_MSEC`` loads the reset timer with the new value, as a passed frame
would, and a write of ``FRER_LATENT_PERIOD`` loads both latent timers with their new periods.
The timers then count from the write. For example, a function that runs with
``frerSeqRcvyResetMSec`` 0 and gets a write of 20 resets at the 20th tick after the write
unless a frame passes first, and a test period written as 100 tests first at the 100th tick
after the write.

R-TAG editing
~~~~~~~~~~~~~

Each line port has an R-TAG setting in ``FRER_PORT_RTAG``, which applies to frames as they leave.
On a port set to insert, a frame that was numbered by a generation function leaves with an R-TAG
holding its number. On a port set to remove, a frame that arrived with an R-TAG leaves without it.
Every other frame keeps its R-TAG or its lack of one. An inserted R-TAG follows the VLAN tag when
the frame leaves tagged, and the SA otherwise. An edited frame gets a new FCS, a frame that
becomes shorter than 64 bytes is padded to 64, and an inserted R-TAG makes the frame 6 bytes
longer, up to 1,532 bytes. Frames sent to the host port, trapped frames and frames injected by the
host are never edited, as under "Egress editing".

Drop reasons
------------

Every frame that enters and does not leave on every port of its mask is counted under exactly
one reason per missing copy. A copy whose egress port is down or not present when the frame is
enqueued, a copy flushed from its queue, and a copy abandoned in mid-transmission by a transmit
cut-off, reset or disable are all counted as ``PORT_DOWN`` at the egress port. Reasons of the whole frame are counted at the ingress port, reasons
of one copy at the egress port.

================  ====  ==========  ===========================================
Reason            Code  Counted at  Cause
================  ====  ==========  ===========================================
``FCS``           1     ingress     bad FCS
``RUNT``          2     ingress     too short
``OVERSIZE``      3     ingress     too long
``RX_ERROR``      4     ingress     receive error signalled by the PHY
``JABBER``        5     ingress     jabber cut-off
``RX_TIMEOUT``    6     ingress     receive timeout
``REASSEMBLY``    7     ingress     preemptable frame aborted in reassembly
``RX_RESET``      8     ingress     receive domain reset in mid-frame
``VLAN_INGRESS``  9     ingress     ingress port not a member of the VID
``NO_DEST``       10    ingress     empty destination mask
``NO_BUFFER``     11    ingress     no free cell
``ADMISSION``     12    egress      queue or class limit, or cell reserve
``NO_DESC``       13    egress      no free descriptor
``MAX_SDU``       14    ingress     longer than its stream filter's maximum SDU
``BLOCKED``       15    ingress     its stream filter blocked by an oversize frame
``GATE_CLOSED``   16    ingress     stream gate closed, or its octets used up
``METER_RED``     17    ingress     red, or yellow and dropped, at its meter
``FRER_DUP``      18    ingress     duplicate discarded by sequence recovery
``FRER_ROGUE``    19    ingress     rogue, or without an R-TAG where one is needed
``PORT_DOWN``     20    egress      egress port down, or flushed from its queue
``RX_DISABLED``   21    ingress     receive disabled or cut off
``TX_MAX_SDU``    22    egress      longer than the queue's ``QUEUE_MAX_SDU``
================  ====  ==========  ===========================================

Port guards
-----------

The guards protect each spur. Trunks have none.

The jabber guard counts the byte times of each receive burst (``rx_dv`` high), preamble and SFD
included. When the count passes ``JABBER_LIMIT`` (is greater than it), the frame is discarded as
``JABBER``, receive is cut off, ``RX_CUTOFF`` is counted and the ``RX_CUTOFF`` interrupt status is
set. A re-enable written while the guard has not cut the port off is ignored and not counted, and
the same holds for transmit. While cut off the port receives nothing, and each frame that arrives
is counted as ``RX_DISABLED``. A burst that jabbers while the port is already cut off counts
nothing more. Writing 1 to ``PORT_REENABLE`` bit 0 restores receive from the next frame start and
counts ``RX_REENABLE``. A re-enable while ``rx_dv`` is still high waits for it to fall.
``PORT_STATUS`` bit 0 clears at the write.

The receive timeout ends a burst when no nibble arrives for ``RX_TIMEOUT`` core cycles while it
is in progress, which happens when the PHY's receive clock stops. While the clock runs with
``rx_dv`` high, nibbles keep arriving and only the jabber guard applies. The frame is discarded as
``RX_TIMEOUT``. Receive is not cut off.

A jabber cut-off or receive timeout before the SFD discards the burst as ``JABBER`` or
``RX_TIMEOUT``, and the rest of the burst is ignored. Such a burst on a port whose receive was
disabled or cut off in the cycle before is counted as ``RX_DISABLED`` instead, the first row of
the table in "Frames". A cut-off or timeout before an SMD-C is counted at the port and leaves an
open preemptable frame open, and the next continuation decides its fate. A burst whose delimiter
is neither a valid SFD nor, with the merge sublayer enabled, a valid SMD is a false carrier and is
not counted, even with ``rx_er``.

Trunks have no receive timeout: a trunk frame whose clock stops simply resumes or is ended by
its receive reset.

The transmit watchdog cuts transmit off when the transmit FIFO holds data that is not taken for
``TX_STALL`` core cycles, or one transmission runs past ``TX_MAX_BYTES`` bytes. The frame in
progress is abandoned with ``tx_er``, the transmit FIFO is flushed through its reset handshake,
``TX_CUTOFF`` is counted and its interrupt status is set. The port is then down: its queued
frames are flushed and counted as ``PORT_DOWN``, and frames forwarded to it are counted the same
way, until ``PORT_REENABLE`` bit 1 is written, which counts ``TX_REENABLE``. A stopped transmit
clock that comes back never sends the rest of the old frame. A re-enable written while the flush
still holds the transmit FIFO in reset brings the port up at once. Frames forwarded to it then
wait for the flush to end, as after a transmit reset (see "Resets"), and ``PORT_STATUS`` bit 3
stays set until it ends. A flush that has not ended 10,240 core cycles after the re-enable, which
happens while the transmit clock stays stopped, takes the port down again.

A transmit FIFO that runs empty in mid-frame drives ``tx_er`` for the rest of that frame and
counts ``TX_UNDERRUN``. The port stays up.

``TX_MAX_BYTES`` counts preamble and SFD. A byte-limit cut-off sends ``tx_er`` before the flush.
A stall cut-off flushes at once and holds the line half in reset, so ``tx_en`` falls without a
clock edge and no ``tx_er`` is sent. The idle before the next frame then counts only the transmit
clock cycles after the clock returns, at least 9. ``PORT_STATUS`` bit 3 is also set during a
watchdog flush, and bit 2 during the reset walk.

Each frame the MAC takes for transmission is counted once: as ``TX_FRAMES`` when the last byte
of its 12-byte gap has been written, as ``TX_UNDERRUN``, or as ``PORT_DOWN``. A transmit reset,
watchdog flush or transmit disable in the first 3 gap bytes on a spur (6 on a trunk) counts a
frame that left whole either as ``TX_FRAMES`` or as ``PORT_DOWN``, because the core cannot
tell. A jabbering burst that starts while receive is disabled still cuts the port off.

Resets
------

Each clock domain has its own reset, asynchronous in assertion and synchronous in release.

``rst_core_n`` resets all core logic. After it, the tables and counters are set up by a hardware
walk of about 4,200 core cycles. Until the walk ends, no receive FIFO passes data to the core, so
no frame is received, and ``apb_pready`` stays low, so an APB access started in the first cycle
after reset completes when the walk ends. Frames on the wires during the reset and the walk are
lost without being counted, and so is a frame whose preamble starts within 16 receive clock
cycles of the end of the walk (``STATUS`` bit 0 rising). Transmit outputs are idle, and a frame
being transmitted when ``rst_core_n`` falls is cut short: ``tx_en`` falls within a few transmit
clock cycles, without ``tx_er``.

A spur or trunk receive reset takes that port's receive down. A frame being passed to the core
is discarded as ``RX_RESET``. A burst is still being passed until its end has crossed the receive
FIFO. The end is written into the FIFO on the second rising edge of the receive clock after
``rx_dv`` falls and reaches the core a few core cycles later. A reset asserted before that edge
therefore discards the frame as ``RX_RESET``, and a reset asserted four receive clock cycles or
more after ``rx_dv`` falls (1.6 us on a spur, 32 ns on a trunk) finds the burst ended. Between the
two, either can happen. Nothing arriving during the reset is received or counted. The
reset ends 16 receive clock cycles after ``rst_*_rx_n`` rises. A frame whose preamble starts
earlier may be lost without being counted. After that the receiver waits for ``rx_dv`` low,
then takes the next frame.

A spur or trunk transmit reset takes that port's transmit down. ``tx_en`` is low during the
reset. The frame in progress is abandoned, and until the reset ends the port is down. Its queues
are flushed as for a watchdog cut-off, frames forwarded to it are counted as ``PORT_DOWN``, and
``PORT_STATUS`` bit 3 is set.

In the core a transmit reset ends at the third rising edge of ``clk_core`` after
``rst_*_tx_n`` rises, where the first edge is the first one that samples it high. That is 5 to
7.5 ns after the release, or one core cycle later when the release falls within the setup time
of the first edge, so never more than 10 ns. A frame forwarded to the port in the core cycle
that starts at this edge, or in any later one, is kept and sent whole, and ``PORT_STATUS`` bit 3
reads 0 from this edge on. The transmit FIFO then still finishes its own reset handshake, about
eight transmit clock cycles (some 80 ns on a trunk and 3.4 us on a spur), and a frame forwarded
in that time waits in the port until the FIFO is ready.

The handshake needs the transmit clock. When the FIFO has not left its reset 64 nominal transmit
clock cycles after the third edge (10,240 core cycles, 25.6 us, on a spur and 205 core cycles,
512 ns, on a trunk), for example because the PHY is still in reset or its clock is stopped, the
port is down again until the FIFO has left its reset. A frame waiting in the port is then
dropped and counted as ``PORT_DOWN`` at the egress port, and ``PORT_STATUS`` bit 3 is set again.

Each line FIFO half stays in reset until both of its halves are out of reset, so no entry is
written into a FIFO whose other side is in reset. The write half sees a reset of the read half a
few cycles of its own clock late, and entries it pushes in that window are discarded and never
read. A domain reset of any length, even shorter than a cycle of the other half's clock, takes
both halves through a whole reset episode.

Host port
---------

Software sends a frame by writing ``HOST_TX_CTRL`` with the destination mask, class and length
in bytes without FCS (60 to 1,518), then ``ceil(length / 4)`` words to ``HOST_TX_DATA``, byte 0
of the frame in bits 7:0. After the last word the host port appends the FCS and injects the
frame. It goes to exactly the ports of its mask, except port 14 itself, is admitted like any
other frame, and is never edited. A copy for a port that is not present is counted as
``PORT_DOWN``. An injected frame whose mask names no port but 14 is dropped with ``NO_DEST`` at
port 14. Injected frames count as received frames of port 14. A ``HOST_TX_CTRL`` length
outside 60 to 1,518 returns ``pslverr`` and starts nothing. The host port has no transmit
counters, and software counts the frames it extracts. ``HOST_TX_STATUS`` bit 0 is set while a frame is being written or injected. Writing
``HOST_TX_CTRL`` while it is set, or more data words than the length needs, returns
``pslverr``. Busy clears when the frame has been handed to the buffer, before its admission, so
a limit written just after may still apply to it.

Frames queued for port 14 are extracted one at a time into a 2 KiB buffer. ``HOST_RX_STATUS``
shows whether a frame is ready, its length including FCS and its ingress port. Each read of
``HOST_RX_DATA`` returns the next four bytes, byte 0 in bits 7:0. Writing ``HOST_RX_POP``
discards the rest of the frame and starts the next one. A pop while no frame is ready is
ignored, and ``HOST_RX_STATUS`` reads 0 while no frame is ready. The ``HOST_RX`` interrupt
status is set when a frame becomes ready. A frame waits in its queue while the buffer is full.

Port 14 is down while its transmit enable is clear, as a line port is. Its queues are flushed
and frames forwarded to it are counted as ``PORT_DOWN``. The frame in the extraction buffer is
its frame in progress: it is abandoned and counted as ``PORT_DOWN``, and ``HOST_RX_STATUS``,
``HOST_RX_DATA`` and the receive timestamp then read 0 and a pop is ignored. A pop in the cycle
of the disable may take the frame first, and the frame is then not counted. A frame that is being
moved into the buffer when the port goes down is dropped whole and counted once, even when the
port comes back before its end. The ``HOST_RX`` interrupt status that an abandoned frame set stays
set. ``PORT_STATUS`` of port 14 reads 0.

An injected frame takes the receive enable of port 14 at its ``HOST_TX_CTRL`` write. One started
while receive is disabled is taken in whole and then dropped as ``RX_DISABLED``, and it counts no
``RX_FRAMES``. A disable written after the ``HOST_TX_CTRL`` write may still drop the frame as
``RX_DISABLED`` when its header is parsed, and the frame then counts ``RX_FRAMES`` as well, as on a
line port.

PTP clock
---------

The PTP clock holds 48-bit seconds, 30-bit nanoseconds and a 32-bit fraction of a nanosecond.
On every core cycle it adds ``INCR_NS`` nanoseconds and ``INCR_FRAC`` / 2^32 nanoseconds,
2.5 ns after reset. Nanoseconds roll over into seconds at 10^9. The time bus shows the time
every cycle. ``ptp_pps`` is high while the nanoseconds are below ``PPS_WIDTH``. Software can set
the time, or add a signed offset in nanoseconds (magnitude below 10^9), through ``TIME_CMD``. The
``PPS`` interrupt status is set in every cycle in which the seconds advance, by counting or by an
added offset, and never by a set.

Timestamps
----------

Every spur and trunk timestamps the start delimiter of each frame it receives and sends: the SFD
(SMD-E) of an express frame, or the SMD-S of a preemptable frame. A preempted frame therefore
carries the timestamp of its first fragment. Continuation fragments and verify and respond
mPackets are not timestamped. The timestamp point is the last nibble of the delimiter on the
MII and its only byte on the GMII:

* On receive, it is the rising edge of the receive clock that samples that nibble or byte, less
  the port's ``RX_PHY_LATENCY``.
* On transmit, it is the rising edge of the transmit clock at which the PHY samples that nibble
  or byte (the edge after the one that drove it), plus the port's ``TX_PHY_LATENCY``.

The PHY latencies move the timestamp from the MII or GMII to the medium, so they are set from the
PHY's data sheet. The PTP time of an instant is the time the bus shows in the core cycle that
contains it, taken with the clock's nanosecond fraction, plus the time from that cycle's rising
edge to the instant. A timestamp is that time rounded to whole nanoseconds, and it is within
2.5 ns (one core cycle) of the exact value for any phase of the line clocks and any line clock
frequency within 100 ppm of nominal. A check that knows only ``ptp_time_ns`` must allow one
more nanosecond. Timestamps are normalised like the clock, so the nanoseconds stay below 10^9
and the seconds take the carry or borrow.

The clock is sampled within 0.5 us of the timestamp point on a spur and within 50 ns on a trunk,
so a set or offset command that takes effect in that window shifts the timestamp by its step. A
write of a PHY latency applies to timestamp points from 1 us after the write completes.

Received frames
~~~~~~~~~~~~~~~

The receive timestamp is kept with the frame while it is buffered. While a frame is ready for
extraction (``HOST_RX_STATUS`` bit 0), ``HOST_RX_TS_SEC_HI``, ``HOST_RX_TS_SEC_LO`` and
``HOST_RX_TS_NS`` hold its timestamp and ``HOST_RX_TS_NS`` bit 31 is set. While no frame is
ready, all three read as 0. Every frame that reaches the host port came from a spur or trunk, so
it always has a timestamp.

Transmitted frames
~~~~~~~~~~~~~~~~~~

Software asks for the transmit timestamps of an injected frame by setting bit 19 (``TS_REQ``) of
``HOST_TX_CTRL``. The frame takes a tag when it is injected, after its last data word. Tags count
such frames from 0 after reset, modulo 256, and ``HOST_TX_TS_NEXT`` shows the tag that the next
one will take. Each copy of the frame that is sent on a spur or trunk adds one entry to the
transmit timestamp FIFO, holding the timestamp, the port and the tag. The entry is added within
0.1 us after the PHY samples the delimiter. A copy that is dropped before its
delimiter is sent adds nothing, and a copy cut short after its delimiter still adds its entry.
The ``TX_TS`` interrupt status (bit 10) is set whenever an entry is added. Entries leave in the
order they were added, and the order of two entries added in the same cycle is free.

The FIFO holds 16 entries. An entry that finds it full is dropped and counted in the lost field
of ``HOST_TX_TS_STATUS``, which stops at 255. The head entry is read through
``HOST_TX_TS_SEC_HI``, ``HOST_TX_TS_SEC_LO``, ``HOST_TX_TS_NS`` and ``HOST_TX_TS_INFO``, which
read as 0 while the FIFO is empty, and a write of 1 to ``HOST_TX_TS_POP`` bit 0 removes it. A pop
of an empty FIFO is ignored.

The switch follows up to four requesting frames at once, each from its injection until every
copy has been sent or dropped. Software must keep no more than four in the switch. A fifth one
takes the place of the oldest, and the copies of the oldest that its ports have not yet taken
for transmission add no entry.

Registers (0x9000)
~~~~~~~~~~~~~~~~~~

=========  =====================  ====  =====  ===========================================
Offset     Name                   Type  Reset  Fields
=========  =====================  ====  =====  ===========================================
0x000      ``HOST_RX_TS_SEC_HI``  RO    0      bits 15:0: seconds bits 47:32
0x004      ``HOST_RX_TS_SEC_LO``  RO    0      seconds bits 31:0
0x008      ``HOST_RX_TS_NS``      RO    0      bits 29:0: nanoseconds, bit 31: valid
0x010      ``HOST_TX_TS_STATUS``  RO    0      bit 0: entry ready, bits 12:8: entries,
                                               bits 23:16: lost
0x014      ``HOST_TX_TS_SEC_HI``  RO    0      bits 15:0: seconds bits 47:32 of the head
0x018      ``HOST_TX_TS_SEC_LO``  RO    0      seconds bits 31:0 of the head
0x01C      ``HOST_TX_TS_NS``      RO    0      bits 29:0: nanoseconds of the head
0x020      ``HOST_TX_TS_INFO``    RO    0      bits 3:0: port, bits 15:8: tag of the head
0x024      ``HOST_TX_TS_POP``     WO    0      bit 0: remove the head, bit 1: clear lost
0x028      ``HOST_TX_TS_NEXT``    RO    0      bits 7:0: tag of the next requesting frame
0x100      ``RX_PHY_LATENCY`` p   RW    0      at 0x100 + 8p: bits 31:16 nanoseconds,
                                               bits 15:0 fraction in units of 2^-16 ns
0x104      ``TX_PHY_LATENCY`` p   RW    0      at 0x104 + 8p: as ``RX_PHY_LATENCY``
=========  =====================  ====  =====  ===========================================

The latency registers exist for ports 0 to 13, and addresses from 0x170 up are unmapped. Those
of a port that is not present read as 0 and ignore writes. A write to ``HOST_TX_TS_POP`` with
both bits set does both.

Register map
------------

The APB address is a byte address. Bits 15:12 select a region, and bits 11:0 the register in it.
Every register is 32 bits wide. A write with ``pstrb`` other than 1111, an access to an unmapped
address and a write to a read-only register complete with ``pslverr`` and change nothing. A read
of a write-only register returns 0 without error. Bits not named in a table read as 0 and
ignore writes, so ``JABBER_LIMIT``, ``RX_TIMEOUT``, ``TX_STALL`` and ``TX_MAX_BYTES`` are 16
bits wide, and the buffer limits 12 bits. Reset
values are given in hexadecimal. Table accesses add wait states.

=======  ======  ==================================================
Region   Base    Contents
=======  ======  ==================================================
0        0x0000  global registers and interrupts
1        0x1000  per-port control, status and merge sublayer
2        0x2000  counters
3        0x3000  FDB
4        0x4000  VLAN table
5        0x5000  buffer, queues and admission
6        0x6000  host port
7        0x7000  PTP clock
8        0x8000  scheduled traffic: gate lists and shapers
9        0x9000  timestamps and PHY latencies
10       0xA000  stream identification
11       0xB000  stream filters, gates and meters
12       0xC000  frame replication and elimination
=======  ======  ==================================================

Regions 13 to 15 are unmapped.

Global (0x0000)
~~~~~~~~~~~~~~~

======  ===================  ====  ========  ===============================================
Offset  Name                 Type  Reset     Fields
======  ===================  ====  ========  ===============================================
0x000   ``ID``               RO    49434E54  identification
0x004   ``VERSION``          RO    00010000  release
0x008   ``STATUS``           RO    00000001  bit 0: init walk done
0x00C   ``SCRATCH``          RW    00000000  free for software
0x010   ``IRQ_STATUS``       W1C   00000000  interrupt status, bits below
0x014   ``IRQ_ENABLE``       RW    00000000  enable per status bit
0x020   ``JABBER_LIMIT`` RW        000007D0  bytes per receive burst (spurs)
0x024   ``RX_TIMEOUT``       RW    00000640  core cycles without a nibble (spurs)
0x028   ``TX_STALL``         RW    00000640  core cycles the transmit FIFO may stall (spurs)
0x02C   ``TX_MAX_BYTES`` RW        00000640  bytes of one transmission (spurs)
======  ===================  ====  ========  ===============================================

``irq`` is high while any enabled status bit is set. Status bits are set by their event and
cleared by writing 1. The write takes effect in the cycle before ``apb_pready`` rises, and an
event in that same cycle leaves the bit set.

===  =================  ===============================================
Bit  Name               Set when
===  =================  ===============================================
0    ``RX_CUTOFF``      a jabber guard cuts a port off
1    ``TX_CUTOFF``      a transmit watchdog cuts a port off
2    ``FDB_DONE``       a software FDB command finishes
3    ``HOST_RX``        a frame becomes ready for extraction
4    ``HOST_TX``        an injected frame has been handed to the buffer
5    ``PPS``            the PTP clock passes a second boundary
6    ``LEARN_FULL``     a learn finds its bucket full
7    ``VERIFY_FAIL``    a port's preemption verification fails
8    ``GATE_CHANGE``    a new gate list becomes operational on some port
9    ``GATE_ERROR``     a gate list change is refused on some port
10   ``TX_TS``          a transmit timestamp enters the host's FIFO
11   ``FRER_LATENT``    a recovery function detects a latent error
===  =================  ===============================================

``IRQ_STATUS`` and ``IRQ_ENABLE`` are 12 bits wide.

Ports (0x1000)
~~~~~~~~~~~~~~

Port ``p`` has a block at 0x1000 + 0x40 * p, for p from 0 to 14.

======  ===================  ====  ========  ===============================================
Offset  Name                 Type  Reset     Fields
======  ===================  ====  ========  ===============================================
0x00    ``PORT_CTRL``        RW    00000003  bit 0: receive enable, bit 1: transmit enable
0x04    ``PORT_VLAN``        RW    00000001  bits 11:0: PVID, bits 14:12: default PCP
0x08    ``PORT_PCP_MAP``     RW    00FAC688  traffic class of PCP n in bits 3n+2:3n
0x0C    ``PORT_STATUS``      RO    varies    bit 0: receive cut off, bit 1: transmit cut off,
                                             bit 2: receive in reset, bit 3: transmit in reset
0x10    ``PORT_REENABLE``    WO    00000000  write 1 to bit 0 (receive) or bit 1 (transmit)
0x14    ``PORT_MM_CTRL``     RW    00030A00  bit 0: preemption enable, bit 1: disableVerify,
                                             bits 3:2: addFragSize, bits 14:8: verifyTime in
                                             ms, bits 19:16: verifyLimit
0x18    ``PORT_MM_STATUS``   RO    0         bits 2:0: verify status, bit 3: preemption
                                             active, bit 4: hold asserted
0x1C    ``PORT_PREEMPT``     RW    0         bit c: class c is preemptable
======  ===================  ====  ========  ===============================================

The merge registers exist for ports 0 to 13. On port 14 they read as 0 and ignore writes.
A write to ``PORT_MM_CTRL`` takes effect between mPackets. A change of ``PORT_PREEMPT`` applies
to frames chosen after it.

A port with transmit disabled is down, as after a watchdog cut-off, and setting the enable
again brings it up without a ``PORT_REENABLE`` write, which only undoes a cut-off. A port with
receive disabled counts each frame it receives as ``RX_DISABLED``.

Counters (0x2000)
~~~~~~~~~~~~~~~~~

Counter ``c`` of port ``p`` is at 0x2000 + 0x100 * p + 4 * c. Counter numbers 20 to 31 and 55
to 63 are not mapped and answer ``pslverr``. Counters count from 0 after the
reset walk, wrap at 2^32 and are read only. A read of a low octet word latches the high word,
which the next read of the high word of the same pair returns, so the pair reads consistently.

=======  ====================  ==================================================
Counter  Name                  Counts
=======  ====================  ==================================================
0        ``RX_FRAMES``         frames received whole with good FCS, legal length
                               and no ``rx_er``, cut-off or reset, also when they
                               are dropped afterwards
1, 2     ``RX_OCTETS``         their bytes, DA to FCS, low and high word
3        ``TX_FRAMES``         frames transmitted whole
4, 5     ``TX_OCTETS``         their bytes, DA to FCS, low and high word
6        ``TX_UNDERRUN``       frames cut by an empty transmit FIFO
7        ``RX_CUTOFF``         jabber cut-offs
8        ``RX_REENABLE``       receive re-enables
9        ``TX_CUTOFF``         watchdog cut-offs
10       ``TX_REENABLE``       transmit re-enables
11       ``LEARN_FULL``        learns dropped for a full bucket
12       ``MM_ASS_ERROR``      preemptable frames aborted in reassembly
13       ``MM_SMD_ERROR``      mPackets refused for their SMD or with no frame open
14       ``MM_ASS_OK``         frames reassembled from two or more mPackets
15       ``MM_FRAG_RX``        continuation fragments received
16       ``MM_FRAG_TX``        continuation fragments sent
17       ``MM_HOLD``           rises of hold
18       ``MM_VERIFY_FAIL``    failed verifications
19       ``TX_OVERRUN``        frames still on the wire when their gate closed
32 + r   ``DROP`` r            frames or copies dropped with reason code r
=======  ====================  ==================================================

A copy whose egress port is down and which would also break a queue limit is counted as
``PORT_DOWN``, because down ports leave the mask before admission.

A counter read and an increment of the same counter in the same cycle are both kept. The read
returns the value from before or after the increment, and which one is free.

FDB (0x3000)
~~~~~~~~~~~~

======  ===================  ====  ========  =====================================================
Offset  Name                 Type  Reset     Fields
======  ===================  ====  ========  =====================================================
0x00    ``FDB_MAC_LO``       RW    0         MAC bits 31:0
0x04    ``FDB_MAC_HI``       RW    0         bits 15:0: MAC bits 47:32, bits 27:16: VID
0x08    ``FDB_PORTS``        RW    0         bits 14:0: port mask, bit 28: valid, bits 30:29: age,
                                             bit 31: static
0x0C    ``FDB_CMD``          RW    0         bits 3:0: operation, bits 26:16: entry index
                                             (bucket * 4 + way) for READ; a write starts it
0x10    ``FDB_STATUS``       RO    0         bit 0: busy, bit 1: found, bit 2: bucket full
0x14    ``FDB_AGE_TIME`` RW        0000012C  aging period in microseconds, 0 stops aging
======  ===================  ====  ========  =====================================================

=========  ====  =============================================================================
Operation  Code  Action
=========  ====  =============================================================================
LOOKUP     1     find MAC and VID; on a hit, found is set and the entry is loaded into the
                 registers
WRITE      2     install a static entry with ``FDB_PORTS`` mask; an existing entry of the key
                 is replaced; with no free way the lowest dynamic way is replaced; bucket full
                 is set and nothing is written when all four ways are static
DELETE     3     remove the entry of MAC and VID, static or dynamic; found tells if it existed
READ       4     load the entry at the index into the registers, valid or not
FLUSH      5     remove every dynamic entry whose mask shares a port with ``FDB_PORTS``
=========  ====  =============================================================================

WRITE sets found when it replaced an entry of the same key, and bucket full when it failed.
DELETE sets found when the entry existed. LOOKUP and READ set found on a valid entry. FLUSH
clears both. A command that is written while busy is set returns ``pslverr``. When it finishes, busy clears
and ``FDB_DONE`` is set. A command and learns reach the FDB through one engine, so they take
effect in the order the engine accepts them, and which comes first for a learn and a command of
the same cycle is free. A static entry written by software is never changed by learning or
aging.

VLAN (0x4000)
~~~~~~~~~~~~~

======  =================  ====  =====  ============================================
Offset  Name               Type  Reset  Fields
======  =================  ====  =====  ============================================
0x00    ``VLAN_VID``       RW    0      bits 11:0: VID of the next command
0x04    ``VLAN_MEMBERS``   RW    0      bits 14:0: member mask, bit 31: learn enable
0x08    ``VLAN_UNTAGGED``  RW    0      bits 14:0: untagged mask
0x0C    ``VLAN_CMD``       WO    0      write 1: read entry into the registers,
                                        write 2: write the registers into the entry
======  =================  ====  =====  ============================================

The access completes when the table has been read or written. A frame whose header is parsed
before a write uses the old entry, and one parsed after it the new entry.

Buffer and queues (0x5000)
~~~~~~~~~~~~~~~~~~~~~~~~~~

======  =================  ====  ========  ===========================================
Offset  Name               Type  Reset     Fields
======  =================  ====  ========  ===========================================
0x000   ``FREE_CELLS``     RO    varies    free cells, see below
0x004   ``FREE_DESC``      RO    varies    free descriptors, not counting reservations
0x008   ``CELL_RESERVE``   RW    00000010  free cells below which copies are refused
0x00C   ``DESC_RESERVE``   RW    00C00040  bits 11:0: descriptors kept back,
                                           bits 23:16: ``DESC_RESERVE_CLASSES``
0x010   ``FRAME_LIMIT``    RW    00000100  frames per queue
0x020   ``CLASS_LIMIT`` c  RW    00000100  at 0x020 + 4c: cells per queue of class c
0x400   ``QUEUE_DEPTH`` q  RO    0         at 0x400 + 4q, q = 8 * port + class:
                                           bits 11:0 cells, bits 27:16 frames
0x800   ``QUEUE_MAX_SDU``  RW    0         at 0x800 + 4q: bits 10:0 longest frame
        q                                  admitted, DA to FCS as received; 0: no limit
======  =================  ====  ========  ===========================================

``FREE_CELLS`` counts every cell that can still be handed out. The free list keeps one cell as
its tail, which is never counted, and every present ingress writer holds one spare cell, which
counts as in use. Each line port has two writers (express and preemptable) and the host port
one, so an idle switch reads ``BUF_CELLS`` less one less its writers, 1,506 at full size and 500
in the layout configuration. ``FREE_DESC`` reads ``NUM_DESC`` when idle.

When descriptors run short, the copies of one frame take them lowest port first, and each
copy that takes one lowers the count for the next.

Limits take effect from the next frame admitted. They are sampled once per frame, when its
admission request is taken. Lowering a limit below a queue's current depth
removes nothing.

Host port (0x6000)
~~~~~~~~~~~~~~~~~~

======  ==================  ====  =====  ===============================================
Offset  Name                Type  Reset  Fields
======  ==================  ====  =====  ===============================================
0x000   ``HOST_TX_CTRL``    WO    0      bits 14:0: mask, bits 18:16: class,
                                         bits 31:20: length without FCS
0x004   ``HOST_TX_DATA``    WO    0      next four frame bytes
0x008   ``HOST_TX_STATUS``  RO    0      bit 0: busy
0x010   ``HOST_RX_STATUS``  RO    0      bit 0: frame ready, bits 14:4: length with FCS,
                                         bits 19:16: ingress port
0x014   ``HOST_RX_DATA``    RO    0      next four frame bytes; 0 past the end
0x018   ``HOST_RX_POP``     WO    0      any write: drop the current frame
======  ==================  ====  =====  ===============================================

Time (0x7000)
~~~~~~~~~~~~~

======  ===================  ====  ========  =============================================
Offset  Name                 Type  Reset     Fields
======  ===================  ====  ========  =============================================
0x000   ``TIME_SEC_HI``      RO    0         captured seconds bits 47:32
0x004   ``TIME_SEC_LO``      RO    0         captured seconds bits 31:0
0x008   ``TIME_NS``          RO    0         captured nanoseconds
0x00C   ``TIME_INCR_NS``     RW    00000002  nanoseconds added per cycle, bits 7:0
0x010   ``TIME_INCR_FRAC``   RW    80000000  fraction added per cycle
0x014   ``TIME_OFFSET``      RW    0         signed nanoseconds for the add command
0x018   ``TIME_CMD``         WO    0         bit 0: capture, bit 1: set, bit 2: add offset
0x01C   ``TIME_PPS_WIDTH``   RW    05F5E100  1PPS high time in nanoseconds
0x020   ``TIME_SET_SEC_HI``  RW    0         seconds bits 47:32 for the set command
0x024   ``TIME_SET_SEC_LO``  RW    0         seconds bits 31:0 for the set command
0x028   ``TIME_SET_NS``      RW    0         nanoseconds for the set command
======  ===================  ====  ========  =============================================

Capture copies the current time into the read registers in one cycle. Set loads the set
registers and clears the fraction. Add offset adds ``TIME_OFFSET`` to the time, borrowing from
or carrying into the seconds, and the cycle that applies it still adds the normal increment.
``ptp_time_valid`` rises with the first set. ``TIME_SET_NS`` and the magnitude of
``TIME_OFFSET`` must be below 10^9, and the time is undefined after a command that breaks this
rule. A new ``TIME_INCR_NS`` or ``TIME_INCR_FRAC`` takes effect within two cycles of its write.
A command word with several bits does capture, then set, then add.

Stream identification (0xA000)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Entry ``e`` has a block at 0xA000 + 0x10 * e, for e from 0 to 127. Offset 0xC of each block
and offsets 0x800 and above are unmapped.

======  ==================  ====  =====  ===============================================
Offset  Name                Type  Reset  Fields
======  ==================  ====  =====  ===============================================
0x0     ``STREAM_MAC_LO``   RW    0      MAC bits 31:0
0x4     ``STREAM_MAC_HI``   RW    0      bits 15:0: MAC bits 47:32, bits 27:16: VID
0x8     ``STREAM_CTRL``     RW    0      bit 0: valid, bit 1: type (0: DA, 1: SA),
                                         bits 14:8: stream handle
======  ==================  ====  =====  ===============================================

Stream filters, gates and meters (0xB000)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three select registers choose the filter, gate and meter shown in their windows. Addresses not
listed are unmapped.

======  ==================  ====  ========  ==================================================
Offset  Name                Type  Reset     Fields
======  ==================  ====  ========  ==================================================
0x000   ``FILTER_SELECT``   RW    0         bits 6:0: filter shown from 0x100
0x004   ``GATE_SELECT``     RW    0         bits 3:0: gate shown from 0x200
0x008   ``METER_SELECT``    RW    0         bits 5:0: meter shown from 0x400
======  ==================  ====  ========  ==================================================

Filter window:

======  ===================  ====  =====  =================================================
Offset  Name                 Type  Reset  Fields
======  ===================  ====  =====  =================================================
0x100   ``FILTER_KEY``       RW    0      bit 0: valid, bits 14:8: stream handle, bit 15:
                                          handle wildcard, bits 18:16: priority, bit 19:
                                          priority wildcard
0x104   ``FILTER_CTRL``      RW    0      bits 10:0: maximum SDU (0: none), bits 19:16:
                                          gate, bits 29:24: meter, bit 30: meter enable,
                                          bit 31: blocked-due-to-oversize enable
0x108   ``FILTER_STATUS``    W1C   0      bit 0: blocked due to oversize
0x120   ``FILTER_COUNT`` c   RO    0      at 0x120 + 4c, c from 0 to 5: counter c
======  ===================  ====  =====  =================================================

Gate window:

======  ========================  ====  ========  ============================================
Offset  Name                      Type  Reset     Fields
======  ========================  ====  ========  ============================================
0x200   ``GATE_CTRL``             RW    00000001  bit 0: admin state open, bits 6:4: admin
                                                  IPV, bit 7: admin IPV valid, bit 8:
                                                  closed-due-to-invalid-rx enable, bit 9:
                                                  closed-due-to-octets-exceeded enable
0x204   ``GATE_STATUS``           RO    00000004  bit 0: ConfigPending, bit 1: list running,
                                                  bit 2: open, bits 6:4: IPV, bit 7: IPV
                                                  valid, bits 10:8: operational entry, bit 16:
                                                  closed due to invalid rx, bit 17: closed due
                                                  to octets exceeded
0x208   ``GATE_CMD``              WO    0         bit 0: ConfigChange, bit 1: clear closed due
                                                  to invalid rx, bit 2: clear closed due to
                                                  octets exceeded
0x20C   ``GATE_CHANGE_ERRORS``    RO    0         refused changes, wraps at 2^32
0x210   ``ADMIN_BASE_SEC_HI``     RW    0         bits 15:0: base time seconds bits 47:32
0x214   ``ADMIN_BASE_SEC_LO``     RW    0         base time seconds bits 31:0
0x218   ``ADMIN_BASE_NS``         RW    0         bits 29:0: base time nanoseconds
0x21C   ``ADMIN_CYCLE_TIME``      RW    0         bits 29:0: nanoseconds
0x220   ``ADMIN_LIST_LEN``        RW    0         bits 3:0: entries
0x230   ``OPER_BASE_SEC_HI``      RO    0         operational base time seconds bits 47:32
0x234   ``OPER_BASE_SEC_LO``      RO    0         operational base time seconds bits 31:0
0x238   ``OPER_BASE_NS``          RO    0         operational base time nanoseconds
0x23C   ``OPER_CYCLE_TIME``       RO    0         operational cycle time
0x240   ``OPER_LIST_LEN``         RO    0         operational list length
0x280   ``ADMIN_ENTRY_CTRL`` e    RW    0         at 0x280 + 16e: bit 0: open, bits 6:4: IPV,
                                                  bit 7: IPV valid
0x284   ``ADMIN_ENTRY_INTERVAL``  RW    0         at 0x284 + 16e: bits 29:0: nanoseconds
        e
0x288   ``ADMIN_ENTRY_OCTETS`` e  RW    0         at 0x288 + 16e: bits 27:0: octet limit,
                                                  0: none
0x300   ``OPER_ENTRY_CTRL`` e     RO    0         at 0x300 + 16e, as the admin entry
0x304   ``OPER_ENTRY_INTERVAL``   RO    0         at 0x304 + 16e
        e
0x308   ``OPER_ENTRY_OCTETS`` e   RO    0         at 0x308 + 16e
======  ========================  ====  ========  ============================================

Entries run from 0 to 7. ``GATE_STATUS`` shows the state in force, which is the admin setting
while no list runs, and its entry field is 0 then. The operational registers read 0 until the
first swap. An entry access completes when the list has been read or written, which takes a few
cycles.

Meter window:

======  ==================  ====  =====  ====================================================
Offset  Name                Type  Reset  Fields
======  ==================  ====  =====  ====================================================
0x400   ``METER_CIR``       RW    0      bits 23:0: committed rate in 2^-16 bytes per 640 ns
0x404   ``METER_CBS``       RW    0      bits 19:0: committed burst size in bytes
0x408   ``METER_EIR``       RW    0      bits 23:0: excess rate in 2^-16 bytes per 640 ns
0x40C   ``METER_EBS``       RW    0      bits 19:0: excess burst size in bytes
0x410   ``METER_CTRL``      RW    0      bit 0: coupling flag, bit 1: color-aware, bit 2:
                                         drop-on-yellow, bit 3: mark-all-frames-red enable
0x414   ``METER_STATUS``    W1C   0      bit 0: mark all frames red
0x418   ``METER_C_TOKENS``  RO    0      bits 19:0: whole bytes in the committed bucket
0x41C   ``METER_E_TOKENS``  RO    0      bits 19:0: whole bytes in the excess bucket
======  ==================  ====  =====  ====================================================

Filter keys, filter controls and gate controls take effect for frames filtered after the access
completes. Accesses to the meter window, ``FILTER_STATUS`` and the clear bits of ``GATE_CMD`` are
operations of the frame-end step, so each waits a few cycles for its turn, and a frame handled
before such an access sees the old setting and one handled after it the new one.

Frame replication and elimination (0xC000)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The registers from 0x100 show the function chosen by ``FRER_SELECT``. Their accesses are
operations of the frame-end pipeline, so each waits a few cycles for its turn, and a frame
handled before the access sees the old setting and one handled after it the new one.

======  ========================  ====  ========  ==============================================
Offset  Name                      Type  Reset     Fields
======  ========================  ====  ========  ==============================================
0x000   ``FRER_SELECT``           RW    0         bits 6:0: function shown from 0x100
0x004   ``FRER_PORT_RTAG``        RW    0         bits 2p+1:2p: R-TAG setting of line port p
                                                  (0: keep, 1: insert, 2: remove, 3: keep)
0x010   ``FRER_LATENT_STATUS`` n  W1C   0         at 0x010 + 4n: bit i: latent error in
                                                  function 32n + i
0x100   ``FRER_CTRL``             RW    00000100  bits 1:0: mode (0: off, 1: generation,
                                                  2: recovery, 3: off), bit 4: individual
                                                  recovery, bit 5: TakeNoSequence, bit 6: latent
                                                  error detection, bits 13:8:
                                                  ``frerSeqRcvyHistoryLength``, bits 18:16:
                                                  ``frerSeqRcvyLatentErrorPaths``
0x104   ``FRER_RESET_MSEC``       RW    0         bits 15:0: ``frerSeqRcvyResetMSec``
0x108   ``FRER_LATENT_DIFF``      RW    0         bits 15:0:
                                                  ``frerSeqRcvyLatentErrorDifference``
0x10C   ``FRER_LATENT_PERIOD``    RW    0         bits 15:0: ``frerSeqRcvyLatentErrorPeriod``,
                                                  bits 31:16: ``frerSeqRcvyLatentResetPeriod``,
                                                  both in ms
0x110   ``FRER_STATE``            RO    0001FFFF  bits 15:0: ``RecovSeqNum``, bit 16: TakeAny
0x114   ``FRER_HISTORY``          RO    0         bit i: number ``RecovSeqNum - i`` taken
0x118   ``FRER_GEN_SEQ``          RW    0         bits 15:0: ``GenSeqNum``, the next number
                                                  generated
0x11C   ``FRER_CMD``              WO    0         bit 0: reset recovery, bit 1: clear the
                                                  function's counters
0x120   ``FRER_COUNT`` c          RO    0         at 0x120 + 4c: counter c of the function
======  ========================  ====  ========  ==============================================

Mode 3 and R-TAG setting 3 act as off and keep, and read back as written. A history length
written as 0 is taken as 1, and one above 32 as 32, and the register reads back the length in
use. The ``FRER_PORT_RTAG`` bits of port 14 read as 0 and ignore writes.

The reset recovery command does what the reset timer does, without counting ``RESETS``. The
clear command sets the function's eight counters to 0, after the counts of every frame handled
before it. Counters are 32 bits wide and wrap. A counter read and an increment of the same
counter in the same cycle are both kept, and the read returns the value from before or after the
increment.

=======  ====================  ==========================================================
Counter  Name                  Counts
=======  ====================  ==========================================================
0        ``PASSED``            frames passed by the first, late and new cases
1        ``DISCARDED``         duplicates discarded
2        ``OUT_OF_ORDER``      late frames, and new frames with a ``delta`` above 1
3        ``ROGUE``             rogue frames discarded
4        ``LOST``              history positions that left the window never taken
5        ``TAGLESS``           frames without an R-TAG, passed or dropped
6        ``RESETS``            resets by the reset timer
7        ``LATENT_RESETS``     latent error resets
=======  ====================  ==========================================================

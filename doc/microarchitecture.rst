Microarchitecture
=================

Inconnu-TSN is a store-and-forward switch with one shared packet buffer. Every port's line
side ends in a gray-coded FIFO per direction, and everything behind those FIFOs runs on the
400 MHz core clock. A received frame is packed into 128-byte cells by its port's ingress
writer, its first 64 bytes are read back by the header pipeline, and when the frame has ended
the frame-end pipeline decides where it goes and links it into the egress queues. Each port's
scheduler picks a class, its egress reader follows the cell chain and edits the frame, and the
MAC sends it.

This document describes the units and the interfaces between them. What is seen at the block's
own ports and registers is in the interface specification. The port lists of the units are the
module headers in ``rtl/``, and the widths named below come from the include files in
``rtl/include``.

Units
-----

=====================  =================================  ============================================
Unit                   Modules                            Job
=====================  =================================  ============================================
Common cells           ``icn_sync``, ``icn_reset_sync``,  synchronizers, gray FIFO, RAM wrappers and
                       ``icn_cdc_fifo``, ``icn_ram_sp``,  their macro models, CRC-32, arbiters, FIFO
                       ``icn_ram_1r1w``, ``icn_crc32``,
                       ``icn_arb_rr``, ``icn_sync_fifo``
Spur port              ``icn_spur_port`` (12)             MII line FIFOs, nibble codec, FCS, guards
Trunk port             ``icn_trunk_port`` (2)             GMII line FIFOs, byte codec, FCS
MAC merge sublayer     ``icn_mac_merge`` (14)             SMDs, fragments, mCRC, verify, respond, hold
Reassembly             ``icn_reassembly``                 per-port pMAC contexts, frame check
Timestamps             ``icn_ts``, ``icn_ts_port`` (14)   SFD capture, PHY latency compensation
Buffer, queue manager  ``icn_bqm``                        buffer banks, cell allocator, frame info,
                                                          descriptors, queues, admission, flush
Ingress writer         ``icn_bqm_writer`` (29)            byte stream to cells, header post, end event
Egress reader          ``icn_bqm_reader`` (29)            dequeue, cell chain, editor, release
Scheduler              ``icn_sched`` (15)                 Qbv gates, fit check, shapers, priority
Header pipeline        ``icn_hdr``                        parse, VLAN and FDB lookup, header result
Forwarding             ``icn_fwd``                        VLAN table, FDB engine, learning, aging
Frame end              ``icn_fe``                         drop, learn, admission, enqueue, counting
Registers              ``icn_regs``                       APB slave, global and port registers, irq
Counters               ``icn_mib``                        counter RAM and its increment engine
Host port              ``icn_host``                       frame injection and extraction over APB
Time                   ``icn_time``                       PTP clock, 1PPS and time bus
Stream identification  ``icn_stream_id``                  stream handle of each parsed frame
FRER                   ``icn_frer``                       sequence generation and recovery, counters
Qci                    ``icn_qci``                        stream filters, stream gates, flow meters
=====================  =================================  ============================================

Table sizes
-----------

The tables sized by a parameter of ``icn_switch`` are listed in the interface specification
(Parameters). Each parameter is passed down by name to the units that hold the table, and the
widths of RAM addresses and of the lowest-hit trees follow from it. Entry numbers between units
keep their full-size width, and the register blocks refuse any number at or above the size, so
the upper bits are always 0.

The layout build sets its sizes in ``syn/layout_params``, which lint, elaboration and the layout
flow all read. We picked them by where each table's RAM lands, because an array of up to 4,096
bits becomes flops and a larger one becomes macros. Cells are what limits the layout, so a size
that pushes a table under that limit and into flops is no gain even when it saves a macro.

======================  =========  ======  ==================================================
Table                   Full size  Layout  Storage at the layout size
======================  =========  ======  ==================================================
Buffer cells            1,536      512     4 banks of 2 macros, per-cell tables in 1 macro
                                           each, reference counts in flops (2,048 bits)
Descriptors             2,048      512     3 RAMs of 1 macro each, as at full size
FDB entries             2,048      256     3 macros, as at full size
Stream identification   128        16      flops, 16 entries of 69 bits
Stream filters          128        32      32 keys in flops, counters in 3 register files
Stream gates            16         8       lists in 1 register file, gate state in flops
Flow meters             64         8       settings and buckets in flops (1,320 bits)
FRER functions          128        64      3 tables in 9 register files, as at full size
======================  =========  ======  ==================================================

The buffer has one bank of two macros per 128 cells, so 512 cells need 8 macros instead of 24,
and the buffer still holds about 40 frames of 1,522 bytes for six ports. We stop at 512 cells
and 512 descriptors because below that the cell links, the frame records and two of the
descriptor RAMs drop under the flop limit. At 256 of each the estimate of the synthesis README
grows by about 12,000 flop bits to save 8 more macros. At 512 cells the reference counts (16 to
a row) already fit in 32 rows, which puts 2,048 bits into flops and frees one register file.

The FDB's 80-bit entries take three macro columns at any depth up to 2,048, so its size costs
no area from 64 entries up. We use 256, the smallest size the FDB takes, mainly so that the
layout build runs with a bucket number narrower than the full size (6 bits instead of 9). It
also cuts the reset walk to 256 cycles and a flush or aging pass to 64 buckets.

Each stream gate keeps two lists of 8 entries of 63 bits, 1,008 bits a gate. At 8 gates the
lists fill one register file. At 4 they would fall under the flop limit, adding 4,032 flop bits
while the four gates' own state saves about 2,000, so 8 is the smallest sensible count.

FRER functions stay at 64 because each of their three tables drops under the flop limit below
64 entries, so 16 functions would cost about 7,700 flop bits and save no macro. The meter sweep
keeps its 64 steps at every size, since the meter rates are given per 640 ns, and a step with
no meter issues nothing.

Conventions
-----------

All core units use ``clk_core`` and the synchronized core reset, active low and asynchronous.
Control state is reset. RAM contents are not, and every table that must start cleared is
cleared by its owner's init walk, which ends by raising the owner's ``init_done``.

Valid/ready streams transfer a beat on every cycle where both are high. Valid never depends on
ready, the payload holds still while valid is high and ready is low, and a raised valid is not
withdrawn before its beat is taken. Ready may depend on valid in the same cycle.

Request ports (``*_req`` and ``*_gnt``) follow the same rule, with the grant acting as ready.
A grant may depend combinationally on the request. Responses come back on a one-cycle
``*_rvalid`` strobe per client, in the order the requests were granted, with the data on a bus
that is shared by all clients of that resource. A client keeps at most one request of a kind
outstanding unless stated otherwise. Buffer reads are the exception: their data arrives exactly
``ICN_BUF_RD_LAT`` (4) cycles after the grant, and a client may have several reads in flight.

Flattened port arrays put port ``p`` at bits ``[W*p +: W]``. Port numbers are fixed: spurs are
0 to 11, trunks 12 and 13, the host port 14. A configuration with fewer ports leaves the
missing numbers without logic and reports them as down, with both directions in reset in
``PORT_STATUS``.

Receive stream
--------------

A port's MAC hands each received frame to its ingress writer as a byte stream without
backpressure, because the line cannot be stalled.

=============  =====  ====================================================================
Signal         Width  Meaning
=============  =====  ====================================================================
``rx_valid``   1      a byte is present
``rx_data``    8      the byte, destination address first, FCS last
``rx_first``   1      with ``rx_valid``: first byte of a frame
``rx_end``     1      one-cycle end strobe, at least one cycle after the last byte
``rx_status``  5      with ``rx_end``: ``ICN_RSN_OK`` or the reason the frame is discarded
=============  =====  ====================================================================

Bytes may come on consecutive cycles. Every frame has at least one byte before its end strobe,
so a frame that the MAC discards before its first byte (a disabled or cut-off port) never
reaches the writer and is counted by the MAC itself. An OK frame has a good FCS and a length
from 64 to 1,522 bytes. Preamble and SFD are not passed.

In a spur or trunk port the codec (``icn_spur_mac_rx`` or ``icn_trunk_mac_rx``) finds the
delimiter in the receive FIFO's entries, and the frame check (``icn_mac_fcs_check``) turns the
bytes after an SFD into this stream. The frame check decides the status when the burst ends, in
the order of the interface specification, so everything in the burst counts:

* Bytes past the 1,522nd are not passed, but the frame stays open until its burst ends. An
  ``rx_er``, a receive reset, a jabber cut-off or a receive timeout after byte 1,522 therefore
  still wins over ``OVERSIZE``. A trunk has no guard, so a frame whose ``rx_dv`` never falls
  holds its cells until the port's receive reset.
* The codecs match preamble and delimiter by their values, also where ``rx_er`` is high. An
  ``rx_er`` anywhere from the first preamble symbol to the delimiter comes out on the codec's
  ``rx_err`` with ``rx_sof``, and the frame check, or the merge sublayer for SMD-S and SMD-C,
  treats it like an ``rx_er`` on the first data byte. Such a frame passes its bytes and ends with
  ``RX_ERROR``. A delimiter whose value is damaged still makes a false carrier, and the receive
  timestamp capture finds the same delimiters as the codec.
* A jabber cut-off or receive timeout before the delimiter makes the spur codec send an
  ``rx_end`` with that reason but without ``rx_sof``, and skip the rest of the burst. The frame
  check counts this bare end on its drop event, the path it already uses for a frame ended
  before its first byte, so nothing reaches the writer. The guard blocks receive in the same
  cycle as its cut reaches the frame check, so the check judges a bare end by the receive
  permission of the cycle before. A cut while receive is disabled or already cut off therefore
  counts as ``RX_DISABLED``, and the cut that blocks the port counts as ``JABBER``.

For example, a 1,600-byte frame on a trunk with ``rx_er`` on its byte 1,530 passes 1,522 bytes
and ends with ``RX_ERROR`` when ``rx_dv`` falls, and a spur burst of 60 preamble bytes at a
``JABBER_LIMIT`` of 40 counts ``RX_CUTOFF`` and a ``JABBER`` drop and passes nothing.

The host port drives the same stream, and its writer also takes a destination mask and class
(``rx_dir_mask``, ``rx_dir_class``), sampled with ``rx_first``.

Transmit stream
---------------

An egress reader hands each frame to its MAC as a valid/ready byte stream with ``tx_first`` and
``tx_last``. ``tx_fcs_gen`` is held for the whole frame. When it is low the frame ends with its
original FCS. When it is high the frame has no FCS, and the MAC pads it with zero bytes to 60
bytes and appends a new FCS. The MAC adds preamble and SFD and keeps the 12-byte IPG.

Once the first byte is taken, the reader must deliver each byte before the MAC needs it. If the
line FIFO runs dry in mid-frame the MAC drives ``tx_er``, counts ``TX_UNDERRUN`` and discards
the rest of the frame up to ``tx_last``. While the transmit side is cut off, disabled or in
reset, the MAC takes and discards every byte, so a reader can always finish its frame. The host
port does the same while its transmit is disabled.

Buffer and cells
----------------

The buffer is ``BUF_CELLS`` cells of 128 bytes (1,536 at full size), each cell 16 words of 64
bits. A buffer address is
``{cell[10:0], word[3:0]}``. Byte ``n`` of a frame sits in byte lane ``n mod 8`` of its word,
lane 0 in bits ``[7:0]``. A frame fills its cells in order, and the cells are chained through
the cell-link RAM.

Cell ``c`` lives in bank ``c / 128``, so a buffer address's bits 14:11 select the bank, and
there are ``BUF_CELLS / 128`` banks.
``icn_bqm`` serves one buffer access per cycle to three groups: the header pipeline, the fast
group and the slow group. The fast group holds the writers and readers of the trunks, both
express and preemptable, and of the host port (ten clients). The slow group holds those of the
spurs (48 clients). The groups take turns in the order header, fast, slow, fast, a group with
nothing to ask is skipped, and each group is served in round robin inside. When every client
asks at once the fast group is served every other cycle, so its clients are granted within
2 × 10 = 20 cycles, and a spur client within 4 × 48 = 192 cycles, well inside a spur's byte time
of 320 cycles. The header pipeline gets at least one cycle in four. A client other than the
header pipeline is granted at most every other cycle.

Inside a group the winner is chosen by ``icn_bqm_rr`` a cycle ahead, from the requests other
than the current pick. Its pointer moves past a winner when the winner is loaded into the
group's pick register, as in ``icn_bqm_pick`` below, so the picks of a group visit its
requesters in one strict cycle. A client that keeps its request sees at most 9 grants to other
trunk and host clients, or 47 to other spur clients, before its own.

The granted access is registered once in the arbiter and then once more in every bank, and a
bank's copy loads only when that bank is addressed. Each macro's enable, write enable, address
and data therefore come from a flop of its own bank instead of one flop spread over all 24
macros. The second register costs one cycle of read latency. Reads and writes pass through the
same stages in grant order, so a read granted after a write sees its data.

A trunk reader needs a word every 25.6 cycles, and its two words of prefetch cover a grant of
about 32 cycles even where a removed tag shortens the cushion, so the 20-cycle bound leaves
room. The bound is a worst case. An express and a preemptable client of one port never both
run at line rate, because they share the line.

The allocator hands out free cells on ``alloc_req``/``alloc_gnt`` with the cell on
``alloc_cell``. One cell always stays on the free list as its tail and is never handed out, so a
splice never writes the link of an allocated cell. When only that cell is left the allocator
grants nothing. A writer links its cells on ``link_wr_*``, writing ``next`` into the link of
``cell``. A reader follows the chain on ``link_rd_*``.

The allocation, link and frame-info requests are served by ``icn_bqm_pick``, a registered
round-robin pick. The winner is chosen a cycle ahead from the requests other than the current
pick and is granted in the next open cycle (enable high and hold low) if it still requests. A
pick that is not granted because the cycle is not open is kept. The round-robin pointer moves
past each winner as it is loaded into the pick register, not when it is granted, so the picks
visit the requesters in one strict cycle. For example, with five clients and client 0 waiting
behind clients 1 to 4, the next picks are 1, 2, 3 and 4 and then 0, however the grants fall. A
client that keeps its request therefore sees at most N - 1 grants to other clients before its
own, and it is granted within N + 1 open cycles as long as no client withdraws a request that was
not granted. The new pointer is the set of "below" terms of the winner, which the pick forms
anyway, so the pointer costs one select after the pick at any N.

Ingress writer
--------------

Every line port has two writers: the express writer on client ``p``, fed by the port's receive
stream, and the preemptable writer on client ``15 + p``, fed by the port's reassembly context
(``prx_*``). They are the same module and write the same buffer. An express frame that arrives
between two fragments of a preemptable frame goes through the express writer and on to its
egress ports, while the preemptable writer keeps its frame open. The host port has only its
express writer.

The writer holds one prefetched free cell at all times, so a frame's first byte and every cell
boundary never wait for the allocator. Each present writer therefore keeps one cell out of the
free count, 29 at full size. It packs bytes into words and writes each full word, and
the last partial word, through its buffer port, keeping two words of staging so that a trunk's
byte rate never overruns it. When the first 64 bytes are written, or a good frame ends sooner,
it posts the head cell to the header pipeline on ``post_*``. A frame that ends short with a bad
status is never posted, because nothing will forward it, so its event needs no header and a run
of runts cannot fill the event slots.

When the frame ends, the writer builds its end event: head and tail cell, byte count including
FCS, cell count and status. It also keeps the source address, bytes 6 to 11, for learning. It
holds the event until ``done_valid`` names its head cell, so the frame-end pipeline never reads
a stale header result. A frame without cells (the allocator had none at its first byte) has
``ev_cells`` 0 and is released at once. If the allocator runs dry in mid-frame, the writer keeps
counting bytes, stops writing, and ends the frame with ``ICN_RSN_NO_BUFFER``. The writer never
frees cells itself, so a frame that the reassembly unit aborts after its first byte reaches the
frame-end pipeline with its drop reason, and only that pipeline frees it.

The writer has two event slots. That is enough for a line port because a frame is at least 84
byte times (269 core cycles on a trunk) long and the header pipeline answers within about 60
cycles, and an assertion checks that a third event is never needed. Software can inject frames
faster than that when every other port is busy, so the host port starts a frame only while its
writer shows ``ev_slot_free``: no frame is under way and the slot the next end event will take
is empty. Until then ``HOST_TX_STATUS`` stays busy.

Host port
---------

``icn_host`` has two buffers of 2 KiB, each a RAM of 64-bit words, one for injection and one
for extraction. Software writes a frame into the injection buffer, and the port streams it to
its writer one byte a cycle with the FCS appended. The ``HOST_TX_CTRL`` write is the frame's
start, so it samples the receive enable of port 14 there. A frame started while receive is
disabled is still streamed whole, but it ends with ``ICN_RSN_RX_DISABLED``, and the frame-end
pipeline counts it at port 14 and frees its cells like a line frame that its MAC ended with a
reason. A disable written after the start is left to the header pipeline, as on a line port.

The reader of port 14 streams frames into the extraction buffer, and ``tx_ready`` stays low
while a frame waits there for software. With transmit disabled the port is down
(``sts_port_down``), as a line port is after a watchdog cut-off. The queue manager flushes its
queues and the frame-end pipeline counts the frames forwarded to it, both as ``PORT_DOWN``. The
host port handles the frames it holds the way a line port's MAC intake does:

* The frame ready in the buffer is abandoned. ``HOST_RX_STATUS``, ``HOST_RX_DATA`` and the
  receive timestamp read 0 from then on, and a pop is ignored. The ``HOST_RX`` interrupt
  status that the frame set stays set.
* Every byte the reader offers is taken and dropped, so the reader can finish its frame.
* A frame that meets the port down anywhere between its first and last byte is dropped whole,
  even when the port comes back up before its last byte.

Each abandoned frame raises ``ev_down`` once, and the frame-end pipeline counts it as
``PORT_DOWN`` at port 14. A pop in the cycle the port goes down wins, and the frame is then
software's and not counted. ``PORT_STATUS`` of port 14 reads 0 throughout, as that of a line
port with transmit disabled does.

Header pipeline
---------------

``icn_hdr`` takes one post every 8 cycles from the 29 writers. Express writers (clients 0 to 14)
are served in round robin, and the preemptable writers (15 to 28) in a round robin of their own
only while no express post waits. Express posts come at most once per frame on each port, far
below one every 8 cycles, so a preemptable post waits a few posts at most. The configuration of
a post is that of its port, and the ingress port in the result is the port number, never the
client. For each post the pipeline reads the first 8 words of the frame through its buffer port
and produces the header result laid out in ``icn_hdr_result.vh``:

#. Parse DA, SA, one 802.1Q tag (TPID 8100) and the EtherType after it, and for EtherType 88F7
   mark the frame as PTP. A frame without a tag takes the port's PVID and default PCP. A tag
   with VID 0 takes the PVID and keeps its PCP.
#. Read the VLAN entry of the VID. A frame whose ingress port is not a member is dropped with
   ``ICN_RSN_VLAN_INGRESS``. A port whose receive is disabled gives ``ICN_RSN_RX_DISABLED``.
#. Look up the DA in the FDB. A unicast hit forwards to the entry's ports. A miss, broadcast or
   multicast without an entry floods to the VLAN's members. A DA from 01-80-C2-00-00-00 to
   01-80-C2-00-00-0F goes to the host port only and sets the trap bit.
#. Remove the ingress port from the mask. An empty mask gives ``ICN_RSN_NO_DEST``.
#. Map PCP to the traffic class through the port's map, write the result into frame info
   under the head cell on ``fi_*``, and, in the cycle after the write is accepted, pulse
   ``done_*`` with the cell and the client that posted it. Each writer takes the pulse that
   names its own client.

A host-port post skips the lookups and the membership check. It uses the directed mask less
port 14 and the directed class, with the untagged mask all ones so the frame is sent as written.
Its result gives ``ICN_RSN_RX_DISABLED`` when the receive enable of port 14 is off at the post,
and ``ICN_RSN_NO_DEST`` when the mask is empty, which is also the case for a mask of port 14
alone.

The SA is not learned here. Learning happens at frame end, so a frame that fails its FCS never
changes the FDB.

Forwarding
----------

``icn_fwd`` holds the VLAN table (4,096 entries of member mask, untagged mask and learn enable)
and the FDB (``FDB_ENTRIES`` entries in one RAM, at full size 2,048 as 512 buckets of 4 ways,
hashed on MAC and VID). VLAN reads on ``vlan_rd_*`` answer after a fixed 2 cycles with
``vlan_rd_rvalid``. FDB lookups on ``fdb_lu_*`` and learns on ``learn_*`` are served by one
pipelined engine, in order. An
operation on a bucket that has a write in flight waits for it, so two learns of one new address
make one entry. Software commands from the FDB region are operations of the same engine. Aging
walks the buckets in the background at a rate set by the age time.

Frame-end pipeline
------------------

``icn_fe`` takes the 29 writers' end events in round robin, one frame every 4 cycles at most.
The ingress port of an event is its writer's port, so both writers of a port count on it. For
each frame it:

#. counts a frame whose status is not OK under its reason at the ingress port and frees its
   cells on ``free_*`` (none if ``ev_cells`` is 0). A ``NO_BUFFER`` frame passed its FCS and
   length checks, so it is first counted in ``RX_FRAMES``;
#. reads the header result on ``fi_*``, counts ``RX_FRAMES`` with the frame's octets, and drops
   a frame with a header reason the same way;
#. drops a frame that stream filtering refuses the same way, with the reason from ``icn_qci``,
   and gives a frame that it passes with an IPV its new class;
#. sends a learn for the SA and VID when the learn bit is set;
#. removes destination ports that are down, counting ``ICN_RSN_PORT_DOWN`` at each of them;
#. asks for admission of the remaining mask on ``adm_*`` with the frame's class, cell count and
   length, and counts each refused copy at its egress port as ``ICN_RSN_TX_MAX_SDU`` when the
   answer's ``adm_maxsdu`` has it, else ``ICN_RSN_NO_DESC`` when ``adm_nodesc`` has it, else
   ``ICN_RSN_ADMISSION``;
#. enqueues the frame on ``enq_*`` with the accepted mask. An empty accepted mask frees the
   frame.

Counting uses the frame-end pipeline's own event port, so one frame may need several cycles of
counting. Every drop counts exactly one reason.

The host port's abandoned frames (``host_down``) are kept in a 4-bit count and sent as
``PORT_DOWN`` events at port 14 between two bundles, ahead of the next one. Each time the host
port goes down it abandons the ready frame and the one being taken at most, so the count stays
far from full, and the bound checker asserts that it never fills.

Stream filtering runs ahead of the decision stage. As a good header result arrives, the frame's
stream handle, priority, DEI and trap bit go with its length and port (kept in a side queue from
the frame info request) into a request queue for ``icn_qci``, and the results come back into a
result queue. The decision stage takes a good frame only with its result. Each of these queues
holds no more entries than the header queue, so none can overflow. The frame and header queues
are 8 deep, because a frame now spends about 14 cycles between its header and its decision, and
4 entries would hold the pipeline below one frame every 4 cycles.

Queues, admission and release
-----------------------------

``icn_bqm`` keeps ``NUM_DESC`` descriptors (2,048 at full size) and 120 queues (port times 8
plus class), each with head, tail, frame count and cell count. One queue-manager pipeline
performs every enqueue, dequeue, release and flush, one operation per cycle.

Frame info is split by owner. The header result sits in two macros written by the header
pipeline, the length in a third written at enqueue, and the tail and cell count in a small RAM
inside the queue manager. Reference counts are packed sixteen to a row of one register file, and
each update rewrites its row with the previous cycle's write forwarded. A free request carries
the frame's cell count (``free_cells``), because a truncated frame's length does not tell it.
An operation issued in cycle ``t`` reads its queue's state in ``t+1`` (S1), uses the descriptor
RAMs in ``t+2`` (S2), writes head, tail and frame count in ``t+3`` (S3) and the cell count in
``t+4``. An operation on a queue waits while another operation on the same queue is in S1 to S3,
so queue state needs no forwarding.

An admission request names a mask, a class, a cell count and the frame's length. Every queue of
the mask is tested against the rules of the interface specification, one descriptor is reserved
for each accepted queue, and the accepted mask, the queues refused for lack of descriptors and
the queues refused by rule 5 (``adm_maxsdu``) come back on ``adm_rvalid``. Rule 5 compares the
length with the queue's ``QUEUE_MAX_SDU``, sampled with the other limits when the request is
taken. A copy it refuses takes no descriptor and is never also counted under rule 4. Exactly one enqueue follows each admission. It writes the length and tail into
frame info, sets the reference count to the number of queues in ``enq_mask``, links one
descriptor into each, and returns the reservations of accepted queues that are not in the mask.

``q_nonempty`` shows each queue's state, registered. A reader dequeues with ``deq_*`` on its own
client number, and the head cell, or ``deq_empty`` if a flush emptied the queue first, comes
back on that client's ``deq_rvalid``. Both readers of a port may dequeue from its queues, and
dequeues of one queue are served in the order they issue. After its last word it
releases the frame with ``rel_*``. The release that brings the reference count to zero splices
the frame's cells onto the free list in one link write. Two releases of one frame in flight at
once are forwarded, so the frame is freed exactly once.

Each reader has one release slot and one dequeue slot in the queue manager, and the releases of
flushed frames come from a FIFO that acts as a 30th release client. Releases issue first, then
enqueues, frees, dequeues and flushes. The next release and the next dequeue are each picked a
cycle ahead among their waiting slots by ``icn_bqm_rr``, and a pick that does not issue, because
another operation goes first or its queue is busy, is kept until it issues. The pointer moves
past a pick when it is loaded, as in the buffer arbiter, so a waiting release sees at most 29
releases of other clients before its own and a waiting dequeue at most 28 dequeues.

While ``flush_port`` is high for a port, the queue manager dequeues and releases every frame in
that port's queues and counts each as ``ICN_RSN_PORT_DOWN`` on that port.

Head lengths
~~~~~~~~~~~~

``q_head_len[11q +: 11]`` is the length of the frame at the head of queue ``q`` (DA to FCS as
received), and ``q_head_valid[q]`` says it is current. The length travels in the descriptor
links: the enqueue that links a new descriptor behind the tail writes the new frame's length
next to the link, so a dequeue reads the next head's length with the next head's descriptor
number. An enqueue to an empty queue brings its own length. Both outputs are registers and
follow this timing for an operation issued in cycle ``t``:

========================================  ==============================================
Operation on queue ``q``                  ``q_head_len``, ``q_head_valid``
========================================  ==============================================
dequeue or flush dequeue                  ``q_head_valid[q]`` low from ``t+2``; from
                                          ``t+4`` the new head's length with valid high,
                                          or valid low if the queue is now empty
enqueue to an empty queue                 the frame's length with valid high from ``t+4``
enqueue to a queue that holds frames      unchanged
========================================  ==============================================

So ``q_head_len``, ``q_head_valid`` and ``q_nonempty`` change together in ``t+4``, which is also
the cycle of a reader's ``deq_rvalid``, and during a dequeue the old head's length is never shown
as valid. A reader's dequeue issues two cycles after its ``deq_valid`` is taken at the earliest,
so the queue state shows a taken offer no earlier than six cycles after the handshake.

Express and preemptable paths
-----------------------------

Every line port has two of each path: an express writer and reader, which every frame uses
while preemption is not active, and a preemptable writer and reader. Buffer clients are
numbered so that client ``c`` below 15 is the express (or only) writer or reader of port
``c``, and client ``15 + p`` is the preemptable one of line port ``p``
(``ICN_PMAC_BASE``). Per-client vectors of the buffer manager, the header pipeline and the
frame-end pipeline are 29 wide. The header pipeline serves express posts ahead of preemptable
ones, and ``done_client`` names the writer whose head cell is done. The ingress port of a frame
is always the port number, never the client number.

The port module holds the merge sublayer (``icn_mac_merge``) between the codec and the two
MACs. Its receive side passes express frames through the eMAC frame check to ``rx_*`` as before,
and passes pMAC mPackets out of the port as a fragment stream, without backpressure:

================  =====  ======================================================================
Signal            Width  Meaning
================  =====  ======================================================================
``frag_sof``      1      one-cycle strobe before the first data byte of an SMD-S or SMD-C
                         mPacket
``frag_cont``     1      with ``frag_sof``: 0 for SMD-S, 1 for SMD-C
``frag_fcnt``     2      with ``frag_sof``: frame count of the SMD
``frag_ccnt``     2      with ``frag_sof``: fragment count (SMD-C only)
``frag_valid``    1      a data byte is present
``frag_data``     8      the byte; a non-final fragment's mCRC is not passed, a final
                         fragment's FCS is
``frag_end``      1      one-cycle strobe at least one cycle after the last byte, or alone
                         with ``RX_RESET`` when a receive reset falls between the mPackets of
                         an open frame
``frag_final``    1      with ``frag_end``: the mPacket did not end with a good mCRC
``frag_status``   5      with ``frag_end``: ``ICN_RSN_OK`` or the reason the mPacket was cut
                         (``RX_ERROR``, ``RUNT`` for a burst ending between nibbles,
                         ``JABBER``, ``RX_TIMEOUT``, ``RX_RESET``)
================  =====  ======================================================================

``icn_reassembly`` takes the fragment streams of all line ports and keeps one context per port
(open, frame count, next fragment count, byte count, CRC of the frame so far). It produces one
receive stream per port (``prx_*``, the format of the receive stream above) for that port's
preemptable writer, with the FCS and length checks of a MAC done over the reassembled frame.
An aborted frame ends its stream with its drop reason, so the writer's end event carries it and
the frame-end pipeline frees the cells. A frame aborted before any of its bytes was passed is
counted by the reassembly unit itself. Its counter events (``MM_ASS_ERROR``, ``MM_SMD_ERROR``
for a continuation with no frame open, ``MM_ASS_OK``, ``MM_FRAG_RX`` and those drops) go to the
MIB on one event port of its own.

On the transmit side the port takes the express reader's stream on ``tx_*`` and the
preemptable reader's on ``ptx_*``, each into its own FCS generator. ``ptx_len`` is the frame's
length on the wire (DA to FCS, after editing and padding), valid with ``ptx_first`` and held
for the frame, because the merge sublayer must know the remainder before the frame ends. The
port reports to its scheduler:

====================  =====  ==================================================================
Signal                Width  Meaning
====================  =====  ==================================================================
``sts_tx_open``       1      the express path can take a frame now: the eMAC intake is empty
                             and the previous gap is nearly written, or, while preemption is
                             active, a preemptable mPacket is on the line; closed while a
                             verify or respond is owed and no preemptable frame is open
``sts_ptx_open``      1      the preemptable path can take a new frame now: no preemptable
                             frame is open, the express path has been open for 8 cycles and
                             ``tx_pending`` is low
``sts_mm_status``     3      verify status code of the interface specification
``sts_mm_active``     1      preemption active
``sts_mm_verifying``  1      status initial or verifying, when the short-frame rule applies
``sts_mm_hold``       1      hold as the merge sublayer sees it
``sts_tx_active``     1      an mPacket from a reader is on the line, first preamble byte to
                             last FCS or mCRC byte (low for verify and respond)
``sts_tx_pre``        1      that mPacket is preemptable
``ev_verify_fail``    1      one-cycle strobe when verification fails, for the interrupt
====================  =====  ==================================================================

The express path needs about 30 cycles from the scheduler's offer to the first byte at the
eMAC intake, while a continuation is ready at once. So that an express frame waiting in its
queue is not overtaken when the gap ends, the port takes ``tx_pending`` from the top level,
high while the scheduler offers on the express path (``exp_sel_valid``) or the express reader
is busy with a frame. The merge sublayer registers it and starts no continuation or new
preemptable frame, and keeps ``sts_ptx_open`` low, until the express path has been open for
8 cycles and ``tx_pending`` is low. The offer shows in ``tx_pending`` three cycles after the
merge sublayer opens the path (the port's register of ``sts_tx_open``, the pick register, and
the merge sublayer's own register), so a scheduler that takes longer to offer must raise the
settle count (``EXPRESS_SETTLE``) with it. On a trunk the path opens at the start of the gap,
so the wait costs nothing there, and on a spur it adds 20 ns to a gap of 9.6 us.

A verify or respond that is due closes the express path (``vr_waiting``), but the scheduler can
still take an offer in the cycle the path closes, and that take shows in the registered
``tx_pending`` only a cycle later. The merge sublayer therefore starts the verify or respond only
once the path has been closed for it for 2 cycles (``VR_SETTLE``), ``tx_pending`` is low and the
eMAC intake is idle. An express frame that was chosen before the verify or respond became due
reaches the intake and goes first, so it never waits the 84 byte times of a verify or respond,
which its fit check does not include. The bound checker asserts that no verify or respond starts
while ``e_pending`` is high in that cycle or the one before, or while the intake holds a frame.
A new preemptable frame already taken by its reader is not waited for, because hold keeps it off
the wire at its close (interface specification, "Fit check and hold").

A running preemptable fragment is cut at its next legal point for hold or for an express frame
at the eMAC intake that may be sent. The rest of an express frame that underran is only drained
by the intake and is no reason to cut. With the settle rule above no fragment can start while the
intake drains, so this case is kept out by the cut rule and by the bound checker, not by a test.

``sts_tx_active`` and ``sts_tx_pre`` follow the pops of the transmit FIFO, not the codec. The
codec runs up to four entries ahead of the line half, so its busy state (``tx_busy``, which the
spur watchdog and the early express open still use) ends several line clocks before the last
FCS entry leaves, which is 1.6 us on a spur. The merge sublayer therefore keeps two bits per
FIFO entry in the core domain, written with the entry at the write pointer: a frame bit, which
is ``tx_en`` of a reader's mPacket and 0 for every entry of a verify or respond, and a
preemptable bit. Each time the write half reports a pop (``wr_vis_valid``), the bits of the
entry just before ``wr_vis_ptr`` are registered as the two outputs, and a FIFO reset clears
them. The window therefore opens and closes about four core cycles after the first preamble
entry and the first gap entry leave the FIFO, and its length matches the wire time to a core
cycle. Because the FIFO never holds more than four entries, an entry's bits are not overwritten
before its pop is seen.

On a trunk the express path opens as the gap starts, so the scheduler can take the next frame
while the last bytes of the previous one are still on the wire. That is harmless because the
scheduler latches the class on the wire at the rise of ``sts_tx_active``.

A transmit FIFO reset takes ``tx_en`` low at once, but the reset and the FIFO handshake can
end well before a whole gap has passed (a 2 us reset on a spur is back after about 5.4 us, and
the gap is 9.6 us). The codec therefore times 12 byte times in core cycles from the cycle it
first sees the reset (321 cycles a byte on a spur, 4 on a trunk, rounded up over the clock
tolerances), and it neither starts an mPacket nor opens the port before that time is over. On a
trunk the handshake alone takes about 10 byte times, so the wait matters there only for the
shortest resets. A stopped transmit clock hides that time from the PHY: after a stall cut-off the
idle it sees is only what the handshake and the release of the line half's reset take once the
clock returns (see the interface specification, "Port guards").

The scheduler drives ``hold`` into the port. The merge configuration comes from the port
registers (``cfg_mm_*``). Verify timing uses ``tick_1ms``, a one-cycle pulse every 400,000 core
cycles from one ``icn_tick`` at the top level, shared with the other millisecond timers.

The buffer manager reports the length of the frame at the head of every queue on
``q_head_len`` (11 bits per queue) with ``q_head_valid``, so the scheduler can apply the
short-frame rule during verify and the gate fit check before it offers a class. A descriptor
carries the length of the frame linked after it, so a dequeue learns the next head's length
from the descriptor it reads anyway.

Reassembly
----------

``icn_reassembly`` keeps one context (``icn_reassembly_port``) and one event queue
(``icn_mac_mib_queue``) for each port set in its ``PRESENT`` mask. The context registers its
fragment stream and acts on it a cycle later, so a byte reaches ``prx_*`` two cycles after
``frag_*``. A start fragment opens the frame and its bytes pass at once. A continuation's frame
and fragment counts are compared with the context at its ``frag_sof``, which comes at least a
cycle before its first byte, and its bytes pass only if both match. The frame's length and CRC
run over the bytes passed, and a fragment that ends with ``frag_final`` or a status other than
OK ends the frame with the status the eMAC check would give. We settled these cases that the
rules leave open:

* Bytes past the 1,522nd are not passed, and the frame stays open until its last fragment
  ends it with ``OVERSIZE``, unless that fragment was cut, whose reason wins. An oversize frame
  is aborted as ``REASSEMBLY`` by rules 1, 2 and 7 like any other open frame.
* A fragment cut with ``RX_ERROR``, ``JABBER``, ``RX_TIMEOUT`` or ``RX_RESET`` aborts its frame
  and counts ``MM_ASS_ERROR``, even when the frame was a single mPacket. ``RUNT`` (a burst that
  ends between nibbles) ends the frame as a runt and is not an abort.
* The port reports a receive reset between mPackets as a ``frag_end`` strobe with ``RX_RESET``
  outside any mPacket. It aborts the open frame as ``REASSEMBLY`` (rule 7 of "Receive").

Each event adds one to a 10-bit saturating count of its kind. There are ten kinds: the four
merge counters and the six drop reasons a frame can meet before its first byte is passed
(``REASSEMBLY``, ``RX_RESET``, ``JABBER``, ``RX_TIMEOUT``, ``RX_ERROR``, ``RUNT``). The event
queue is the one the line ports use, with every kind merged. While its output register (the
port's head) is empty, a round-robin pick over the nonzero kinds moves the whole count of one
kind into it, and a round-robin arbiter over the ports moves one head into the unit's output
register while that is empty. The event port therefore offers at most one event every two cycles, and each
event carries in its octet field the number of events it stands for, which the MIB adds in one
update. "Counter events" below gives the rate and the sizing.

Stream identification
---------------------

``icn_stream_id`` sits beside the header pipeline and holds the 128 entries of region 10 in
flops. The header pipeline hands it the DA, SA and VID of each parsed frame on ``id_valid``,
and exactly two cycles later it answers on ``id_rvalid`` with ``id_hit`` and ``id_handle``. In
the first cycle every entry compares its key (DA or SA by its type, and the VID) with the
frame. In the second, a binary tree of seven levels picks the lowest matching entry, each node
carrying the handle of its lower hit, so no index is decoded. A lookup can be taken every
cycle, which is far more than the header pipeline's one frame per 8 cycles needs.

The handle is read in the second cycle, so a write of ``STREAM_CTRL`` updates the valid bit and
type at once and the handle one cycle later. Every lookup therefore sees one version of an entry.

The header pipeline also reads the EtherType after the VLAN tag and, when it is F1C1, the
sequence number 4 bytes further on. Both answers travel with the frame to the header result:

=======================  =====  ==========================================================
Field                    Width  Meaning
=======================  =====  ==========================================================
``ICN_HDR_STREAM_BIT``   1      the frame belongs to a stream
``ICN_HDR_HANDLE_LSB``   7      its stream handle
``ICN_HDR_RTAG_BIT``     1      the frame carries an R-TAG
``ICN_HDR_SEQ_LSB``      16     the R-TAG's sequence number
=======================  =====  ==========================================================

These 25 bits take the header result from 62 to 87 bits. The stream filters of the next
frame-end step use the same handle.

Stream filtering and policing
-----------------------------

``icn_qci`` holds the stream filters, stream gates and flow meters of region 11 (128, 16 and 64
at full size) and runs as the step of the frame-end pipeline between the header checks and
admission. The filter keys and controls are flops, because every frame compares all keys at
once. The meter settings and buckets, the gate lists and the filter counters are RAMs. Only the
Qci pipeline reads and writes meter buckets, filter and gate latches and octet allowances, so
frames, meter refreshes, register accesses and the reset walk are all operations of one
pipeline, as in FRER.

=============================  ===============================================================
Module                         Job
=============================  ===============================================================
``icn_qci_match``              filter keys and controls, compare and lowest-hit tree
``icn_qci_issue``              slot counter, frame intake, entry of every operation
``icn_qci_pipe``               meter RAMs, filter and gate checks, latches, result
``icn_qci_meter``              token arithmetic of refreshes and frames
``icn_qci_gate``               the gate engines, time-shared, and the gate list RAM
``icn_qci_counters``           filter counter RAM
``icn_qci_regs``               region 11 decode, admin gate registers, change checks
=============================  ===============================================================

Frame interface
~~~~~~~~~~~~~~~

The frame-end pipeline hands in each frame with a good status and header result as its header
arrives, and gets one result per frame, in order, without backpressure:

===================  =====  ================================================================
Signal               Width  Meaning
===================  =====  ================================================================
``qc_valid``         1      a frame for filtering (valid/ready)
``qc_ready``         1      taken; high only in the intake slot, one cycle in four
``qc_stream``        1      the frame has a stream handle
``qc_handle``        7      the stream handle
``qc_pcp``           3      the frame's priority
``qc_dei``           1      the frame's DEI, its color for a color-aware meter
``qc_len``           11     length, DA to FCS as received
``qc_port``          4      ingress port
``qc_trap``          1      trapped frame, passed without a check
``qc_res_valid``     1      one-cycle strobe, one per frame, in the order taken
``qc_res_drop``      1      drop the frame and count ``qc_res_reason`` at the ingress port
``qc_res_reason``    5      ``MAX_SDU``, ``BLOCKED``, ``GATE_CLOSED`` or ``METER_RED``
``qc_res_remap``     1      the gate gave an IPV, so the class becomes ``qc_res_class``
``qc_res_class``     3      ``PORT_PCP_MAP`` of the ingress port at the IPV
===================  =====  ================================================================

A frame from the host port (``qc_port`` 14) is passed like a trapped one. The result comes 9
cycles after the frame is taken when it enters the meter pipeline at its first slot, and whole
rounds later when it waits for its meter, at most three rounds unless a register access to the
same meter waits too. ``cfg_pcp_map`` brings the port maps from the register file for the class
of an IPV.

Match
~~~~~

The frame is taken in slot 1 of the 4-cycle round. In the next cycle every filter compares its
key with the frame, and in the one after, a binary tree of seven levels picks the lowest hit,
each node carrying the number and controls of its lower hit, as in stream identification. In
slot 0 the frame has its filter and meter and asks to enter the pipeline. The keys are compared
as they stand in the cycle after the frame is taken, and the controls are picked up one cycle
later.

Pipeline
~~~~~~~~

The 2-bit slot counter runs freely. Frames enter in slot 0, register operations in slot 1, and
the reset walk and the meter refresh sweep in slot 3. The stages are:

#. M0 reads the meter's settings and buckets.
#. M1 registers the RAM outputs.
#. M2 forms the first sums of a refresh (bucket plus rate) and the frame's compares of each
   bucket with its length. It also samples the filter's blocked state, the gate's state, IPV,
   latches and octet allowance.
#. M3 decides the blocked, maximum SDU and gate checks, updates the filter and gate latches and
   the allowance, finds the frame's color, and writes a meter setting.
#. M4 caps the committed bucket and moves its overflow towards the excess bucket.
#. M5 caps the excess bucket, writes the meter word back at the end of the cycle, and sends the
   result and the counter event.

The read-to-write depth is 6, more than the 3 cycles between the frame slot and the background
slot. The entry rule is therefore two-fold. An operation on meter ``m`` enters only while no
operation of ``m`` is in M0 to M4, judged on the stages before the clock edge, so it reads in the
cycle after the last write of ``m``. And a frame or register operation on ``m`` does not enter in
the round whose slot 3 refreshes ``m``. The refresh therefore never waits, which keeps every
meter on an exact 256-cycle period, and a frame that meets its meter's refresh waits three
rounds at most. A frame without a meter, and a register operation that touches no meter, ignore
both rules. A register operation waiting for meter ``m`` also holds back frames of ``m``, which
could otherwise take every round in which ``m`` is free. Nothing is forwarded.

The gate state and the latches are flops written only in M3. Frames enter at least four cycles
apart, so a frame's M3 write is in place before the next frame samples in M2. The gate engine
pulses ``gate_new`` for a gate in the first cycle its new entry is shown, and M3 then reloads the
allowance from the entry's limit. A frame that sampled the old entry in M2 is judged on it, and
its length is not taken from the new allowance.

Meter refresh
~~~~~~~~~~~~~

After the walk, slot 3 refreshes meter ``(round mod 64)``, so each meter is refreshed once every
256 cycles. A refresh adds the rates in 2^-16 bytes to both buckets in M2. M3 subtracts ``CBS``
from the committed sum, M4 caps the committed bucket and adds the overflow to the excess sum
when the coupling flag is set, and M5 caps the excess bucket. A frame only compares the whole
bytes of a bucket with its length and subtracts from the whole bytes, so the fraction bits stay
with the bucket.

Stream gates
~~~~~~~~~~~~

``icn_qci_gate`` keeps each gate's state in flops: flags for running, ConfigPending and holding
after the old list's last cycle, the operational half of the list RAM, the entry index, the end
of the current cycle and entry as full PTP times, and the state, IPV and octet limit in force.
One engine visits the gates in turn, gate ``g`` in the cycles where a 4-bit counter equals
``g``:

#. V0 selects the gate's state and admin settings.
#. V1 compares the time bus with the cycle end, the entry end and the base time (or with the
   time 1,500 ns ahead when a change waits for its check), in 24-bit halves, and adds the cycle
   time to the cycle end.
#. V2 joins the compares and wraps the next cycle end into the next second.
#. V3 compares the next cycle end with the base time.
#. V4 picks one event: check a change, swap, hold, start a cycle, start the next entry. It
   reads the entry that starts from the list RAM.
#. V5 registers the entry word.
#. V6 adds the entry's interval to its start time, and for a swap the cycle time to the base time.
#. V7 wraps both into the next second and writes the gate's state.

A gate is visited every 16 cycles and a visit takes 8, so visits of one gate never overlap. With
fewer than 16 gates the counter still runs through 16 slots, and a slot without a gate carries
an empty visit, so the timing is the same at every size. Each visit handles one event, and an
event time is computed from the previous event time, never from the time of the visit, so a late
visit causes no drift. A swap also starts entry 0, and a cycle start that coincides with an
entry end handles both. An event is handled at most 23 cycles after the time bus reaches it, or
39 when a change check takes the gate's visit, which is inside the 48 cycles of the
specification. The list RAM (16 words of 63 bits per gate, 256 at full size, by gate, half and
entry) is cleared by the reset walk and then written only by the register block, and the engine
reads it in V4. A register read of an entry uses the read port in a cycle when V4 does not.

The register block checks the length, cycle time, base nanoseconds and intervals of a change
itself. It keeps a legal flag for each entry's interval, set when the interval is written, and
passes a change that meets them to the engine, which makes the future check on its next visit
of the gate and answers. The APB write completes with that answer. A time step kills every
visit in flight and stops every list in the same cycle. A change waiting for its check stays
waiting and is checked on the gate's next visit.

Counters
~~~~~~~~

Each filter has one 192-bit row of six counters in ``icn_qci_counters``. M5 sends the filter
and a bit per counter to increment. The row is read, incremented and written back two cycles
later, and frames come at least four cycles apart, so no forwarding is needed. A register read of
a counter takes a cycle without an event.


Frame replication and elimination
---------------------------------

``icn_frer`` holds the 128 FRER functions. Each has a configuration word and a state word in
two register files (``icn_ram_1r1w``, 128 words of 77 and 151 bits), and eight counters in a
third. Only the FRER pipeline reads and writes the two function tables. Frames, the 1 ms tick,
register accesses and the reset walk are all operations of that pipeline, so there is no
second writer and no read-modify-write race between them.

Frame interface
~~~~~~~~~~~~~~~

The frame-end pipeline passes in each frame that has a stream handle after its header checks,
before admission has answered, and gets the verdict afterwards:

=================  =====  ================================================================
Signal             Width  Meaning
=================  =====  ================================================================
``fr_valid``       1      a frame for FRER (valid/ready)
``fr_ready``       1      taken; high only in the frame slot and when the function is free
``fr_handle``      7      stream handle, which is the function number
``fr_rtag``        1      the frame carries an R-TAG
``fr_seq``         16     its sequence number
``fr_adm_valid``   1      one-cycle strobe: admission has answered for the oldest frame
                          taken that has no answer yet
``fr_adm_any``     1      with ``fr_adm_valid``: at least one copy was admitted
``fr_res_valid``   1      one-cycle strobe, in the order frames were taken
``fr_res_pass``    1      enqueue the admitted copies; low: drop the frame
``fr_res_rogue``   1      with a drop: count ``FRER_ROGUE``, otherwise ``FRER_DUP``
``fr_res_gen``     1      the frame was numbered by its generation function
``fr_res_seq``     16     the number it was given
=================  =====  ================================================================

The admission answer may come in the cycle after the frame was taken or any time later. The
result follows two cycles after the answer at the earliest. ``icn_fe`` hands the frame to FRER
first and asks for admission once it has been taken, so the answer always finds the frame
inside the FRER pipeline, and it enqueues the frame after the verdict. A dropped frame puts its
ingress port into the frame's count bundle under ``FRER_DUP`` or ``FRER_ROGUE``. A dropped frame still has its
admission reservations, so the frame-end pipeline enqueues it with an empty mask, which frees
it and returns them. ``rtag_insert`` and ``rtag_remove`` give each port's R-TAG setting to the
egress editors, and ``irq_latent`` pulses for each latent error found.

Pipeline
~~~~~~~~

A 2-bit slot counter runs freely. A frame may enter stage 0 in slot 0 and a background
operation in slot 3:

#. Stage 0 reads both words of the function.
#. Stage 1 has the words and forms every sum the decision needs: the sequence distance, the
   history and fill masks, the timer decrements, both possible latent differences and the
   magnitude test, and ``GenSeqNum + 1``. A frame without its admission answer waits here.
   While it waits, stages 0 and 1 hold and nothing enters.
#. Stage 2 decides, builds both words and writes them at the end of the cycle, and registers
   the result, the counter event and any latent error.

An operation enters only while no operation of its function is in stage 0 or 1, judged on the
stages as they stand before the clock edge. One that enters while its function's last
operation is in stage 2 reads in the next cycle, after that write. This is the rule the
Murphi model of the FRER pipeline checks, and with the background slot three cycles after the
frame slot a tick never waits behind a stream of frames of its function. Nothing is
forwarded. Note that stage 0 is always empty while stage 1 waits, because a frame leaves
stage 0 in slot 1, when nothing can enter.

Background operations come from three sources. The reset walk sends one initializing
operation per function after reset and holds back frames until it has drained (about 530
cycles). Each tick starts a sweep that sends one tick operation per function, 0 to 127, in
successive background slots. A register access to the function window becomes one read,
write or command operation. When an access and the sweep both wait, they take turns.

Counters
~~~~~~~~

Stage 2 sends a counter event with the function, a bit per counter to increment, a clear flag
and the 32-bit vector of lost positions. The counter unit sums the vector, reads the row of
eight counters, adds, and writes the row back two cycles after the read, forwarding the two
rows written last so that an event may come every cycle. A register read of a counter is an
event that adds nothing and waits for a cycle without one, so it is ordered with the counts
around it.

Egress
~~~~~~

Each egress reader passes its editor's byte stream through ``icn_frer_rtag_edit`` before the
MAC. The frame info written at enqueue carries the generated number and its valid bit beside
the length (the length macro has room for both). The buffer manager keeps the number of each
enqueue with at least one queue in a two-entry queue until the queue manager writes that
frame's length, which happens in enqueue order. The header result says whether the frame
arrived with an R-TAG, so the reader knows at the frame's start whether to insert or remove one
on its port. The stage finds the
place from the outgoing bytes themselves: after the VLAN tag when bytes 12 and 13 are 8100,
and after the SA otherwise, so it needs no knowledge of the VLAN edit. Bytes wait in an
8-byte queue until the byte four places on has arrived, which lets an edited frame drop its
old FCS and mark the byte before it as last. This costs about five cycles at the start of
every frame, which the MAC's first-word cushion absorbs, and one frame is in the stage at a
time.

Scheduler and egress reader
---------------------------

``icn_sched`` offers each of its two readers the highest class that is eligible: head frame
known (``q_head_valid``), gate open, frame fitting before the gate closes, shaper credit not
negative, and the path open. The express path is open while the MAC reports ``sts_tx_open``,
which rises when the previous frame's gap is nearly written (the whole gap on a spur, the last
byte of the frame on a trunk), and the port is not down. The preemptable path is open while
``sts_ptx_open`` is high, the port is not down and hold is released. A pending offer is withdrawn
when its path closes, so the choice of the next frame is made as late as the reader's start-up
of about 30 cycles allows.

While ``sts_mm_active`` is high, the classes outside ``preempt_mask`` are offered on the express
output and the classes in it on the preemptable output. Otherwise every class goes to the express
reader, and while ``sts_mm_verifying`` is high a class in ``preempt_mask`` waits until its head
frame is short enough for the blocking bound (119 bytes as stored on a spur, 113 on a spur that
inserts R-TAGs).

A class stays with the path that took its last frame until that path's reader is idle again
(``exp_busy``, ``pre_busy``), and is not offered on the other path before. This matters only when
the preemption mode changes while a frame is open. For example, when the enable is cleared or
``PORT_PREEMPT`` makes class 0 express while a class-0 frame waits between two fragments, the
next class-0 frame waits on the express path until the continuations have been sent. A reader's
busy falls once the last byte of its frame has entered the port's FCS generator, which holds at
most two bytes besides the FCS. That is far less than the 64 bytes a cut leaves, so the frame can
no longer be cut and whatever the other path starts afterwards goes on the wire behind it. The
same holds the other way, for a class made preemptable while an express frame of it is chosen or
being sent.

A class is held by a path from the cycle it is eligible there, through a pending offer, until the
reader's busy ends with no offer pending, and each path's eligibility register is masked by the
other path's held set. The two eligible sets never name one class at once, because a mode change
holds every class back for two cycles. Once a mode change has moved a class with an open frame off
the preemptable path, that path takes no new frame until its reader is idle, so a stream of other
preemptable classes cannot keep the moved class waiting. The express path needs no such rule,
because no preemptable frame starts while the express reader is busy anyway (``tx_pending``).
The open frame finishes after the enable is cleared, because the merge sublayer resumes a
continuation whether or not preemption is active. Like any continuation it waits while hold is
asserted.

Each port's scheduler holds the port's gate engine, fit check, shapers and its block of region 8
registers. The gate engine keeps both gate control lists in one ``icn_ram_1r1w`` of 128 words
(``fakeregfile_128x64``), the operational half picked by a bank bit that a swap flips. It works
on a window of the entry in force and the next five events, each with a distance in nanoseconds
that counts down by the PTP clock's step in every cycle. When the distance of the next event
reaches zero the window shifts. A walker appends the following event from the tail's entry
index, cycle offset and interval, with adds and compares on 30-bit offsets and on the 34-bit
distances split in halves, and reads the entry from the RAM, about nine cycles a step. The
change time enters only as its own distance, worked out from the absolute PTP time by a
three-stage subtract in ``icn_sched_time``. A ConfigChange first scans the admin list, then the
window stands still for seven cycles while its slots are compared with the change time, and the
slots the change removes are dropped. For each class, the window gives the distance to the first
of the next four events that closes the gate, which ``icn_sched_fit`` compares with the head
frame's need.

Every slot's distance is counted down in every cycle whether or not the slot keeps it, and so is
the change time, once from its kept value and once fresh from the time base. The shift, the swap
slot and the append then only pick one finished distance per slot in a single AND-OR stage. Its
selects come from the valid and swap bits and are ready before the subtracts end. We take the
append slot as the tail on a shift and the slot after it otherwise, which holds because slots
fill from 0 without gaps and the walker never appends in the cycle a ConfigChange drops slots.
The bound checker asserts both. With preemption active an express class needs the hold lead in
place of the start allowance, because its frame may first wait for a preemptable mPacket to reach
a cut.

Hold rises when a SetAndHoldMAC event or an event that closes a preemptable class is among the
next four slots and within the hold lead. A close of a preemptable class is found per slot as
the previous slot's gates, less the slot's own, masked by ``preempt_mask``, which is one AND-OR
beside the 22-bit lead compare that was there already. The early term drops when the event
shifts into slot 0, so this hold ends one cycle after the gates change, unless a SetAndHoldMAC
sets the hold state. The window's ``close_hold`` for a class tells the fit check that hold comes
ahead of the close, which is true for every close of a preemptable class. With preemption active
such a class then needs the hold lead and the start allowance, whatever the frame's length. For
example, on a trunk a preemptable class whose SetGateStates close is 10 us away takes a
1,500-byte frame until 1,944 ns before the close, and hold rises 1,544 ns before it to end the
frame's fragment in time.

A shaper forms its three candidate credits in parallel: sending, climbing by the idle slope, and
held with its pending carry taken in. Beside the sums it tests the limits on the old credit
against two margins per class, the low limit plus the send step and the idle step less the high
limit. ``icn_sched_cfg`` keeps these margins, and the send step negated, in registers of its own.
They are formed from the write data as a slope or limit is written, so a write reaches the shaper
in the same cycle as the register. The case of the credit table and the limit results then only
select a finished sum. For example, a class sending with credit ``C`` goes to its low limit when
``C`` plus the low margin is negative.

The two paths were counted in gate levels with every two-input gate, XOR, AND-OR and 2:1 mux as
one level and log-depth adders (one level of propagate and generate, one per prefix stage, one
XOR):

==================  ========  =====  =================================================
Path                Before    Now    Made of, now
==================  ========  =====  =================================================
slot countdown      about 17  12-14  34-bit subtract 8, pick 3 to 4, time step 1
shaper credit step  about 28  11-13  21-bit sum 7, low-limit select 1 to 2, case 3 to 4
==================  ========  =====  =================================================

The selects of the slot pick arrive after about 9 levels (freeze decode, shift, append slot and
fan-out), so that side of the path is about 14. Neither path has been timed by synthesis. The cost
is one more 34-bit subtract per port for the change time, and per class 85 flip-flops and four
22-bit adders for the margins and seven adders in the shaper, where it had two adders and two
compares.

The class of each frame taken is kept per path. When ``sts_tx_active`` rises, the class of the
last frame taken on the path that ``sts_tx_pre`` names is the class on the wire. The shapers use
it as their transmit state, and a gate that closes on that class while the wire is active counts
``TX_OVERRUN``. This needs two things of the port: ``sts_tx_active`` is high from the first
preamble byte to the last FCS or mCRC byte of every frame or mPacket from a reader, but not for
verify and respond mPackets, and ``sts_ptx_open`` does not rise before the previous preemptable
frame has been sent whole. The host port has no overrun counting, so its scheduler never raises
``overrun``, and ``icn_sched_regs`` ignores port 14's input as well.

============================  =====  ===  ====================================================
Signal                        Width  Dir  Connects to
============================  =====  ===  ====================================================
``q_nonempty``                8      in   buffer manager ``q_nonempty[8p+:8]``
``q_head_valid``              8      in   buffer manager ``q_head_valid[8p+:8]``
``q_head_len``                88     in   buffer manager ``q_head_len``, 11 bits per class
``preempt_mask``              8      in   port registers, ``PORT_PREEMPT``
``add_frag_size``             2      in   port registers, ``PORT_MM_CTRL`` bits 3:2
``rtag_insert``               1      in   ``icn_frer``, the port's ``FRER_PORT_RTAG`` insert bit
``port_down``                 1      in   port ``sts_port_down``
``sts_tx_open``               1      in   port, express path can take a frame
``sts_ptx_open``              1      in   port, preemptable path can take a frame
``sts_mm_active``             1      in   port, preemption active
``sts_mm_verifying``          1      in   port, verify status initial or verifying
``sts_tx_active``             1      in   port, a reader's frame or mPacket on the wire
``sts_tx_pre``                1      in   port, with ``sts_tx_active``: it is a pMAC mPacket
``hold``                      1      out  port, hold request to the merge sublayer
``ptp_time_sec``, ``_ns``     78     in   ``icn_time`` time bus
``time_step``                 1      in   ``icn_time``, a set or offset of the clock
``cfg_req``, ``cfg_we``       2      in   ``icn_sched_regs`` ``sch_cfg_req[p]``, ``sch_cfg_we``
``cfg_addr``, ``cfg_wdata``   40     in   ``icn_sched_regs`` ``sch_cfg_addr``, ``sch_cfg_wdata``
``cfg_ack``, ``cfg_err``      2      out  ``icn_sched_regs`` ``sch_cfg_ack[p]``, ``sch_cfg_err[p]``
``cfg_rdata``                 32     out  ``icn_sched_regs`` ``sch_cfg_rdata[32p+:32]``
``irq_gate_change``           1      out  ``icn_sched_regs`` ``sch_gate_change[p]``
``irq_gate_error``            1      out  ``icn_sched_regs`` ``sch_gate_error[p]``
``overrun``                   1      out  ``icn_sched_regs`` ``sch_overrun[p]``
``exp_sel_*``                 5      out  express reader ``sel_*``
``exp_busy``                  1      in   express reader ``busy``, high from the cycle after a
                                          take until the frame's last byte is in the MAC
``pre_sel_*``                 5      out  preemptable reader ``sel_*``
``pre_busy``                  1      in   preemptable reader ``busy``, 0 on the host port
============================  =====  ===  ====================================================

``icn_sched_regs`` serves region 8. Address bits 11:8 pick the port, whose scheduler gets the
request a cycle later, and the answer goes back to ``icn_regs`` a cycle after it comes. A plain
register takes three cycles, a ``LIST_CMD`` a few more, and a ConfigChange up to 200 cycles. The
block also turns the schedulers' pulses into the two interrupt events, and the line ports'
overruns into counter events on one event port of its own, in round robin.

==================================  =====  ===  ==============================================
Signal                              Width  Dir  Connects to
==================================  =====  ===  ==============================================
``cfg_*``                           78     in   ``icn_regs`` region 8 (``cfg_req[8]``)
``cfg_ack``, ``cfg_rdata``,         34     out  ``icn_regs`` ``cfg_ack[8]``,
``cfg_err``                                     ``cfg_rdata[8*32+:32]``, ``cfg_err[8]``
``sch_cfg_*``                       56     out  every scheduler's ``cfg_*`` inputs
``sch_cfg_ack``, ``sch_cfg_rdata``  510    in   the schedulers' ``cfg_*`` outputs
``sch_cfg_err``
``sch_gate_change``                 15     in   schedulers ``irq_gate_change``
``sch_gate_error``                  15     in   schedulers ``irq_gate_error``
``sch_overrun``                     15     in   schedulers ``overrun``
``irq_gate_change``                 1      out  ``icn_regs``, interrupt status bit 8
``irq_gate_error``                  1      out  ``icn_regs``, interrupt status bit 9
``mib_valid``, ``mib_ready``,       28     out  a counter event source of ``icn_mib``
``mib_port``, ``mib_counter``,
``mib_octets``
==================================  =====  ===  ==============================================

The parameter ``PORT_PRESENT`` names the ports whose schedulers exist. A block of another port
reads as 0 without reaching a scheduler.

Gate states and hold change three cycles after the time bus first shows an event's time, and
the fit check sees the event two cycles after that. The fit check takes two stages after
``q_head_len``, so a head frame that has just reached an empty queue is eligible only once it has
been valid for those two cycles, and a change of the preemption mask, ``sts_mm_active``,
``add_frag_size`` or ``rtag_insert`` makes every class wait two cycles as well. Otherwise a long
frame could be offered on the fit result of the short frame that the queue showed before. The
scheduler waits 8 cycles after a take before it offers the same class again, so the head frame
and its length are current before the next offer.

``icn_bqm_reader`` takes a class, dequeues, reads frame info, and streams the cell chain with two
words of prefetch, so a trunk can be fed back to back. Its editor inserts a VLAN tag when the
egress port is a tagged member and the frame arrived untagged, removes it when the port is in the
untagged mask, and rewrites a priority tag's VID 0 to the frame's VID. An edited frame drops its
old FCS and is sent with ``tx_fcs_gen`` high. Frames to the host port are never edited.

Each line port has a second reader on client ``15 + p``, the same module, which takes the
scheduler's preemptable offer and drives the port's ``ptx_*`` stream. Every byte also carries
``tx_len``, the frame's length on the wire from DA to FCS, decided when the editor picks its
mode: the stored length for a frame passed or rewritten, 4 bytes more when a tag is inserted, and
4 bytes less when one is removed. The R-TAG stage behind the editor adds or takes away its own 6
bytes and only then raises the result to 64, so that a 64-byte frame that loses its tag and
gains an R-TAG is announced as the 66 bytes it has on the wire. The port's merge sublayer reads
it as ``ptx_len``. When the merge sublayer preempts a frame it simply stops taking bytes, so the
reader keeps its cell position, prefetched words, edit state and pending release until the frame
resumes, and the port's own FCS generator keeps the running FCS.

Configuration bus
-----------------

``icn_regs`` decodes ``paddr[15:12]`` into 16 regions and serves regions 0 (global) and 1
(ports) itself, including the merge registers of ports 0 to 13, which it drives to the ports as
``cfg_mm_*`` and to the schedulers as the preemptable class mask. Every other region belongs to
one unit, and regions 13 to 15, which have none, answer ``pslverr``. A present region's unit sees a one-cycle ``cfg_req`` with ``cfg_we``, ``cfg_addr`` (byte
offset in the region) and ``cfg_wdata``, and answers with a one-cycle ``cfg_ack`` carrying
``cfg_rdata`` and ``cfg_err`` at least one cycle later. Only one request is outstanding. The APB
access completes on the ack, so a table access simply adds wait states.

Counter events
--------------

Units count through valid/ready event ports carrying a port, a counter number from
``icn_mib_map.vh`` and an octet count. An event adds one to its counter. An event for
``RX_FRAMES`` or ``TX_FRAMES`` also adds its octet count to the 64-bit octet counter of that
direction. Drop reason ``r`` is counter ``ICN_MIB_DROP_BASE + r``. The MIB takes one event per
cycle in round robin over its 19 sources, and a software read takes the place of an event for one
cycle.

The reassembly unit and the line ports are marked in the MIB's ``COUNT_SRC`` mask. Their events
merge repeated events of one counter, and the octet field of such an event holds the number of
events to add to any counter other than the two frame counters. A source that is not in the mask
always adds one, as before.

Each line port keeps its events in ``icn_mac_mib_queue``, and so does each port of the
reassembly unit, with 10-bit counts and every source merged. In a line port every source has an
8-bit saturating count, and receive drops are split by reason in the port so that each reason has a count of its
own. ``TX_FRAMES`` carries octets and cannot be merged, so it holds one event at a time and goes
ahead of the merged counts. A round-robin pick over the nonzero counts loads one output register
while it is empty. A drop with a reason that the port does not split off is held like
``TX_FRAMES``, and none is expected.

Event rate under a flood
~~~~~~~~~~~~~~~~~~~~~~~~

A link partner may send anything, so we size for the shortest bursts the receive path takes,
back to back. The trunk codec opens a burst on one preamble byte followed by any delimiter, and
one idle byte ends it, so a trunk can start a burst every 3 byte times (24 ns, 9.6 core cycles).
A continuation needs its fragment count byte as well, 4 byte times (12.8 cycles). On a spur the
codec needs two preamble nibbles and the two nibbles of the delimiter, and one idle nibble, so a
burst takes 5 nibbles (200 ns, 80 cycles) and a continuation 7 (112 cycles).

A burst counts at the port (a runt, ``RX_DISABLED``, an ``RX_ERROR`` delimiter without bytes, a cut
before the delimiter, or ``MM_SMD_ERROR`` for an unknown delimiter or count byte) or at the
reassembly unit, never at both. The port raises one event per burst. The reassembly unit raises at
most two at the start of an mPacket and two at its end, but the worst steady pattern is the orphan
continuation, which gives ``MM_FRAG_RX`` and ``MM_SMD_ERROR`` every 4 byte times. Two events of one
kind in one mPacket (``MM_ASS_ERROR`` at the start and at a cut end) need a frame opened by the
mPacket before, so no kind rises more than once every 3 byte times on average. Transmit events come
at most once per mPacket the port sends (84 byte times at least), and ``MM_HOLD`` at most once per
gate event, which the gate walker steps no faster than every 8 cycles, so they are far below the
receive figures.

=============================  ========================  ====================
Figure                         Trunk                     Spur
=============================  ========================  ====================
shortest burst                 3 byte times, 9.6 cycles  5 nibbles, 80 cycles
events of one port, at most    1 per 6.4 cycles          1 per 56 cycles
events of one kind, at most    1 per 9.6 cycles          1 per 80 cycles
=============================  ========================  ====================

With both trunks and all twelve spurs flooded, the line ports raise 2/6.4 + 12/56 = 0.53 events
a cycle. That is more than the reassembly unit's output register passes (0.5) and far more than
its share of the MIB when every source is busy, so without merging a pending count grows without
bound. With merging, a count only has to hold what arrives while its kind waits for its turn.

The waits, from the MIB outwards:

* MIB. Software reads are at least 4 cycles apart, so the engine takes an event in at least one
  cycle of two. A source that raises valid is taken within 2 x 19 = 38 cycles
  (``unit-mib`` measures 26 with every source busy and reads back to back).
* Reassembly. The output register loads a cycle after it is taken, so a head leaves at least
  every 40 cycles. A port's head leaves within 14 x 40 = 560 cycles, and a kind reaches the head
  within 10 such turns, about 5,610 cycles. A trunk kind gains at most 5,610 / 9.6 + 2 = 587
  events in that time, so a 10-bit count (1,023) is enough with a margin of 1.7.
* Line port. The output register also loads at least every 40 cycles. ``TX_FRAMES`` waits at
  most three loads, 120 cycles, against at least 269 cycles between two frames on a trunk. A
  merged source waits at most for the other merged sources and the ``TX_FRAMES`` events that
  come meanwhile, (14 + 3) x 40 = 680 cycles on a trunk and (20 + 1) x 40 = 840 cycles on a
  spur. That is at most 72 runts on a trunk and 12 on a spur, and a discard while the port is
  down, which comes at most once per 64-byte frame, gives 14. An 8-bit count (255) is enough.

A full count keeps its value and raises ``ev_lost``, and the bound checkers fail on it. The MIB's counters are 32 bits wide and wrap, as the interface
specification says, so a runt counter of a trunk flooded at the full rate wraps after about
100 s.

Resets and init
---------------

The core reset clears all control state, then the buffer manager, forwarding tables and counters
run their init walks. ``core_init_done``, the AND of their ``init_done`` outputs, holds the core
halves of the receive FIFOs, host injection and ``apb_pready`` until every walk has ended.

Each line FIFO has a write half and a read half, each reset by its own domain's reset. A half
that is reset holds the other half in reset through a synchronized handshake, and neither half
leaves reset until both have. A MAC whose receive FIFO goes into reset in mid-frame ends that
frame with ``ICN_RSN_RX_RESET``. A transmit FIFO in reset makes the port down, which flushes its
queues.

Transmit release
~~~~~~~~~~~~~~~~

A line port has two views of being down. ``tx_down`` holds the FCS generators and the merge
sublayer, and ``sts_port_down`` goes to the queue flush, the scheduler and ``PORT_STATUS``. Both
are high while the transmit side is cut off or disabled, while its FIFO is in reset and, on a
spur, while the watchdog drains and flushes the FIFO after a cut-off. ``icn_tx_release`` opens a
window in which the port reads up before that work is done:

* When a transmit reset ends, both views fall two core cycles after the release reaches the
  core. The FIFO still needs about eight line clocks for its handshake, and a frame taken in
  that time waits in the codec, which starts nothing while the FIFO is in reset.
* When ``PORT_REENABLE`` lifts a spur's cut-off while the watchdog is still busy, only
  ``sts_port_down`` falls. The codec cannot hold a frame here, because during the drain the FIFO
  is not in reset and anything written would be flushed. So ``sts_tx_open`` stays low and frames
  forwarded in the window wait in their queues, while a frame offered anyway is held at the
  intake with its first beat not taken. The rest of a frame that was already being dropped still
  passes and is dropped. ``PORT_STATUS`` bit 3 stays set while the flush holds the FIFO in reset.

The handshake needs the line clock, so a window lasts at most 64 nominal line clocks (10,240
core cycles on a spur, 205 on a trunk). If the FIFO or the flush is not done by then, for
example because the PHY has stopped its clock, the port reads down again until it is, and a
frame waiting in the port is dropped as ``PORT_DOWN``.

FIFO reset handshake
~~~~~~~~~~~~~~~~~~~~

The write half of ``icn_cdc_fifo`` runs every reset episode, and the read half follows it. A
reset or flush of the read half puts it in ``RD_REQ``, which the write half takes as a request
for an episode. Each episode is named by a two-bit phase, counted in the gray order 00, 01, 11,
10. The write half sends its assert and release bits with the phase through one synchronizer,
and the read half sends its state and its echo, the last phase it took, back the same way.

==============  ==============================================================================
State           Action
==============  ==============================================================================
``WR_SETTLE``   assert high for three write cycles, so the synchronizers hold only values
                sampled since the episode began. The phase is then set one step from the echo
                the read half shows, and never to our own phase.
``WR_ACK``      wait for ``RD_ACK`` with this phase as the echo. Start again if the read half
                runs with it, because it left on an older release.
``WR_RELEASE``  clear the write pointer, send the release, and wait for ``RD_EXIT`` or
                ``RD_RUN`` with this echo and a read pointer of zero
``WR_RUN``      run until a flush or any read state or echo other than ``RD_EXIT`` or ``RD_RUN``
                with this phase
``RD_REQ``      in reset. Take a new phase while assert is high, and acknowledge once the phase
                seen is the echo.
``RD_ACK``      clear the read pointer, take a new phase seen under assert, and leave once a
                release with the echo is seen, the write pointer is zero and no flush is asserted
``RD_EXIT``     one cycle on the way to ``RD_RUN``
``RD_RUN``      run until a flush, or an assert with a phase other than the echo
==============  ==============================================================================

An acknowledge counts only when it echoes the phase of the present episode, and the read half
leaves only on a release that names its echo. Every flop of the handshake has an asynchronous
reset, and both halves reset their phase and echo to 00, so after a reset neither half knows
which phases are still on their way. Three rules keep an old message from being taken as a
new one. The write half never picks the echo it sees, so the read half must take the new phase
from a request of this episode before its acknowledge counts. A release is a code of its own,
apart from the run code that follows it, so a read half that acknowledged late cannot leave on
a write half that already runs, and a read half that runs ignores an assert with its own echo.
Last, after a reset of the write half its old phase can still sit in the two stages of the read
synchronizer, and the read half may take it after the new phase was picked. The write half
therefore pings the read half (a bit it toggles whenever the pong, the read half's copy of it,
comes back) and releases only after it has seen the pong change twice, because the read half
has then had two edges since the reset and has acted on both old samples.

For example, the write half asks for phase 01 and is reset before a slow read half has taken
it. The read synchronizer still holds that assert, and after its settle the write half sees the
echo 00 and picks 01 again. The read half then acknowledges 01 from the old sample, which is
harmless here because the write half has been in reset all along, but the write half cannot
tell which old samples the read half will still act on until it has seen two pongs.

A write half that sees an acknowledge, a release or a run that is no longer current starts a
new episode, and a short extra episode costs a few cycles of both clocks. The pings add about
one write cycle to a reset of the write half, and nothing to a reset of the read half or a
flush. The read half's state changes one bit at a time, apart from a reset, and a phase taken
on the move from ``RD_RUN`` to ``RD_REQ`` changes together with it. The echo moves one bit when
it takes a phase that was picked against it.

The pointers and the storage have no reset. An asynchronous jump of a pointer to zero would
reach the other half while it still runs, so the handshake clears each pointer instead. The read
pointer is cleared in ``RD_ACK``, and the write pointer on the edge that sends the release, so
the read half never sees the release ahead of the cleared pointer. A four-state simulation that
starts every flop unknown therefore leaves the first reset with every pointer and flag known.

Timestamps
----------

Every line port timestamps its delimiters where they cross its line FIFOs, and ``icn_ts``
(region 9) keeps the results for the host port. The capture needs to know in which core cycle
an entry became visible, so ``icn_cdc_fifo`` reports its own pointer and, a cycle late, each
move of the other half's synchronized pointer:

==================  =========  =============================================================
Signal              Half       Meaning
==================  =========  =============================================================
``wr_ptr``          write      binary pointer of the entry the next push takes
``wr_vis_valid``    write      the synchronized read pointer moved in the previous cycle
``wr_vis_ptr``      write      that pointer, so pops below it have been seen
``rd_ptr``          read       binary pointer of the entry the next pop takes
``rd_vis_valid``    read       the synchronized write pointer moved in the previous cycle
``rd_vis_ptr``      read       that pointer, so entries below it are visible
==================  =========  =============================================================

The time bus also carries ``ptp_time_frac``, the top 16 bits of the fraction that belongs to the
nanoseconds on the bus, so a capture is exact to 2^-16 ns.

Capture and compensation
~~~~~~~~~~~~~~~~~~~~~~~~

``icn_ts_port`` sits in each spur and trunk port. On receive, ``icn_ts_rx_capture`` follows the
entries in the port's entry register with the codec's preamble rules. The port pops every entry
in the cycle it becomes visible, so the entry register and ``rd_vis_valid`` always name the same
entry, which a bound assertion checks. When that entry completes an SFD or SMD-S, the time bus is
latched with the kind (express or start fragment). On transmit, ``icn_ts_tx_capture`` parses the
codec's writes into the FIFO, assembling bytes lane by lane, notes ``wr_ptr`` of the entry that
completes an SFD or SMD-S, and latches the time bus when ``wr_vis_ptr`` passes it. SMD-C, SMD-V
and SMD-R are parsed but not stamped. The transmit kind comes from the MAC that started the
mPacket (``tx_pmac`` of the merge sublayer), not from the delimiter byte. A frame that is already
in the pMAC's intake when preemption stops being active goes out with an SFD, and it must still
pair with the lookup of the preemptable path, so it is stamped as a start fragment.

The pointer moves one line clock after the receive timestamp point (the input register, then
the FIFO write) and one line clock before the transmit one (the pop, then the PHY's sampling
edge). The synchronizer's first stage takes the change at the first core edge after it, up to
2.5 ns later, and the capture register is loaded from the bus two cycles after that edge, so the
captured time is 5 to 7.5 ns after the pointer moved. ``icn_ts_adjust`` therefore forms, from
each latency register:

==========  ====================================================================
Direction   Adjustment added to the captured time
==========  ====================================================================
receive     0.5 ns - 6.25 ns - line clock period - ``RX_PHY_LATENCY``
transmit    0.5 ns - 6.25 ns + line clock period + ``TX_PHY_LATENCY``
==========  ====================================================================

The half nanosecond turns the final cut to whole nanoseconds into rounding. The line clock
period is the nominal 400 ns or 8 ns, and 100 ppm of it is 0.04 ns. ``icn_ts_comp`` adds the
adjustment in three stages: the fraction and its carry, then three 32-bit sums of the
nanoseconds (plain, less 10^9, plus 10^9) beside the seconds moved by one in 24-bit halves, then
a pick by the signs. The error budget is half a core cycle of synchronizer phase, the
metastability window of the first stage and half a nanosecond of rounding, about 1.8 ns in
all. The pointer's path into the first stage counts as zero here, and the SDC holds it to 500 ps
of the 0.7 ns left (synthesis and layout document, "Timing exceptions"). A first stage that
resolves late after a change far from its edge would add a whole cycle, which a real flop does
not do.

``icn_ts_port`` reports, per port:

==================  =====  =====================================================
Signal              Width  Meaning
==================  =====  =====================================================
``rx_ts_cap``       1      a receive delimiter was captured, with its kind
``rx_ts_valid``     1      its timestamp, three cycles later, with the kind
``rx_ts_sec``       48     seconds, held until the next timestamp
``rx_ts_ns``        30     nanoseconds, held likewise
``tx_ts_valid``     1      a transmit timestamp, with the kind
``tx_ts_pending``   1      a transmit delimiter is between the FIFO and the output
==================  =====  =====================================================

The same names with ``_kind``, ``_sec`` and ``_ns`` exist on the transmit side. Kind 0 is
express and 1 a start fragment.

Host timestamps
~~~~~~~~~~~~~~~

``icn_ts_rx_store`` keeps each port's newest timestamp of each kind. A capture clears it until the
compensated value arrives three cycles later. Each writer reports the head cell it takes with a
frame's first byte (``head_valid``, ``head_cell``), and the store writes the timestamp of the
writer's port and kind (express for client ``p``, start fragment for client ``15 + p``) into a
2,048 by 78-bit single-port RAM under that cell, waiting if the timestamp is not there yet. The
next delimiter of the same kind comes at least a minimum frame later, long after the write. When
the host port takes the first byte of a frame for extraction, the head cell that its reader
reports with ``tx_first`` reads the RAM, and the result is shown while the frame is ready. A read
wins over a write, which then waits a cycle.

``icn_ts_tx_track`` handles transmit requests. The host port reports the request bit of each
injected frame with its first byte, and the host writer's head cell of that frame fills one of
four slots with the cell and the frame's tag. A slot is cleared when the allocator hands its
cell out again, so it can only match copies of its own frame. Every port looks up the head cell
of each frame its MAC takes on a path, and the next timestamp of that path's kind belongs to that
frame: the MAC takes no new frame on a path until the previous frame's delimiter is sent. The
other path can take a frame in the meantime. The express intake, for example, takes the first
bytes of the next express frame while a preemptable fragment is going out, and can do so before
that fragment's SMD-S has its timestamp. The bound checker therefore allows a frame to be taken
while the port has a delimiter pending, as long as that delimiter's timestamp is of the other
kind. A hit queues the port's timestamp, port number and tag for the 16-entry FIFO, one port a
cycle in round robin. The port's timestamp output holds still until its next delimiter, so only
the tag waits in the queue.

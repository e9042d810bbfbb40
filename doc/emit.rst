cro_emit
========

``cro_emit`` delivers payload to the two scanner lanes. One instance holds both lanes, the drain
slots of each lane and the context cache that the lanes share. Each lane takes the realigned
cut-through payload of its own port from the ring read-out and the stored data of its drains from
DRAM, frames both into bursts of one direction and starts each burst with the direction's saved
scanner context (context mode) or with the last bytes delivered on the direction (replay mode).
Contexts and replay bytes live in one 64-byte slot per direction in DRAM, behind a 256-entry
write-through cache.

Ports
-----

=================  ===========================  ==============================================
Port               Type                         Use
=================  ===========================  ==============================================
clk, rst_n         logic                        Clock and synchronous active-low reset
cfg                ``cfg_t``                    replay_mode, replay_length, quantum_bytes,
                                                base_context, base_block_pool, base_link_table
cut[2]             ``cro_pay_if.sink``          Cut-through payload of port l, packed from
                                                byte 0, ``pay_meta_t`` on every beat
notice[2]          ``cro_notice_if.lane``       One pulse per cut-through verdict, ahead of
                                                its payload
drain[2]           ``cro_drain_if.lane``        Ready-list pops, extensions and finishes from
                                                ``cro_seg``
scan[2]            ``cro_axis_if.source``       Scanner lane, tuser ``scan_user_t``
ctx[2]             ``cro_axis_if.sink``         Context returns, tuser ``ctx_user_t``
done[2]            ``cro_req_if.source``        Drain-done reports, ``SOURCE_DRAIN``
drain_rd[2]        ``cro_mem_rd_if.client``     Leaf and block reads of lane l, clients
                                                ``CLIENT_DRAIN0`` and ``CLIENT_DRAIN1``
drain_free[2]      ``cro_free_if.source``       Blocks and leaf nodes freed by lane l's drains
mem_rd, mem_wr     ``cro_mem_rd_if.client``,    Context slots, client ``CLIENT_CONTEXT``
                   ``cro_mem_wr_if.client``
event_out          ``cro_event_if.source``      Never valid, no emit condition is an event
stat               ``cro_stat_if.source``       Counter increments, see `Statistics`_
=================  ===========================  ==============================================

Lane data path
--------------

A lane is built from the lane FIFO, a head register, a notice queue, the side queues, the drain
unit, the burst former and the output register.

The lane FIFO holds 128 beats of payload with their metadata (``cro_fifo`` over a
``cro_ram_1r1w``). A beat is queued without its keep, which is rebuilt from the packet length at
the FIFO output because cut-through payload is packed from byte 0. Its output feeds a one-beat head register, so the beat after the head is
visible at the FIFO output. The burst former uses that beat to decide whether a burst continues
and to claim the next packet's burst early.

Every notice is queued in order (256 entries, the size of a port's slot table) and popped when the
first beat of its packet leaves the head register. Each notice is also handed to the context cache,
which allocates the direction's entry and starts its slot read (see `Context cache`_). The entry
is held for the notice until its packet leaves the head.

A packet at the head waits until the cache has taken its notice. The lane then looks up the
packet's direction in the cache and does one of the following:

1. If a side queue is bound to the direction, the packet joins it.
2. If the direction's entry is present and neither being filled nor pinned, the packet is a
   candidate for a new burst and waits for the burst former.
3. If the entry is pinned by an earlier burst whose context has not yet returned, the packet steps
   aside into a free side queue, which is then bound to the direction. With no free side queue the
   head waits.
4. Otherwise the entry is being filled, and the packet waits at the head for the slot read. Later
   packets of the lane wait behind it, so cut-through payload leaves in lane order apart from the
   side queues.

The burst former starts a burst by claiming the direction's cache entry. The claim reads the slot
data, pins the entry and returns the data one cycle later. The header beat is formed from the
returned data and loaded into the output register in that same cycle, unless the scanner still
holds the previous beat, in which case it waits in a header register. The packet's beats follow
from the head register, from a side queue or from the drain unit. A cut-through packet on a cached
flow needs about six cycles from its first beat on ``cut`` to its first data beat on ``scan``.

When a burst fed from the head register ends and the next packet is already at the FIFO output,
belongs to another direction, has its notice taken and its entry ready, and no side queue or drain
is waiting, that packet is claimed in the cycle of the last beat. Its header follows the last beat
directly, so a train of one-beat packets of different directions costs two output cycles per
packet. Otherwise the burst former returns to idle and the head, the side queues and the drain unit
take turns at the claim. After each claim the next turn goes to the source after the one granted.

Bursts
------

Every burst belongs to one direction and ends with tlast. At the last beat of each packet (a drain
beat counts as a packet of its own) the burst continues when all of the following hold:

* the next data of the same direction is already queued behind it, that is at the FIFO output for a
  burst from the head register, in the same side queue for a burst from a side queue, or issued to
  DRAM by the same drain slot for a drain burst;
* the packet does not carry end_of_stream or abort;
* no other source of the lane is waiting, or the data bytes of the burst, this packet included,
  are still fewer than ``cfg.quantum_bytes``.

For a burst from the head or a side queue the other source is a waiting drain beat. For a drain
burst it is a cut-through candidate at the head or in a side queue, or another eligible drain slot.
An uncontested burst has no
length limit and runs on for as long as its source keeps it supplied. A contested burst ends with
the packet or drain beat in which it reaches the quantum. When another source starts to wait after
the burst has passed the quantum, the burst ends with the packet or beat in progress. A burst is
never split inside a cut-through packet.

================  ==========================================================================
tuser field       Data beats
================  ==========================================================================
flow_id, dir      From ``pay_meta_t``, or from the drain slot
offset            Packet offset plus the bytes already sent of the packet, or the stream
                  offset of the drain beat's first byte
gap               ``pay_meta_t.gap`` on the first beat of the packet, or the drain's gap on its
                  first beat, otherwise 0
kind              ``BEAT_DATA``
fresh             0
end_of_stream     ``pay_meta_t.end_of_stream`` on the last beat of the packet, or the drain's
                  flag on the beat that reaches its stop, with tlast
abort             The same for abort
================  ==========================================================================

A packet of length 0 (one beat, keep 0, last 1) is sent as a data beat with tkeep 0. It is
expected only when it carries end_of_stream or abort. A drain sends such a beat when its stream
ends at a stop whose bytes were already delivered.

Context mode
~~~~~~~~~~~~

With ``cfg.replay_mode`` = 0 every burst starts with one ``BEAT_CONTEXT`` beat. tkeep is all ones
and offset is that of the first data byte. tdata is the direction's slot, or zero with fresh set
when the slot is empty (see `Slot contents`_).

The claim pins the entry and places the entry index in the lane's return queue (32 entries). A
burst can start only while the return queue has room. Each beat accepted on ``ctx`` is paired with
the oldest queued index and written into that entry, which releases the pin and writes the slot
through to DRAM. ``ctx`` tuser is not checked. A return that arrives while no burst is queued is
accepted and dropped. Returns pass through a two-beat buffer, so ``ctx.tready`` never depends on
``scan.tready``.

A packet whose direction is pinned steps aside, so later directions pass it. When its return has
arrived the side queue starts a new burst with the returned context. Because every later packet of
the direction joins the same side queue, packets of one direction never reorder.

Replay mode
~~~~~~~~~~~

With ``cfg.replay_mode`` = 1 a burst starts with one ``BEAT_REPLAY`` beat holding the last r
delivered bytes of the direction, packed from byte 0, with offset equal to the first data offset
minus r. r is the smaller of ``cfg.replay_length`` (values above 64 count as 64) and the number of
replay-mode bytes delivered on the direction since the stream start, the last gap or the last
change of ``cfg.replay_mode``. The beat is left out when r is 0, which includes every burst whose
first data beat carries gap. No context return is expected. The lane keeps the last 64 delivered
bytes of the burst in a shift register and writes them, with their count, into the entry when the
burst ends. The count grows by the bytes of every data beat and saturates at 64, so r does not
depend on where the beat boundaries fall. A replay-mode burst ends only after the write-back of the
lane's previous burst has been taken by the cache.

The count is held in the cache tag only. An entry fetched from DRAM has no count, and the lane
then takes the smaller of 64 and the first data offset. This is exact unless the direction had a
gap or a mode change within its last 64 bytes before the entry was evicted.

Slot contents
~~~~~~~~~~~~~

Whether a burst finds data in its direction's slot is decided by the cache tag whenever the
direction's entry is present. The slot is empty when any of the following holds:

* the entry has not been written since it was allocated empty;
* the entry holds data of the other mode;
* ``cfg.replay_mode`` has changed since the entry was written, also when the direction had no
  burst in the other mode;
* the entry belongs to another generation of the handle.

The slot flag of a notice (``ctx_valid``) and of a drain (``drain_t.ctx_valid``) is read only when
the direction's entry is absent. It then tells the cache that the slot in DRAM may hold data of
this flow in the current mode. With the flag set the entry is filled from DRAM and counts as
holding data of the current mode. With the flag clear no read is made and the entry is empty.
Because the flag is decided at the verdict, a packet decided before a mode change and sent after
it does not lose the history that the tag holds.

Mode changes
~~~~~~~~~~~~

``cfg.replay_mode`` and ``cfg.replay_length`` are sampled when a burst is claimed, so a change
applies from each direction's next burst and a burst in progress finishes in its old mode. A change
of ``cfg.replay_mode`` marks every cache entry empty in the cycle after it. A return or replay
write-back of a burst claimed before the change is still written, and the mode recorded with it
keeps it empty for bursts of the new mode.

Side queues
-----------

Each lane has four side queues of 16 beats. They share one ``cro_ram_1r1w`` of 64 beats, each in its
own region, with two beats of each queue staged in front of it. The RAM gives one read a cycle,
first to the queue a burst is reading, so a burst from a side queue takes a beat every cycle. A side
queue is bound to one direction while it holds beats, while a burst reads from it, or while a packet
is being moved into it. Only packets whose direction waits for a context return step aside. A full
side queue stops the head register, so the lane FIFO and then ``cut.ready`` take up the
backpressure.

A side queue remembers the cache entry it waits for. The entry index is taken from the head
lookup when the queue is bound and from the cache when a claim of the queue is refused. A side
queue with a known entry is a candidate only while that entry is ready, and one whose entry is
unknown is always a candidate. The burst former tries the candidates round robin. A claim that
finds no entry for the direction starts an allocation, so a side queue whose entry was evicted
after its return still gets its slot.

Drain slots
-----------

Each lane has 16 drain slots, a leaf store, a fetch engine, a read ring and a piece queue
(``cro_emit_drain``, ``cro_emit_leaf``, ``cro_emit_fetch``, ``cro_emit_ring``). A free slot pops
the lane's ready list and keeps the drain's direction, stop, flags, gap length and position (leaf,
entry word, bytes of the entry already read, next sequence number). ``drain_t.entry`` names the
leaf word of the first entry, 1 to 31.

A slot may start only when the lane has delivered at least ``cut_count`` cut-through packets
(compared as 32-bit serial numbers) and no side queue is bound to its direction. The count is
checked for every slot each cycle, and the side queues for the slot that the fetch engine is
offered next.

Leaf store
~~~~~~~~~~

Leaves are read ahead of the turns into a store of eight 256-byte buffers (``LEAF_BUFFERS``, one
``cro_ram_1r1w`` of 32 beats). Each slot owns a queue of up to three buffers in chain order, the
first holding the leaf under the slot's position. One slot is looked at per cycle in turn, and a
slot that has bytes to fetch and no buffer gets one for its current leaf while at least two
buffers are free. A slot whose last queued leaf has arrived with a next pointer gets a buffer for
that next leaf, again while two are free. The slot in a turn may take the last free buffer, so a
single direction has its next two leaves in flight while it reads the first.

The read of the next leaf is chained in the cycle after the header beat of the one before it
arrives, for any slot whose queue has room, whether or not that slot holds a turn. A new buffer
whose read can be sent at once goes straight to reading, and the request drives the read port
from the leaf store's own register, so the next leaf reaches ``cro_mem`` two cycles after the
header. The leaves of one chain are still read one after the other, because only a header names
the next leaf.

A leaf read takes the slot's stop at the time it is sent as the buffer's limit, because entries
past the published stop may still be written. A slot that reaches its stop, or that is finished,
lets its buffers go. A buffer whose read is still in flight is freed when the read returns, so a
late response never lands in a buffer that has been given to another slot.

Fetch engine
~~~~~~~~~~~~

The fetch engine serves one slot at a time, a turn, and takes the eligible slots round robin.
A slot is eligible only when its current leaf is in the store, or when it has no bytes to fetch
and only checks its stop. A turn reads its entries from the store one 512-bit beat at a time and
issues one block read per cycle for the entries from the slot's position. Each read covers only
the beats of the block that hold bytes to deliver, at most up to the stop.

A turn ends when it reaches its stop, or with the block read in which it reaches
``cfg.quantum_bytes`` bytes while another slot is eligible. At the end of a leaf the turn moves into
the slot's next leaf when that leaf is in the store, and otherwise hands the slot back, with its
position at the next leaf, until the leaf arrives. A leaf is used only up to its limit. When a turn
reaches the limit and the slot's stop has moved on through an extension, the leaf is read again
and the turn continues.

Every block read and every stream end is queued as a piece, in issue order (128 entries). Read
data lands in the ring (128 beats, ``cro_ram_1r1w``) at the position its tag names, because
responses of different reads can return in any order. Ring space is taken when a read is issued
and returned as the lane reads each beat, so the ring never overflows and the DRAM response never
waits. Leaf reads are tagged with the top eighth of the tag space and the buffer number, and go to
the leaf store. A waiting leaf read goes ahead of block reads at the read port, and no block read
is issued while it waits.

The ring is read in piece order. Each DRAM beat becomes one scanner data beat, shifted to byte 0,
so a drain beat carries 1 to 64 bytes. Two output entries after the ring hold the beats the lane
takes next.

Frees
~~~~~

A block is freed when its last beat has been read from the ring, except the block holding the byte
before the stop, which the slot keeps. When an extension makes a kept block a non-tail block, the
block is freed by the read that covers its new bytes, or, when it gains none, by a piece placed
behind its earlier read. A leaf is freed when its slot moves to the next leaf. The slot frees its
kept block and its current leaf on finish, and only then becomes free. Block frees come first at
the free port, then leaf frees, then finishes.

Done, extend and finish
~~~~~~~~~~~~~~~~~~~~~~~

When every piece up to the stop has been delivered, the slot sends a drain-done report with the
stop as ``seq`` and ``drain_done_t`` in ``detail``, and waits. ``drain_done_t`` holds the drain's
segment array (bits 17:0), the end_of_stream and abort flags the slot holds for that stop (bits 18
and 19) and ``leafless`` (bit 20). An extension that arrives at any time sets the new stop and
flags, and a slot that had reached its old stop returns to the fetch engine. A report sent before
the extension differs from it in the stop or the flags and is then ignored by ``cro_seg``, and the
slot reports again. A finish frees the kept block and the tail leaf.

A drain with ``entry`` 0 has no leaf. ``cro_seg`` sends one to end a stream that has nothing
buffered, with start equal to stop and abort set. Its turn reads nothing and queues only the end
piece, so the lane sends one empty data beat with abort. Its report has ``leafless`` set, and its
finish frees no leaf.

The stream end is sent with the data. When the drain or an extension carries end_of_stream or
abort, the beat that reaches the stop carries the flag and tlast. When the stop's bytes were
delivered before the flag arrived, the slot sends an empty data beat with the flag.

Reads in flight
~~~~~~~~~~~~~~~

The lane takes one beat per cycle, and a full block is four beats, so one direction at the lane
rate needs a block read every four cycles. At the 120-cycle DRAM latency of the test model a ring
beat is held for about 132 cycles, from the issue of its read to its read-out, so the 128-beat
ring keeps about 32 block reads in flight and bounds one direction at about 0.97 of the lane rate.
A leaf gives up to 124 beats, and the next leaf arrives about 130 cycles after the header of the
one before it, so the leaf chain bounds one direction at about 0.95 of the lane rate when every
entry is a full block.

At the top level the ring is not the only limit. After the gap at the end of a leaf the ring has
room for most of the next leaf, and its block reads are issued one a cycle. They fall due much
faster than the client's response path returns them (one beat a cycle), and ``cro_mem`` and the
DRAM may return due reads in any order. The ring is read in order, so the lane waits for the head
block while later blocks arrive. Reads issued no faster than the lane takes the beats would avoid
that wait but are not built.

The table below breaks down the drain of
``dv/tests/top/test_top.py::test_scattered_pool_single_connection`` (``CRO_PROBE=1``, which records
the drain path of lane 0 in ``drain_probe.tsv`` of the results folder). The span runs from the
fill packet's first beat at the scanner to the last drain beat. The drain client's requests never
waited at ``cro_mem`` in that run.

=============================================  ====================  =====================
Part of the span                                Leaf read at header   Leaf read on the turn
=============================================  ====================  =====================
Fill packet's first beat to first drain beat    271 cycles            264 cycles
Drain beats                                     1,200                 1,200
Drain cycles without a beat, head block late    90                    119
Drain cycles without a beat, other              28                    26
Leaf reads, header to next header               127 to 132 cycles     130 to 141 cycles
Whole span                                      1,589 cycles          1,609 cycles
=============================================  ====================  =====================

A one-block drain holds its slot for a leaf read, a block read, the lane and the drain-done and
finish exchange with ``cro_seg``, about 300 cycles at this latency, so 16 slots start a drain
about every 20 cycles on each lane.

Context cache
-------------

The cache has 32 sets of eight ways. The set of a direction is the XOR of the 5-bit fields of its
handle and the direction bit. The 512-bit data array is split in two banks of 128 words by the low
way bit, each a ``cro_ram_1r1w``, and the tags are flops.

==============  =====  ========================================================================
Tag field       Bits   Meaning
==============  =====  ========================================================================
valid           1      The entry holds a direction
filling         1      A slot read is outstanding
busy            1      Pinned by a claimed burst until its return or replay write
has_data        1      The data is a saved context or replay history
mode            1      Mode in which the data was written
count_known     1      The replay count is valid
count           7      Replay bytes held, 0 to 64
handle, dir     23     The direction
gen             10     Generation of the last claim or allocation
==============  =====  ========================================================================

Each entry also counts the notices that hold it, up to 512.

Allocations come from the notices, through one queue per lane as deep as the notice queue, and
from claims that find no entry. One is handled per cycle, and the sources take turns. An allocation
that finds the direction present takes a hold on it. Otherwise it takes a free way, else the way
named by the set's victim pointer, else another way, and only an entry that is neither busy, nor
filling, nor held is evicted. A notice whose set has no such way is parked, one per lane, and the
notices behind it go on. A second notice that finds no way waits at the head of its queue, and the
lane head waits for a parked notice. A claim that finds no way is dropped and the lane claims again
later. A new entry with the slot flag set is marked filling and its slot is read. One with the
flag clear is ready at once and empty.

Each bank serves one claim per cycle, so both lanes claim in one cycle when their entries lie in
different banks. Each bank also takes one write per cycle. A fill always wins, because the DRAM
response has no ready, and an update (context return or replay write-back) takes a bank that has
no fill, the lanes alternating when both want the same bank.

Slots in DRAM
~~~~~~~~~~~~~

The slot of handle h and direction d is at ``cfg.base_context + (2h + d) x 64``. Every update is
written through to its slot, through one write queue per bank (eight entries each), so an eviction
needs no write-back. Slot reads wait in an eight-entry queue until every write queued before them
has been accepted by ``cro_mem``, which then orders the read behind the write of the same block. A
direction that is evicted and fetched again therefore reads its last write. Reads are single beats
(``req_beats`` = 0) tagged with the cache index. Writes use all 64 strobes and ask for no
acknowledgement.

With a notice every 2.6 cycles on each lane and a slot read of about 125 cycles, up to about 48
reads per lane are in flight, each holding its entry. Up to about 100 of the 256 entries are then
held, and the eight ways keep a set with every way held rare.

Statistics
----------

``stat`` carries ten counters. Each increment appears two cycles after the beat or claim it
counts.

=====  ===========================  ===========================================================
Index  Name                         Amount
=====  ===========================  ===========================================================
0, 1   Cut-through bytes, lane 0/1  Bytes of each cut-through data beat sent
2, 3   Delivered bytes, lane 0/1    Bytes of each data beat sent, cut-through and drain
4, 5   Bursts, lane 0/1             1 per burst claimed
6, 7   Context misses, lane 0/1     1 per cut-through packet that waited at the lane head for
                                    its slot read
8, 9   Gap bytes, lane 0/1          Bytes skipped by the gap of each drain, from
                                    ``drain_t.gap_bytes``
=====  ===========================  ===========================================================

The skipped bytes of a gap are owed from the drain's first beat and paid out at up to 65,535 a
cycle, so a gap of n bytes is counted within n / 65,535 + 2 cycles. The debt is held in 40 bits
per lane and saturates. Cut-through payload carries a gap only when its direction skipped bytes
while it had no segment array (the flow record keeps that marker), and ``pay_meta_t`` has no field
for a gap length. A cut-through beat with gap set is passed on and counts no bytes.

On-chip memory
--------------

The arrays below are built with ``CRO_RAM_MACROS`` as ``syn/synth.sh`` elaborates them, counted
from the ``stat`` output of that elaboration. A tile of ``fakeregfile_32x46`` holds 1,472 bits, one
of ``fakeregfile_64x64`` 4,096 bits and one of ``fakeregfile_128x64`` 8,192 bits. The lane FIFO
and the side queues store no keep, because cut-through payload is packed from byte 0, and rebuild
it from the packet length.

==========================  ======  =============================  ==========
Array                       Count   Tiles each                     Bits
==========================  ======  =============================  ==========
Lane FIFO, 128 x 603        2       10 of 128x64                   163,840
Side queues, 64 x 604       2       10 of 64x64                    81,920
Read ring, 128 x 512        2       8 of 128x64                    131,072
Piece queue, 128 x 81       2       8 of 32x46                     23,552
Leaf store, 32 x 512        2       12 of 32x46                    35,328
Context data, 128 x 512     2       8 of 128x64                    131,072
Slot write queues           2       12 of 32x46                    35,328
Prefetch queues, 256        2       8 of 32x46                     23,552
Total                                                              625,664
==========================  ======  =============================  ==========

The same elaboration of the design before the leaf store, the shared side-queue RAM and the
keep-free queues gave 697,856 bits, with 176,640 in the lane FIFOs and 176,640 in eight side-queue
RAMs. Arrays of 4,096 bits or less stay in flops: the tags and notice counts of the cache, the
notice queues, the return queues, the staged side-queue beats and the slot tables.

Reset
-----

All control state is reset synchronously. ``cut.ready``, ``ctx.tready`` and ``drain.pop_ready``
are low, and ``scan.tvalid``, ``done.valid``, ``drain_free.valid`` and every read and write request
are gated low while ``rst_n`` is low. Contexts not yet returned, the cache contents, the drain
slots and their data are lost. Reads in flight are abandoned together with ``cro_mem``, which is
reset with the block.

Results
-------

The figures below were measured with the unit testbench (``dv/tests/unit/emit/test_emit.py::
test_emit``), with the default quantum of 1,024 bytes, a return latency of 20 cycles, a DRAM latency
of 120 cycles and a scanner that is always ready, unless a row says otherwise. The line-rate cases
offer frames at 100 Gb/s on both lanes over 1,024 directions, most of which miss the cache. A case
passes when the traffic is taken within 5% plus 300 cycles of its span and ``cut`` never stalls.

==================  ===========  ==============  ============  ==============  ==============
Frames              Mode         Offered cycles  Taken cycles  Stalls on cut   Case
==================  ===========  ==============  ============  ==============  ==============
65 to 1,518 B       context      17,765          17,908        0 and 0         directions_1024
65 to 200 B         context      2,440           2,584         0 and 0         directions_1024
                                                                               _short_frames
65 B                context      2,190           2,367         0 and 0         directions_1024
                                                                               _65_byte_frames
65 B                replay       2,026           2,155         0 and 0         directions_1024
                                                                               _65_byte_frames
65 to 200 B         replay       2,350           2,475         0 and 0         directions_1024
                                                                               _65_byte_frames
==================  ===========  ==============  ============  ==============  ==============

Trains of 300 frames of one direction (``single_direction_trains``) pass without a stall on
``cut`` for 65-byte and 600-byte frames at return latencies of 20 and 100 cycles.

=====================================================  ======================  ===============
Drain figure                                           Measured                Case
=====================================================  ======================  ===============
One direction, 64 KiB, consecutive blocks              0.975 of lane rate      drain_single
One direction, 64 KiB, scattered blocks                0.975 of lane rate      drain_single
The same, DRAM returning due reads in any order        0.852 of lane rate      drain_single
One direction, 1 MiB, scattered blocks                 0.969 of lane rate      drain_single
One-block drains of 11 bytes, 200 per lane, queued     20.1 million a second   drain_start_rate
together, new directions                               per lane
Largest contested drain burst, four 32 KiB drains      1,024 bytes (quantum    drain_quantum
of one lane                                            1,024), 3,072 bytes     _rotation
                                                       (quantum 3,000)
Worst in-order latency during a 1 MiB drain, 16        45 cycles (mean 10.3)   drain_rotation
directions at a quarter of line rate
First beat of a short drain popped during a 1 MiB      321 to 402 cycles       drain_rotation
drain, after its pop
=====================================================  ======================  ===============

The DRAM model returns due reads oldest first unless a row says otherwise. A drain case passes when
its data is taken within 5% plus 300 cycles of one beat per cycle. The start-rate case passes at
14.7 million drains a second per lane, the rate needed at 10% out of order with 65-byte frames, and
counts the cycles from the first to the last drain beat of each lane. With reads returned in any
order a read that returns late holds up the ring, while the response path carries no more than one
beat per cycle, so those cycles are not made up.

Limits
------

The following limits apply:

* The notice of a packet must arrive no later than the payload's first beat. The notice queue
  holds 256 notices and has no backpressure.
* A packet whose entry misses waits at the lane head for about the DRAM latency after its notice,
  and the packets behind it wait too. The lane FIFO covers this at line rate, but a cached flow
  behind a miss sees the miss's latency.
* In context mode the bursts of one direction follow each other with a context round trip in
  between. A contested direction gets about ``cfg.quantum_bytes`` bytes plus one packet per round
  trip, so a direction of 600-byte frames needs a quantum of about 1.3 KB at a return latency of 20
  cycles and about 5.5 KB at 100 cycles to keep line rate.
* A drain's claim finds its direction's entry absent when the direction has had no cut-through
  packet in the cache's recent past. With the slot flag set the claim waits for the slot read, about
  the DRAM latency, and the drain beats behind it wait too, because the ring is read in order.
* One direction drains at about 0.97 of the lane rate at a 120-cycle DRAM latency in the lane
  alone, the bound of the 128-beat ring, and at about 0.76 beats per cycle at the top level from a
  scattered pool (`Reads in flight`_). The top-level figure misses the tolerance of the drain cases
  in `Results`_, which allows 1,562 cycles for its 1,202 beats.
* A slot read back from DRAM after a change of ``cfg.replay_mode`` and back, with no burst of the
  direction in between, is taken as current when its slot flag is set, because the 64-byte slot
  has no room for the mode or the replay count.
* Every context return and replay write-back is a 64-byte DRAM write.

Checks
------

The bound checkers ``cro_emit_chk`` (per lane), ``cro_emit_cache_chk``, ``cro_emit_drain_chk``,
``cro_emit_fetch_chk``, ``cro_emit_leaf_chk`` and ``cro_emit_ring_chk`` assert AXI4-Stream stability
on ``scan``, stability of the done, free and drain read requests, ready and valid low in reset, the
bounds of the lane FIFO, notice queue, return queue, piece queue and output entries, header beats
first and never last, full tkeep on context beats, end_of_stream and abort only with tlast, the
burst continuation and quantum rules of `Bursts`_, at most one context return per context-mode
burst, offset order of the data of every direction, fills and updates only on entries that expect
them, one claim and one write per bank per cycle, no eviction of a held entry, no ring write over an
unread beat, ring space never above the ring's 128 beats and block reads issued only within it, no
block read while a leaf read waits, drain reads inside one block, one slot per direction, at most
one slot named by an extension or finish, leaf data only into a buffer that sent a read, queued leaf
buffers live, owned by their slot and named once, and no buffer held by a slot with nothing to
fetch.

cro_emit
========

``cro_emit`` delivers cut-through payload to the two scanner lanes. One instance holds both lanes
and the context cache that they share. Each lane takes the realigned payload of its own port from
the ring read-out, frames it into bursts of one direction and starts each burst with the
direction's saved scanner context (context mode) or with the last bytes delivered on the direction
(replay mode). Contexts and replay bytes live in one 64-byte slot per direction in DRAM, behind a
256-entry write-back cache. Drain slots, which deliver stored data from ``cro_seg``, are not built
yet. The drain ports are present, ``pop_ready`` is held low and no drain-done report is raised.

Ports
-----

=================  ===========================  ==============================================
Port               Type                         Use
=================  ===========================  ==============================================
clk, rst_n         logic                        Clock and synchronous active-low reset
cfg                ``cfg_t``                    replay_mode, replay_length, quantum_bytes,
                                                base_context
cut[2]             ``cro_pay_if.sink``          Cut-through payload of port l, packed from
                                                byte 0, ``pay_meta_t`` on every beat
notice[2]          ``cro_notice_if.lane``       One pulse per cut-through verdict, ahead of
                                                its payload
drain[2]           ``cro_drain_if.lane``        Ready-list pops from ``cro_seg`` (unused)
scan[2]            ``cro_axis_if.source``       Scanner lane, tuser ``scan_user_t``
ctx[2]             ``cro_axis_if.sink``         Context returns, tuser ``ctx_user_t``
done[2]            ``cro_req_if.source``        Drain-done reports (never valid yet)
mem_rd, mem_wr     ``cro_mem_rd_if.client``,    Context slots, client ``CLIENT_CONTEXT``
                   ``cro_mem_wr_if.client``
event_out          ``cro_event_if.source``      Never valid, no emit condition is an event
stat               ``cro_stat_if.source``       Counter increments, see `Statistics`_
=================  ===========================  ==============================================

Lane data path
--------------

A lane is built from the lane FIFO, a head register, a notice queue, the side queues, the burst
former and the output register.

The lane FIFO holds 128 beats of payload with their metadata (``cro_fifo`` over a
``cro_ram_1r1w``). Its output feeds a one-beat head register, so the beat after the head is
visible at the FIFO output. The burst former uses that beat to decide whether a burst continues.

Every notice is queued in order (256 entries, the size of a port's slot table) and popped when the
first beat of its packet leaves the head register, so each packet carries the ``ctx_valid`` of its
own verdict. The notice also starts a context prefetch in the cache.

When the first beat of a packet reaches the head register, the lane looks up the packet's
direction in the cache and does one of the following:

1. If a side queue is bound to the direction, the packet joins it.
2. If the direction's entry is present, not being filled and not pinned by an earlier burst, the
   packet is a candidate for a new burst and waits for the burst former.
3. Otherwise the packet steps aside into a free side queue, which is then bound to the direction.
   With no free side queue the head waits, which stalls the lane.

The burst former starts a burst by claiming the direction's cache entry. The claim reads the slot
data, pins the entry and returns the data one cycle later. The header beat is formed from the
returned data and loaded into the output register in that same cycle, unless the scanner still
holds the previous beat, in which case it waits in a header register. The packet's beats follow
from the head register or from the side queue. A cut-through packet on a cached flow needs about
six cycles from its first beat on ``cut`` to its first data beat on ``scan``. When the head
register and the side queues both have a candidate, the two alternate.

Bursts
------

Every burst belongs to one direction and ends with tlast. At the last beat of each packet the
burst continues when all of the following hold:

* the next packet of the same direction is already queued behind it, that is at the FIFO output
  for a burst from the head register, or in the same side queue for a burst from a side queue;
* the packet does not carry end_of_stream or abort;
* no other source of the lane is waiting, or the data bytes of the burst, this packet included,
  are still fewer than ``cfg.quantum_bytes``.

An uncontested burst has no length limit and runs on for as long as its direction keeps the
queue supplied. A contested burst ends with the packet in which it reaches the quantum, and then
carries at most ``cfg.quantum_bytes`` bytes plus the rest of that packet. When another source
starts to wait after the burst has passed the quantum, the burst ends with the packet in progress.
A burst is never split inside a packet.

================  ==========================================================================
tuser field       Data beats
================  ==========================================================================
flow_id, dir      From ``pay_meta_t``
offset            Packet offset plus the bytes already sent of the packet
gap               ``pay_meta_t.gap`` on the first beat of the packet, otherwise 0
kind              ``BEAT_DATA``
fresh             0
end_of_stream     ``pay_meta_t.end_of_stream`` on the last beat of the packet, with tlast
abort             ``pay_meta_t.abort`` on the last beat of the packet, with tlast
================  ==========================================================================

A packet of length 0 (one beat, keep 0, last 1) is sent as a data beat with tkeep 0. It is
expected only when it carries end_of_stream or abort.

Context mode
~~~~~~~~~~~~

With ``cfg.replay_mode`` = 0 every burst starts with one ``BEAT_CONTEXT`` beat. tkeep is all ones
and offset is that of the first data byte. tdata is the direction's slot, or zero with fresh set
when the slot is empty. The slot counts as empty when any of the following holds:

* the packet's notice had ``ctx_valid`` = 0;
* the entry has not been written since it was allocated empty;
* the entry holds replay data;
* the entry belongs to another generation of the handle.

The claim pins the entry and places the entry index in the lane's return queue (32 entries). A
burst can start only while the return queue has room. Each beat accepted on ``ctx`` is paired with
the oldest queued index and written into that entry, which sets it dirty and releases the pin.
``ctx`` tuser is not checked. A return that arrives while no burst is queued is accepted and
dropped. Returns pass through a two-beat buffer, so ``ctx.tready`` never depends on
``scan.tready``.

A packet whose direction is pinned steps aside, so later directions pass it. When its return has
arrived the side queue starts a new burst with the returned context. Because every later packet of
the direction joins the same side queue, packets of one direction never reorder.

Replay mode
~~~~~~~~~~~

With ``cfg.replay_mode`` = 1 a burst starts with one ``BEAT_REPLAY`` beat holding the last r
delivered bytes of the direction, packed from byte 0, with offset equal to the first data offset
minus r. r is the smaller of ``cfg.replay_length`` (values above 64 count as 64) and the number of
replay-mode bytes delivered on the direction since the stream start, the last gap or the slot
becoming empty. The beat is left out when r is 0, which includes every burst whose first data beat
carries gap. No context return is expected. The lane keeps the last 64 delivered bytes of the burst
in a shift register and writes them, with their count, into the entry when the burst ends. The
count grows by the bytes of every data beat and saturates at 64, so r does not depend on where
the beat boundaries fall.

The count is held in the cache tag only. An entry fetched from DRAM has no count, and the lane
then takes the smaller of 64 and the first data offset. This is exact unless the direction had a
gap or a mode change within its last 64 bytes before the entry was evicted.

Mode changes
~~~~~~~~~~~~

``cfg.replay_mode`` and ``cfg.replay_length`` are sampled when a burst is claimed, so a change
applies from each direction's next burst and a burst in progress finishes in its old mode. Data
written in the other mode is treated as empty.

Side queues
-----------

Each lane has four side queues of 16 beats. A side queue is bound to one direction while it holds
beats, while a burst reads from it, or while a packet is being moved into it. A full side queue
stops the head register, so the lane FIFO and then ``cut.ready`` take up the backpressure.

A side queue remembers the cache entry it waits for. The entry index is taken from the head
lookup when the queue is bound and from the cache when a claim of the queue is refused. The cache
reports for every entry whether it is present, not filling and not pinned, and a side queue with
a known entry is a candidate only while that entry is ready. A side queue whose entry is unknown
is always a candidate. The burst former tries the candidates round robin with a claim each cycle
it is idle. A claim that finds no entry for the direction starts the allocation described below,
so a side queue whose prefetch was dropped still gets its slot. A known entry can be evicted and
reused by another direction, and the claim then fails and the queue learns the new index.

Context cache
-------------

The cache has 128 sets of two ways. The set of a direction is the XOR of the four 7-bit fields of
its handle and the direction bit. The 512-bit data array is one ``cro_ram_1r1w`` of 256 words and
the tags are flops.

==============  =====  ========================================================================
Tag field       Bits   Meaning
==============  =====  ========================================================================
valid           1      The entry holds a direction
filling         1      A slot read is outstanding
busy            1      Pinned by a claimed burst until its return or replay write
dirty           1      The data differs from the DRAM slot
has_data        1      The data is a saved context or replay history
mode            1      Mode in which the data was written
count_known     1      The replay count is valid
count           7      Replay bytes held, 0 to 64
handle, dir     23     The direction
gen             10     Generation of the last claim or allocation
==============  =====  ========================================================================

Allocations come from the notices (through a four-entry prefetch queue per lane, a full queue
drops the hint) and from claims that find no entry. One is handled per cycle. An allocation that
finds the direction already present does nothing. Otherwise it takes a free way, else the way
named by the set's victim bit, else the other way, and only an entry that is neither busy nor
filling is evicted. With both ways pinned the allocation is dropped and the lane claims again
later. A new entry with ``ctx_valid`` = 1 is marked filling and its slot is read. One with
``ctx_valid`` = 0 is ready at once and empty.

The data array has one read and one write port. Reads serve claims first, alternating between the
lanes, and the victim read of an eviction when no claim is granted. Slot read data is written in
the cycle it returns, ahead of any update, because the DRAM response has no ready.

Slots in DRAM
~~~~~~~~~~~~~

The slot of handle h and direction d is at ``cfg.base_context + (2h + d) x 64``. A dirty victim is
written back and the new slot read through one four-entry command queue that is handled in order.
The write-back and the read of one command address different slots and are offered together.
A command leaves the queue only when both have been accepted, so a read never passes an older
write-back, and ``cro_mem`` orders reads of a block behind accepted writes. A direction that is
evicted and fetched again therefore reads its own write-back. Reads are single beats (``req_beats`` = 0) tagged with the cache index. Writes use all
64 strobes and ask for no acknowledgement.

Rotation
--------

The lane rotates among its cut-through FIFO and its drain slots at burst boundaries. The input
``other_source_waiting`` of ``cro_emit_lane`` is asserted while another source waits for the lane,
and only then does a burst end at the quantum (see `Bursts`_). One source can therefore hold a contested lane for at
most ``cfg.quantum_bytes`` bytes plus one packet before the others are offered it.

The drain slots are not built, so the cut-through FIFO is the only source and the input is tied
low in ``cro_emit``. A burst of a direction then continues across packets for as long as the next
packet in the queue belongs to the same direction. The drain slots will drive the input when they
are added.

Each lane counts the cut-through packets it has delivered (last beat sent). The count is kept for
the drain start rule, under which a drain starts only once its recorded count has been delivered
and its direction has no side queue bound.

Statistics
----------

``stat`` carries eight counters. Each increment appears two cycles after the beat or claim it
counts.

=====  ===========================  ===========================================================
Index  Name                         Amount
=====  ===========================  ===========================================================
0, 1   Cut-through bytes, lane 0/1  Bytes of each data beat sent
2, 3   Delivered bytes, lane 0/1    Bytes of each data beat sent (equal to 0, 1 until drains)
4, 5   Bursts, lane 0/1             1 per burst claimed
6, 7   Context misses, lane 0/1     1 per packet that stepped aside because its entry was
                                    absent or filling
=====  ===========================  ===========================================================

Reset
-----

All control state is reset synchronously. ``cut.ready`` and ``ctx.tready`` are low and
``scan.tvalid``, ``mem_rd.req_valid`` and ``mem_wr.req_valid`` are gated low while ``rst_n`` is
low. Contexts not yet returned and the cache contents are lost. Slot reads in flight are abandoned
together with ``cro_mem``, which is reset with the block.

Limits
------

In context mode the bursts of one direction follow each other with a context round trip in
between, because each context beat carries the context returned for the previous burst. While the
round trip is outstanding the packets of the direction collect in the lane FIFO or in a side
queue, and the next burst takes all of them. A single direction at line rate is therefore carried
without backpressure on ``cut``. The following results were measured with the unit testbench for
trains of 300 frames on one lane, with the default quantum of 1,024 bytes and a scanner that is
always ready.

==========  ==============  ======  =================  ===============
Frame       Return latency  Bursts  Cycles at scanner  Stalls on cut
==========  ==============  ======  =================  ===============
65 bytes    20 cycles       21      799                0
65 bytes    100 cycles      6       826                0
600 bytes   20 cycles       126     5,715              0
600 bytes   100 cycles      30      5,719              0
==========  ==============  ======  =================  ===============

With many directions the context cache sets the limit. At 1,024 active directions most of them
miss the cache, and every miss waits for a DRAM read in a side queue. Four side queues per lane
cover about four concurrent misses. The following results were measured at line rate on both
lanes with a return latency of 20 cycles and a DRAM latency of 120 cycles.

================  ==============  ============  ===============  ==============
Frames            Offered cycles  Taken cycles  Stalls on cut    Share of line
================  ==============  ============  ===============  ==============
65 to 1,518 B     17,765          17,894        0 and 0          100%
65 to 200 B       2,417           7,695         4,396 and 5,051  31%
================  ==============  ============  ===============  ==============

The following limits also apply:

* The notice of a packet must arrive no later than the payload's first beat. The notice queue
  holds 256 notices and has no backpressure.
* Once drain slots contest the lane, a burst ends at the quantum again, and a direction then gets
  about ``cfg.quantum_bytes`` bytes plus one packet per context round trip. From the frame
  spacing, a direction of 600-byte frames (546 bytes of payload) then needs a quantum of about
  1.3 KB at a return latency of 20 cycles and about 5.5 KB at 100 cycles to keep line rate.
* Directions waiting in side queues can collide in one cache set. When one way of the set is
  pinned and two waiting directions share the other, each claim can evict the entry the other one
  has just been given, so the two can starve each other. More side queues make such collisions
  likely, which is why the count stays at four.
* The replay count of an entry fetched back from DRAM is estimated as described in
  `Replay mode`_, because the 64-byte slot has no room for it.
* The data array has one read port, shared by claims of both lanes and victim reads.

Checks
------

The bound checkers ``cro_emit_chk`` (per lane) and ``cro_emit_cache_chk`` assert AXI4-Stream
stability on ``scan``, ready and valid low in reset, the bounds of the lane FIFO, notice queue and
return queue, header beats first and never last, full tkeep on context beats, end_of_stream and
abort only with tlast, the burst continuation and quantum rules of `Bursts`_, at most one
context return per context-mode burst, offset order of the data of every direction, fills and
updates only on entries that expect them, and one data-array read per cycle.

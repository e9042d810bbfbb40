Lookup pipeline (cro_flow)
==========================

cro_flow takes one request per cycle from the two ports and the six request slots, computes the
bucket and cache-set hashes of its flow key, keeps the requests of one flow in arrival order, and
hands them to cro_fcache. Behind cro_tcpst it dispatches the result: the record write-back, the
verdict, the cut-through notice, the segment-store operation and the event. Its table engine
finds, creates and moves flow records in the DRAM flow table and the on-chip stash, and its handle
allocator hands out flow IDs.

The protocol between the hazard table, the miss entries of cro_fcache and the table engine
follows the rules of :doc:`model`. Where this chapter describes a different but equivalent
mechanism, the difference is stated in `Protocol as built`_.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Port
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``cfg``
     - ``cfg_t``
     - Configuration. Hash keys, ``bucket_log2``, ``handle_count``, the flow-table and
       handle-stack bases, ``enable``, ``midstream_pickup`` and ``replay_mode`` are read.
   * - ``desc[2]``
     - ``cro_desc_if.pipe``
     - Descriptors of ports 0 and 1, and the descriptor re-read of parked requests
   * - ``request[6]``
     - ``cro_req_if.pipe``
     - Request slots: frag, drain-done lane 0, drain-done lane 1, age probe, age flush, seg flush.
       The two drain-done slots go to dispatch, the others to the arbiter
   * - ``frag_desc``
     - in, ``desc_t``
     - Descriptor of the datagram on the frag slot, valid with its ``valid``
   * - ``chain_return``
     - ``cro_free_if.source``
     - First leaf (``ptr``, ``kind`` ``FREE_NODE``) of a datagram's chain that was not stored,
       back to cro_frag
   * - ``lookup``
     - ``cro_lookup_if.flow``
     - Requests to cro_fcache, diverts and replays from it
   * - ``table_port``
     - ``cro_table_if.table_engine``
     - Misses, fills, rehomes, pin releases and stash write-backs
   * - ``writeback``
     - ``cro_wb_if.pipe``
     - Record write-back into the cache line
   * - ``verdict[2]``, ``notice[2]``
     - ``cro_verdict_if.pipe``, ``cro_notice_if.pipe``
     - Verdicts to the ports, cut-through notices to the lanes
   * - ``seg``
     - ``cro_seg_if.pipe``
     - Segment-store operations and their results. ``seg.delete_room`` from cro_seg says that a
       deletion or valid RST offered now is taken without waiting for a drain to end, and
       ``seg.data_room`` says the same of a ``SEG_DATA`` or ``SEG_DATAGRAM``.
   * - ``table_rd``, ``table_wr``
     - ``cro_mem_*_if.client``
     - ``CLIENT_TABLE``: bucket reads, write-throughs, displacement writes, clear sweep
   * - ``handle_rd``, ``handle_wr``
     - ``cro_mem_*_if.client``
     - ``CLIENT_HANDLE_STACK``: spill and refill of the handle stack
   * - ``event_out``, ``stat``
     - ``cro_event_if.source``, ``cro_stat_if.source``
     - Events, and 20 counter increments (`Statistics`_)
   * - ``table_ready``, ``stash_used``, ``free_handles``
     - out
     - Clear sweep done, stash records in use, handles not in use
   * - ``age_flush_done``
     - out
     - One-cycle pulse, one cycle after a ``SOURCE_AGE_FLUSH`` request left dispatch, to the
       largest-flow tracker of cro_age

The side band between cro_flow and cro_fcache is carried by ``pipe`` (``cro_pipe_if``, modport
``flow`` here and ``fcache`` in cro_fcache). cro_fcache drives the input of cro_tcpst and cro_flow
receives its output, so the two halves of ``cro_tcpst_if`` are split between the units and
``tcpst_in_valid`` is a flat input.

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Signal
     - Direction
     - Meaning
   * - ``pipe.lookup_replay``, ``pipe.lookup_status``
     - out
     - With a lookup request: the request is a replay, and the lookup outcome it carries
   * - ``pipe.replay_status``
     - in
     - With a replay from cro_fcache: the lookup outcome of the replayed request
   * - ``pipe.lookup_credit``
     - in
     - Free miss entries or free queue slots of cro_fcache, whichever is fewer, less the misses
       in its pipeline
   * - ``pipe.rehome_set``
     - out
     - With a rehome: the cache set of the key, so that cro_fcache needs no hash of its own
   * - ``tcpst_in_valid``
     - in
     - A request enters cro_tcpst
   * - ``pipe.tcpst_lookup``, ``pipe.tcpst_way``, ``pipe.tcpst_fresh``
     - in
     - Lookup outcome of that request and the way of its line. ``tcpst_fresh`` marks a record
       created again in its line that needs a flow ID (``LOOKUP_CREATED``), or a refusal for
       want of a handle (``LOOKUP_REFUSED``).
   * - ``tcpst_out_valid``, ``tcpst_out_data``
     - in
     - Result of cro_tcpst
   * - ``pipe.dispatch_space``
     - out
     - Free places in the dispatch queues, counting the requests inside cro_tcpst
   * - ``pipe.handle_room``
     - out
     - More handles are free than the in-place creations still waiting for one, plus
       ``HANDLE_MARGIN`` (3)

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Stage
     - Cycles
     - Work
   * - Arbiter
     - 1
     - Picks one request and registers it
   * - Hash
     - 2
     - Keyed Toeplitz hashes of the flow key: partial sums over four quarters of the key, then
       their fold, the bucket masks and the separation of the buckets
   * - Hazard check
     - 1
     - Compares the key with the hazard table, passes the request to cro_fcache or parks it
   * - cro_fcache
     - 5
     - Admitted operation, tag read, data read, decision, request to cro_tcpst (:doc:`fcache`)
   * - cro_tcpst
     - 5
     - :doc:`tcpst`
   * - Dispatch
     - 2 or more
     - Queue, then write-back, hazard release, verdict register, notice and event

A hit with the verdict port ready takes 16 cycles from the descriptor handshake to the verdict
(``hit_passes_miss`` in ``dv/tests/unit/lookup/test_lookup.py::test_lookup``).
Every stage takes a new request every cycle. A request that misses leaves the pipeline at the
decision stage of cro_fcache, and requests of other flows pass it.

Arbiter and hashes
------------------

The arbiter takes, in this order: a re-presented request (a replay from cro_fcache or a parked
request whose turn has come), then a descriptor of port 0 or 1 (round robin), then a request slot
(round robin). A port request is built from its descriptor. A request slot has a fixed source,
whatever its ``ctl.source``. Slots 1 and 2 never reach the arbiter (see `Dispatch`_):

.. list-table::
   :header-rows: 1
   :widths: 15 30 55

   * - Slot
     - Source
     - Request
   * - 0
     - ``SOURCE_FRAG``
     - A reassembled datagram. ``desc.key``, ``desc.dir`` and ``desc.seq`` come from ``ctl``,
       the other descriptor fields from the ``frag_desc`` input, ``port`` is
       ``frag_desc.port`` and ``slot`` the register that holds the descriptor.
   * - 1, 2
     - ``SOURCE_DRAIN``
     - Drain-done of lane 0 and lane 1, taken by dispatch
   * - 3
     - ``SOURCE_AGE_PROBE``
     - Age probe
   * - 4
     - ``SOURCE_AGE_FLUSH``
     - Age flush
   * - 5
     - ``SOURCE_SEG_FLUSH``
     - Quota flush

A parked or replayed request is rebuilt without its descriptor, so cro_flow keeps the
descriptor of each request of the fragment slot in one of four registers from the handshake until
that request leaves cro_tcpst. The request's ``slot`` names the register. The fragment slot is
taken only while a register is free, so at most four reassembled datagrams are in the pipeline.
Dispatch returns the chain of a datagram whose result is not ``ACTION_STORE`` from cro_seg on
``chain_return`` through a four-entry queue, and a datagram that would find the queue full waits
at dispatch.

Ports and slots are taken only while ``table_ready`` is set, while the miss credit exceeds the
requests on their way to cro_fcache by more than two, and while the free parking slots exceed the
requests that may still park by more than two. A request may park from its admission (or, for a
replay from cro_fcache, from its re-read) until it passes or parks at the hazard check, and
re-presented owners never park. The hazard check therefore never waits for a parking slot while
the requests that would free one queue behind it, and a request that reaches cro_fcache can
always take a miss entry and a queue slot. Replays are not held back by the miss credit.

Bucket 1 and bucket 2 are hash 1 and hash 2 of the key masked to ``bucket_log2`` bits. When they
are equal, bucket 2 is bucket 1 with bit 0 inverted. The cache set is bits 10:0 of the index hash.
Replays are hashed again, with the same result.

Hazard table
------------

The hazard table holds the key of every flow with a request between the hazard check and the
record write-back, or the divert at the cache decision stage for a request that misses or joins a
miss entry. It has 32 entries and 32 parking slots.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Request at the check
     - Outcome
   * - Key not in the table
     - A free entry is taken and the request passes. With no free entry the check waits.
   * - Key in the table
     - The request is parked at the tail of the entry's queue. A port request keeps its port
       and slot, a control request its whole ``ctl_req_t``.
   * - Owner of the entry
     - The request passes. It owns the entry because the release of the request ahead of it
       handed it the entry.

A release comes from a divert of cro_fcache or from dispatch, at most one a cycle, the divert
first. If the entry's queue is empty the entry is freed. Otherwise the head of its queue becomes
the entry's owner and is re-presented, so later requests of the flow keep parking behind it. A
request parked in the same cycle as the release of its entry is handled as if it had been parked
first.

A re-presented port request reads its descriptor again through ``reread_*`` of its port.
Re-reads are pipelined, up to four in flight, and the answers of each port are taken in order.
Parked replays and replays from cro_fcache go ahead of other parked requests, and a parked
request that is not a replay starts its re-read only while the miss credit allows it.

Table engine
------------

Lookups
~~~~~~~

A miss from cro_fcache takes one of 8 lookup slots. The slot reads both candidate buckets with
one 4-beat read each (address ``base_flow_table`` + 256 x bucket) once neither bucket is locked
by a displacement or claimed by a creation. The beats are compared with the key as they arrive,
and invalid records mark free ways. When a claim or a lock is taken on a bucket, every slot that
has read, or is reading, that bucket is marked stale and reads both buckets again. A slot still
waiting to read a bucket is not marked for it. A slot made stale by a lock of the displacement
engine holds back the engine's next attempt until the slot is resolved, so its new reads meet no
lock of that engine.

One resolver settles the slots whose reads are complete, one at a time:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Condition
     - Fill
   * - Stale
     - none, the buckets are read again
   * - Key found in a bucket
     - ``LOOKUP_FOUND`` with the record and its home
   * - Key found in the stash
     - ``LOOKUP_FOUND`` with the stash record and the stash slot as home
   * - Absent, request may not create
     - ``LOOKUP_ABSENT``
   * - Absent, no handle left
     - ``LOOKUP_REFUSED``
   * - Absent, free way in bucket 1, else bucket 2
     - Claim on that bucket, write-through of the new record, then ``LOOKUP_CREATED`` with that
       home and the release of the claim
   * - Absent, both buckets full, free stash slot
     - Record written into the stash, ``LOOKUP_CREATED`` with the stash slot
   * - Absent, stash full
     - ``LOOKUP_REFUSED`` with ``home.in_stash`` set

A created record has ``valid``, ``key`` and a new flow ID, and every other field zero. The
resolver waits while the handle stack is refilling and refuses only when it is empty. A refusal
for want of a handle leaves ``home`` zero, which cro_fcache passes on to dispatch as
``tcpst_fresh``. The
write-through is issued to cro_mem before the fill is sent, so a later write-back of the record
is ordered behind it.

Stash
~~~~~

The stash holds 64 records in a RAM and their keys in registers, which every lookup compares in
one cycle. An evicted or deleted line whose home is a stash slot is written back through
``stash_wb``, and an invalid record frees its slot. A slot whose record the engine is moving is
never given to a new record, even when it is freed during the move.

Displacement
~~~~~~~~~~~~

A record created in the stash is moved into the table in the background by a chain of at most
8 displacements. The engine takes the used stash slots in turn and works on one record, the
mover, at a time. Each step of the search reads the other buckets of all its candidate victims
at once and, when none has a free way, follows one of them chosen at random. The chain found is
then carried out from its free end back to the mover.

The search runs as follows:

1. Both candidate buckets of the mover are locked (once neither is claimed) and read. If either
   has a free way, the mover goes there and the chain is empty.
2. Otherwise every record of the last bucket reached is a candidate victim: the 8 records of the
   mover's buckets at the first step, the 4 records of the bucket chosen at the step before
   later on. The other candidate bucket of each victim is computed, and every one of these
   probe buckets that is not already locked by the chain and not claimed is locked and read.
   The locks wait while the resolver decides.
3. A probe bucket with a free way ends the search. If several have one, the first from a
   random start is taken.
4. Otherwise one probe bucket, the first from a random start, joins the chain, its victim is
   recorded, and the other probe locks are released. The search continues from that bucket with
   step 2.
5. The attempt ends with nothing changed when no probe bucket can be locked or when the eighth
   victim's probes have no free way. The next attempt starts 256 cycles later, and only once
   every lookup that the locks made stale has been resolved.

Every bucket of the chain stays locked until the chain ends. Victim ``k`` sits in slot ``k`` of
the chain and moves to slot ``k`` + 1, the last slot being the free way found, and the mover
goes to slot 0. The moves are made from the last victim back to the mover, one at a time:

1. The record's rehome is sent, with the slot it moves from and the slot it moves to.
2. An acknowledgement with a valid record supplies the record to write, and the cache has
   pinned its line. An acknowledgement without data makes the engine read the old slot again
   (a victim) or the stash slot (the mover), and a record with the right key there is the
   record to write.
3. The record is written to its new slot, and the next move starts.
4. After the mover's write its stash slot is freed.

A move finds no record when its rehome is refused (the cached record was deleted) or when the
slot read again no longer holds the key (the record was deleted and written back). The chain
then ends. The slot that move was to fill was emptied by the move before it, unless the move was
the first one, and it is written with an invalid record. The earlier moves are not made and the
mover stays in the stash. The engine waits 256 cycles before the next attempt.

At the end of every chain the engine sends ``unpin`` for each key whose line it had pinned.

The read tags of the engine are 80h and 81h for the mover's buckets, 90h to 97h for the probe
buckets and 83h for a slot read again.

Measured table load
~~~~~~~~~~~~~~~~~~~

``dv/tests/unit/lookup/test_lookup.py::test_table_fill`` creates flows with random keys by SYNs
until 95.4% of the table's slots are used, sends one more packet of every flow, and checks that
none was refused, that every one was found, and that the DRAM table holds each live record once.
It then continues with new SYNs, checked only for their reason code, until the first refusal.
SYNs are sent in groups of 32, and a group is sent only once the group before has been answered
and the stash holds 16 records or fewer. Past 95.4% a group waits at most 20,000 cycles for the
stash. The DRAM model answers after 40 to 48 cycles.

.. list-table::
   :header-rows: 1
   :widths: 20 20 30 30

   * - Buckets
     - Slots
     - Load created with no refusal
     - Load at the first refusal
   * - 2^10
     - 4,096
     - 95.4% (3,908 flows), none refused
     - 98.4% (4,031 flows)
   * - 2^12
     - 16,384
     - 95.4% (15,631 flows), none refused
     - 96.5% (15,812 flows)

Storage
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 26 40

   * - Structure
     - Size
     - Held in
   * - Lookup slots: key, buckets, miss entry, state
     - 8 x about 220 bits
     - Registers, because every returning beat is compared with its slot's key
   * - Records found by lookup slots, with their homes
     - 8 x 541 bits
     - RAM, read while the resolver searches the stash
   * - Stash records
     - 64 x 512 bits
     - RAM
   * - Stash keys
     - 64 x 161 bits
     - Registers (see below)
   * - Keys of the buckets read by the engine
     - 64 x 161 bits
     - RAM, two banks of 8 x 4 keys used by turns
   * - Keys of the victims on a chain
     - 8 x 161 bits
     - RAM
   * - Chain slots and probe buckets
     - 9 slots and 8 probes of bucket, way and cache set
     - Registers

The stash keys stay in registers for two reasons. The resolver compares the key of a lookup with
all 64 keys in one cycle, and the displacement engine reads the key of the slot it picks in the
cycle it picks it. With a short signature in registers and the keys in a RAM, two used slots of
one signature would need a second read, or a creation whose signature a used slot already holds
would have to be refused while the stash still has room, which the refusal rule above does not
allow. The arrays that do stay in flops are counted in :doc:`fcache`.

Clear sweep
~~~~~~~~~~~

After reset, the first cycle with ``cfg.enable`` set starts the sweep. It resets the stash and
the handle stack and writes a zero record to every way of the configured table, one 64-byte
write a cycle, 4 x 2^``bucket_log2`` writes in all. ``table_ready`` then rises and stays set
until reset. Misses are not accepted before.

Dispatch
--------

The results of cro_tcpst enter the 16-entry main queue in cro_tcpst order. cro_fcache sends a
request to cro_tcpst only while ``dispatch_space`` covers every request in its own pipeline, so
the queue never overflows. The queue is a RAM with two front registers ahead of it, and its head
is always in a front register. A result that finds the RAM empty and a front register free goes
straight to that register and is the head in the next cycle, because the RAM takes three cycles
from push to head. Other results go through the RAM. The RAM moves its oldest item to the front
only while a front register was free at the start of the cycle, which keeps its read enable off
the completion decision.

Drain-done reports (``SOURCE_DRAIN``) need no record and are not ordered with their flow's
packets, so they do not enter the lookup. The two drain-done request slots are taken round robin
into a 16-entry drain-done queue of their own, which holds the ``ctl`` of each report and is read
as an item with ``seg_op`` ``SEG_DRAIN_END`` and lookup ``LOOKUP_ABSENT``. A drain-done report releases no hazard entry. Through the lookup they would
all carry key 0 and pass cro_fcache one at a time behind the hazard entry of that key, each
with a bucket read, which held the drain slots of a lane for many microseconds under load.

An item with a segment operation (``seg_op`` not ``SEG_NONE``) moves from its queue into one of
eight wait slots, so the queues go on while cro_seg works. The head of the drain-done queue takes
any free slot and goes first. The head of the main queue takes one only while another slot stays
free, so a drain-done report always finds a slot. From the slots one operation a cycle is offered
to cro_seg, tagged with the slot index: a drain-done report first, else the operation of the lowest
slot. A ``SEG_DATAGRAM`` of a flow created in its cache line is offered only once its slot
holds the flow's handle (`Flow IDs`_). An offered operation stays, with its notice counts, until
cro_seg takes it. Results return
by tag in any order.

A deletion or valid RST (``SEG_DELETE``, ``SEG_FLUSH_ALL``) is offered only while cro_seg raises
``delete_room`` (its stream-end queues have room for the two stream ends of the operation and its
queue of deletions waiting for the dying table has room), and a ``SEG_DELETE`` only while at most
one other deletion is unanswered. At most two deletions are then in cro_seg, so the room cannot
fall while the operation is offered, and cro_seg takes it without waiting for a drain to end.

A ``SEG_DATA`` or ``SEG_DATAGRAM`` is offered only while cro_seg raises ``data_room`` (its
stream-end queues have room for the stream end that the operation may make). This room cannot fall
while the operation is offered either, so the operation never holds the port while drain-done
reports wait behind it. While ``data_room`` is low the drain-done reports are offered, and the data
operations wait in their slots.

One item is completed a cycle: the lowest slot whose result has returned, else the head of the main
queue if it has no segment operation. A returned item that needs a flow ID the handle stack cannot
give now (`Flow IDs`_) is passed over, and the items behind it go on. The item is completed once
it has what it needs:

* a new flow ID, if it was created again by cro_tcpst (``recreate``) or in its line by
  cro_fcache;
* a free verdict register on its port, if it is a port packet;
* room in the 4-entry queue of returned handles, if it deletes its flow;
* the hazard release, which waits for a divert in the same cycle.

It then writes the record back to the line (when the lookup found or created one), releases the
flow's hazard entry, loads the verdict register of its port, sends the notice and the event, and
counts. Every request is released, whether or not it had a record.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Output
     - Rule
   * - Record
     - The record of cro_tcpst, with the flow ID and segment result applied. When the packet
       has a record and its payload was cut through, or stored at the in-order point, the
       sender's direction gets ``ctx_valid`` set and ``ctx_replay`` = ``cfg.replay_mode``. So
       does a result of ``SEG_DATA``, ``SEG_DATAGRAM`` or ``SEG_FLUSH`` with ``stream_begun``,
       which covers stored bytes reached by a fill, a refusal or a flush. The action read here
       is the segment result's, so a store that cro_seg refused leaves both fields as they were.
       ``ctx_valid`` is also what marks the stream as begun for a deletion or valid RST.
       A ``SEG_DATA`` or ``SEG_DATAGRAM`` result with ``REASON_OUT_OF_WINDOW`` (a refusal for a
       held FIN) or ``REASON_OLD_DATA`` (bytes before the in-order point that the packet's own
       quota flush set) puts back ``last_seen`` and the sender's ``ts_recent`` and ``fin_seen``
       from ``prior``, the values cro_tcpst found, so the packet does not keep its flow alive.
       After ``REASON_OUT_OF_WINDOW`` the sender's ``lane`` and ``lane_valid`` are put back as
       well, so the packet binds no lane. An old packet binds the lane as it does in cro_tcpst.
       The window field and the handshake step of the ACK stay applied, as for a packet that
       cro_tcpst refuses itself.
   * - Verdict
     - Port packets only, from cro_tcpst's fields. ``flow_valid`` is the record's valid bit.
       Without a record ``flow_id`` and ``dir`` are zero. For ``SEG_DATA`` the action is the
       result's, and so is the reason when cro_tcpst gave ``REASON_NONE``. ``plan`` is the
       result's for ``ACTION_STORE`` and zero otherwise. ``end_of_stream`` is also set by a cut
       FIN that cro_seg reports.
   * - Event
     - The event of cro_tcpst, or else the event of a ``SEG_DATA`` or ``SEG_DATAGRAM`` result,
       which then carries the packet's sequence number and payload length. A packet refused for
       want of a handle raises ``EVENT_HANDLES_EMPTY`` in place of ``EVENT_TABLE_FULL``, once
       until a deleted flow returns a handle. Later refusals in that time raise no event.
       ``EVENT_PRESSURE_FLUSH`` carries in ``detail`` the blocks that cro_seg found in the
       direction when it flushed it (``detail`` of the result's ``event_data``), which includes
       stores reported after the tracker chose the direction.
   * - Notice
     - Packets with ``ACTION_CUT``, on the lane of the direction, one cycle after dispatch.
       ``ctx_valid`` comes from the record as cro_tcpst received it. Each lane counts its
       notices from reset (32 bits, wrapping).
   * - Segment operation
     - Every ``seg_op`` except ``SEG_NONE``, as described in :doc:`seg`. The result's
       ``seg_ptr``, ``seg_valid`` and ``next_seq`` replace those of the sender's direction, except
       after ``SEG_DELETE``. ``port`` and ``slot`` name the packet in its ring, and are zero for
       an operation of a control request (``SEG_DRAIN_END``, ``SEG_FLUSH``). ``flow_id`` is the
       record's, or the request's own for ``SEG_DRAIN_END``. ``cut_count`` is the notice count of
       the direction's lane.
   * - Cut-through count
     - A result with ``count_needed`` sends the notice number of its packet to cro_seg one cycle
       after dispatch.
   * - Returned handle
     - A deleted flow returns its handle with the generation incremented, unless the result holds
       it (``hold_handle``). cro_seg returns a held handle later, and dispatch queues it behind its
       own.

Order and waits
~~~~~~~~~~~~~~~

The hazard table lets one request of a flow at a time past cro_fcache, so dispatch may complete
the items of different flows in any order. Drain-done reports free the dying arrays and stream
ends that deletions wait for in cro_seg, and through them the handles of deleted flows. No wait in
dispatch may therefore depend on an item that itself waits for a drain-done report or a handle:

* a drain-done report never waits behind another item, in a queue or for a wait slot;
* a deletion or valid RST is not offered while cro_seg would hold it for room, so it never holds
  the operation port;
* an item that waits for a flow ID holds its own wait slot only, never the completion of another
  item.

A recreate whose old flow still holds its handle (``hold_handle``) with the handle stack empty
therefore waits in its slot until a handle comes back, while drain-done reports keep reaching
cro_seg.

Flow IDs
--------

Flow IDs come from a ``cro_free_stack`` whose numbers are whole flow IDs {generation, handle}. The
bump pointer hands out {0, h} for h below ``handle_count``, and a deleted flow pushes {generation + 1,
handle}. The dispatch stage has priority over the table engine. A recreated flow whose stack is
empty takes the next generation of its own handle. So does a recreated flow whose reassembled
datagram is stored (``SEG_DATAGRAM``), because the store goes to cro_seg under the new flow ID
before the item completes. A flow created again in its cache line takes
a handle at dispatch, so cro_fcache does this only while ``handle_room`` is set, and otherwise
refuses the packet. When such a flow's reassembled datagram is stored, its wait slot takes the
handle from the stack before the store is offered, in a cycle in which no item completes, and both
the store and the completed item carry that flow ID. Within three handles of exhaustion such a packet is refused although a handle
is still free.

Statistics
----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Index
     - Increment
   * - 0 to 18
     - A packet (port or frag source) left dispatch with that reason code
   * - 19
     - A packet created a flow (in the table, in its line, or by ``recreate``)
   * - 20
     - A flow was deleted

The harness ``tb_cro_lookup`` exposes 23 counters: indices 0 to 18 as above, 19 cache hits, 20
cache misses (a started or joined record fetch), 21 flows created and 22 flows deleted.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Checker
     - Properties
   * - ``cro_flow_chk``
     - No descriptor or request slot is taken in reset or before the sweep. Verdicts and
       segment operations hold until taken. A verdict with ``flow_valid`` 0 has ``flow_id`` and
       ``dir`` 0. A deletion or valid RST is first offered only while ``delete_room`` is set,
       and a ``SEG_DATA`` or ``SEG_DATAGRAM`` only while ``data_room`` is set.
   * - ``cro_flow_hazard_chk``
     - A key is never in two entries. A release finds exactly one entry, an owner finds its
       own. The lookup request holds until taken.
   * - ``cro_flow_table_chk``
     - A claim is released within 1,024 cycles, and a bucket is never claimed and locked at
       once by the chain, the mover or a probe.
   * - ``cro_flow_move_chk``
     - A move writes only a valid record with the key it moves, and a cleared slot only an
       invalid one. The stash slot of the mover is freed only in the cycle after its record's
       write is issued.
   * - ``cro_flow_dispatch_chk``
     - Dispatch takes at most one drain-done slot a cycle, and only one that is valid. A flow
       ID is taken from the stack only while it is valid, and ahead of a store only in a cycle
       without a completion, for a used wait slot. A ``SEG_DATAGRAM`` that needs its flow ID
       early is offered only once its slot holds it.

Protocol as built
-----------------

The RTL differs from the models of :doc:`model` in the places below, with the same ordering:

* A filled miss entry sends all its merged requests back to back instead of one at a time. The
  second and later ones park behind the first at the hazard check. A parked request that is not
  a replay and finds the miss entry still active joins it, so it stays behind the merged
  requests.
* A replay parks at the tail of its flow's queue, not at the head. Requests ahead of it in the
  queue join the miss entry, as above.
* The engine ends a chain with one ``unpin`` per pinned key instead of one report for all pins.
* Probe buckets that do not join the chain are locked, read and released without a write, which
  the model treats as an abandoned step.

Known limitations
-----------------

* The main queue waits at its head while only the slot kept for drain-done reports is free. If
  seven slots hold deletions waiting for room in cro_seg or recreates waiting for a handle, and
  sixteen results queue behind that head, ``dispatch_space`` stops cro_fcache. Drain-done reports
  go on reaching cro_seg through their own queue and the kept slot. No test reaches this state.
* A reassembled datagram whose lookup deletes an old flow that holds segments or an open stream,
  and creates the flow again, is not stored as rule 5 of :doc:`interface` asks. cro_tcpst gives it
  ``SEG_DELETE`` as its one segment operation, and dispatch returns its chain, so the sender has
  to send the bytes again.
* A chain is searched and carried out for one mover at a time. Near full load a chain costs
  several DRAM round trips, so creations that must go to the stash are limited to the rate at
  which the engine empties it (`Measured table load`_).
* ``now`` is an input of cro_fcache, which builds the cro_tcpst request.

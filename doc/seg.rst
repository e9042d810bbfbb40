cro_seg
=======

``cro_seg`` holds the out-of-order state of every TCP direction that has buffered data. A
direction with buffered data owns a segment array, a 256-byte entry in the segment-array region
with up to eight segments behind holes and the head segment being drained, kept sorted and
disjoint. Two segments are adjacent only behind a closed segment (`Root at the in-order point`_).
The payload
of a segment is held in 256-byte pool blocks from ``cro_buf``, listed in leaf index nodes of 31
block entries below one root node per segment (internal rules 2 and 3 of :doc:`interface`).

The unit has two halves. The control half (``cro_seg_ctrl``) takes the segment operations of
dispatch, decides the case of each packet against the direction's segments, reserves the blocks
and nodes it needs, writes a store plan and returns the result that dispatch writes into the flow
record. It also keeps the drain ready lists, publishes extensions, finishes drains and flushes
directions. The store engine (``cro_seg_store``) reads the plans, writes payload and node words to
DRAM, compares overlapped bytes and reports each plan as issued.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 28 52

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - logic
     - Clock and synchronous active-low reset
   * - ``cfg``
     - ``cfg_t``
     - ``base_seg_array``
   * - ``seg``
     - ``cro_seg_if.seg``
     - Segment operations from dispatch, their results, cut-through counts and returned handles
   * - ``store[2]``
     - ``cro_pay_if.sink``
     - Payload of ``ACTION_STORE`` verdicts from each port's ring read-out, ``pay_meta_t.plan``
       on every beat
   * - ``pool``
     - ``cro_buf_if.client``
     - Reservations and pointer pops
   * - ``free``
     - ``cro_free_if.source``
     - Root nodes and segment arrays returned to ``cro_buf``, and the blocks and leaves of the
       chains of stored datagrams
   * - ``drain[2]``
     - ``cro_drain_if.seg``
     - Ready-list pops, extensions and finishes of each lane's drain slots
   * - ``track``
     - ``cro_track_if.seg``
     - Block count of a direction after every operation that changes it. The report of a store
       is made with its result and carries the key read from dispatch over ``seg``
       (``key_tag``, ``key``, see :doc:`interface`, Internal rules).
   * - ``array_rd``, ``array_wr``
     - ``cro_mem_*_if.client``
     - ``CLIENT_SEG``: segment-array fills and write-backs
   * - ``store_rd[2]``, ``store_wr[2]``
     - ``cro_mem_*_if.client``
     - ``CLIENT_STORE0`` and ``CLIENT_STORE1``: payload, node words and overlap look-ups of the
       store engine, and the chain reads of stored datagrams, one pair per port
   * - ``event_out``
     - ``cro_event_if.source``
     - ``EVENT_QUOTA_FLUSH`` and the store engine's ``EVENT_RETRANS_DIFFER``

The parameters are ``SEGMENTS`` (holes per direction, 8), ``SEQ_BITS`` (width of the sequence
arithmetic of the case decision, 32) and ``LINES`` (segment-array cache lines, 32).
``cro_seg_ctrl`` also has ``READY_DEPTH`` (on-chip ready list per lane, 64) and ``STORES`` (1, or 0
to refuse every store). ``cro_seg`` holds the control half (sources in ``rtl/seg/ctrl.f``) and the
store engine, and merges their events, those of the control half first. The proof
configuration uses four segments and 8-bit sequence numbers, in which the case decision compares
the low eight bits of every sequence number relative to the in-order point.

Operations
----------

Dispatch sends an operation for every request whose ``seg_op`` is not ``SEG_NONE``, tagged with
the index of the wait slot that holds the request (``seg_op_t.tag``). ``cro_seg`` accepts one
operation per cycle and answers each once, with the same tag. Answers of different flows may
return in any order. Apart from drain-done reports, one flow never has two operations in
``cro_seg``, because every operation completes inside its flow's hazard window.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Operation
     - Handling
   * - ``SEG_DATA``
     - A packet of a direction that has a segment array, or whose payload must be stored.
       ``seq`` and ``length`` are the kept bytes after cro_tcpst's trim.
   * - ``SEG_DRAIN_END``
     - A drain slot reached ``seq``. ``detail`` is ``drain_done_t``: the drain's ``seg_ptr``,
       the slot's end_of_stream and abort for that stop, and ``leafless`` for a stream end.
       ``flow_id`` is the drain's own flow ID, so the report is matched by generation. The
       request carries no flow key, so it is not ordered with the packets of its flow.
   * - ``SEG_FLUSH``
     - Pressure flush of ``dir``. The result carries the array's block count in
       ``event_data.detail`` (``kind`` ``EVENT_PRESSURE_FLUSH``), which dispatch puts into the
       event that cro_tcpst raised, and cro_seg raises no event of its own.
   * - ``SEG_FLUSH_ALL``
     - Valid RST: both directions are flushed and their streams end with abort
   * - ``SEG_DELETE``
     - Deletion: both directions are flushed with abort and their arrays die
   * - ``SEG_DATAGRAM``
     - A reassembled datagram. ``seq`` and ``length`` are its kept bytes, ``port`` the port of its
       completing fragment and ``detail`` cro_frag's request detail (``chain_detail_t``: first
       leaf, chain valid, blocks). Decided as ``SEG_DATA`` but never cut through, see
       `Reassembled datagrams`_.

Besides the fields of the flow record (``seg_ptr``, ``seg_valid``, ``next_seq``, ``isn``,
``lane``) and those of the peer direction (``peer_seg_ptr``, ``peer_seg_valid``), an operation
carries ``cut_count``, the number of cut-through notices dispatch had issued on the direction's
lane when it sent the operation, and ``ctx_valid``, whether the direction has a saved context.
``SEG_DATA`` and ``SEG_DATAGRAM`` carry ``gap`` when the record owes a gap marker for the
direction (see :doc:`interface`, "Buffering and overlaps"). A new array then holds the marker in
``drain_gap`` while it has no drain, so its first drain starts with it and the array is not
returned before. ``delivered`` starts at n, so the marker adds no bytes to the drain's
``gap_bytes``.
``SEG_FLUSH_ALL`` and ``SEG_DELETE`` also carry ``open`` and the peer's ``peer_next_seq``,
``peer_isn``, ``peer_lane``, ``peer_ctx_valid``, ``peer_open`` and ``peer_cut_count`` (the
notices of the peer's own lane), all taken from the record before the request. ``open`` is set
when the direction's stream has begun (``ctx_valid``) and the direction is neither closed nor
reset.

The result carries the direction's new ``seg_ptr``, ``seg_valid`` and ``next_seq``, the payload
action and reason, the plan, ``end_of_stream`` for a cut that reaches a FIN, ``count_needed``,
``hold_handle``, ``fin_reached`` and ``stream_begun``. A ``SEG_DATA`` or ``SEG_DATAGRAM`` result that gets no array
(``seg_valid`` 0, not cut) sets ``gap`` when the direction owes a marker afterwards: the operation
brought one, or its refusal skipped in-order bytes. Any other result that returns the array named
by the record while a marker is owed sets ``gap`` with ``seg_valid`` 0 as well. Dispatch keeps that
marker in the record. Dispatch replaces ``action`` and, when cro_tcpst gave ``REASON_NONE``, the
reason of a ``SEG_DATA`` packet or a ``SEG_DATAGRAM`` with the result's. ``fin_reached`` is set
when the in-order point has passed a FIN, held or cut through here, also for an array that the
record no longer names, and dispatch then closes the direction (``TCP_CLOSED``) as cro_tcpst does
for a FIN that it cuts through. ``stream_begun`` is set when the direction's own array has a drain
after the request, and dispatch then marks the stream as begun (``ctx_valid``). An offered
operation keeps its tag and ``cut_count`` until cro_seg takes it. A ``SEG_DRAIN_END`` for an array
that the record no longer names returns the record's own fields.

.. list-table:: Reasons of a SEG_DATA result
   :header-rows: 1
   :widths: 24 76

   * - Reason
     - When
   * - ``REASON_NONE``
     - Cut through or stored
   * - ``REASON_OTHER_LANE``
     - Stored in-order bytes, or an in-order FIN without payload, that arrived on the port that
       is not the direction's lane
   * - ``REASON_NO_BUFFER``
     - A ninth hole, a refused reservation, or a plan longer than 63 items (about 9 KB of new
       bytes in one packet)
   * - ``REASON_OLD_DATA``
     - Every byte of the packet lies before the in-order point that its quota flush set
   * - ``REASON_OUT_OF_WINDOW``
     - The array holds a FIN at f, and the kept bytes end after f (a byte at f or later, or a
       FIN after f). Or the packet has a FIN at e, its end, and the array holds a byte at e or
       later or a FIN after e. Nothing is stored or cut through, the array is unchanged, and the
       result has ``event_valid`` set with ``EVENT_OUT_OF_WINDOW``, which dispatch raises with
       the packet's own fields. Both checks come before the case decision, so they also refuse an
       in-order FIN and a datagram, whose chain dispatch then returns. A FIN retransmitted at f
       is handled like any other packet.

Cut-through counts
~~~~~~~~~~~~~~~~~~

A drain created by a packet that is itself cut through (a fill) must count that packet, whose
notice number is known only when dispatch issues the verdict. Such a result has ``count_needed``
set, and dispatch sends the notice number of the packet on ``count_valid``, ``count_seg_ptr`` and
``count_cut_count`` in the cycle after the verdict. The drain waits in ``DRAIN_WAIT`` until the
count arrives. A drain created when the previous one finishes keeps the finished drain's count,
because no packet of a direction is cut through while it has a drain, and because a
``SEG_DRAIN_END`` carries no record fields, so its own ``cut_count`` may belong to the other lane.
Every other drain takes ``cut_count`` from the operation that creates it, which already counts
every cut-through packet of its direction.

Cases
-----

The case of a ``SEG_DATA`` packet [s, e) is decided against the in-order point n and the
segments, all compared relative to n. A segment is touched when it overlaps the packet or is
adjacent to it. Segments wholly before n (queued for a drain) are never touched, except the
segment that ends exactly at n, which in-order bytes extend unless it is closed (`Root at the
in-order point`_).

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Case
     - Outcome
   * - Narrow
     - In order (s = n), no drain queued or running, the packet arrived on the lane's port, no
       gap is pending (``delivered`` = n) and e is at or before the first segment: cut through,
       n moves to e. A FIN held at e is reached, so the result carries end_of_stream for the
       packet's notice and the stream ends.
   * - Fill
     - As narrow, with e equal to the first segment's start: cut through, then the first segment
       becomes the head drain and n moves to its end. A packet that overlaps the first segment is
       stored instead, so that its overlapped bytes are compared.
   * - Prepend
     - The packet touches the start of a segment: new bytes are placed in new blocks that end at
       a block boundary. When the entries of the segment's first leaf and the new ones fit in 31,
       the new entries go in front of that leaf's, whose entries move back with their span
       offsets raised by the new bytes. Otherwise they are listed in one or two new leaves ahead of
       the first leaf. Of two new leaves the second holds 31 entries and the first the rest.
   * - Append
     - The packet touches the end of a segment: new bytes fill the free room of its last block,
       then new blocks from offset 0 in its last leaf, with a new leaf every 31 blocks.
   * - Merge
     - The packet touches two or more segments: each hole is appended to the segment before it,
       the last leaf of that segment is linked to the first leaf of the next, and the next
       segment's root entries are copied into the merged root. When the entries of the tail leaf
       and of the next segment's first leaf fit in 31, that first leaf's entries are copied behind
       the tail leaf's instead, with their span offsets raised by the tail leaf's span, and the
       tail leaf takes over its next pointer. This is decided at every hole of the packet. The
       next segment's root, and its first leaf if it was packed, are freed after the plan. A merge
       into the draining head segment extends its drain.
   * - New segment
     - The packet touches nothing: a new root and leaf, blocks from offset 0.

A packet that touches nothing when the direction already has eight holes (segments other than a
draining head) is not stored (``REASON_NO_BUFFER``). Its result has ``event_valid`` set with
``EVENT_NINTH_HOLE``, which dispatch raises with the packet's sequence number and payload length as
it arrived. The result's own fields are those of the request before any trim of cro_seg's quota
flush. In-order bytes lost this
way are skipped: n moves to e and ``delivered`` stays, so the next delivered byte carries a gap. A
FIN on the packet is held at e, which n has passed. The drain of the last segment then ends the
stream with end_of_stream, or, with no segment and no drain left, a stream end does (see `Flushes
and deletion`_). The eight holes and a draining head take at most nine entries. A quota flush can
leave further flushed segments queued, and closed segments can wait behind a drain (`Root at the
in-order point`_). A packet that finds all nine entries used is refused in the same way.

Overlapped bytes become ``ITEM_COMPARE`` items under first-wins and ``ITEM_OVERWRITE`` items under
last-wins, one per touched segment, with the segment's root. Bytes before n never reach
``cro_seg`` because cro_tcpst trims them.

Reservation
~~~~~~~~~~~

A store reserves its blocks, nodes and, for a direction without an array, one segment array in
one ``cro_buf`` request. ``reserve_quota`` is set only for a packet that starts after the array's
in-order point, because a packet at or before it adds nothing behind a hole (an in-order fill
that merges with the first segment makes that segment deliverable, so the quota count can only
fall). ``reserve_dir_blocks`` is the quota count,
the blocks of the segments that start after the in-order point. Segments that are queued, draining
or flushed do not count, because the pool pressure flush bounds them. The counts are exact: the plan
builder pops exactly the reserved pointers. A refusal stores nothing.

``RESERVE_QUOTA``, or a merged root that would list more than 31 leaves (`Root at the in-order
point`_ excepted), flushes the direction (``EVENT_QUOTA_FLUSH``, cause 0 or 1 in detail bits 25:24, blocks in bits 23:0). The event is raised
only when the flush moved the in-order point. A packet that ends after the new in-order point then
goes through the array pipe again as a new operation and is decided against the flushed array, whose
quota count is now zero. A packet that straddles the new point goes round without its bytes before
the point: its ``seq`` and ``length`` are cut to the kept bytes, and ``trim`` of the request, the
builder entry and the commit counts the bytes cut. The plan head still names the whole packet as it
arrives on the store stream, and every item's ``src`` is raised by ``trim``. A straddling packet is
thereby stored in order, and on the other port with ``REASON_OTHER_LANE``. A packet wholly before
the new point is answered with ``REASON_OLD_DATA``. A direction without segments after the in-order
point is not flushed, and the packet is refused. An out-of-order packet that alone exceeds the quota
is therefore refused after at most one flush. The other refusals (``RESERVE_POOL_EMPTY``,
``RESERVE_NODES_EMPTY``, ``RESERVE_ARRAYS_EMPTY``) are handled as refusals against the current one.

Reassembled datagrams
---------------------

A ``SEG_DATAGRAM`` goes through the array pipe, the case decision, the reservation and the plan
builder exactly as a ``SEG_DATA`` packet of the same bytes, with two differences. It is never cut
through, because its payload is already in the pool and no frame carries it, so an in-order
datagram is stored and drained like an in-order packet on the other port. Its result never carries
``REASON_OTHER_LANE``. Narrow, fill and the other cases, the ninth hole, the quota flush, old data
and the overlap items under either policy are those of ``SEG_DATA``. A refused datagram leaves its
chain to dispatch, which returns it to cro_frag. A datagram whose FIN has no kept bytes before it
and reaches the in-order point with nothing left to drain, where a packet would be cut through
with ``end_of_stream``, ends its stream with a stream end instead (`Flushes and deletion`_), with
end_of_stream in place of abort, and its result has action none.

The plan head of a datagram names its port and its chain (``datagram``, ``port``, ``chain``,
``chain_blocks``), and the plan table hands each such head, with ``length`` and ``after``, to the
store engine of that port through a queue of 8 per port (``gram_job_t``), so a datagram never
waits behind one of the other port. The queues have no ready toward the plan builder, so a
``SEG_DATAGRAM`` is admitted only while the datagram operations between admission and answer and
the heads in both queues together number fewer than 8.

The store engine turns the chain into the plan's store payload, which then runs as that of a
packet:

1. It waits until the plan named by ``after`` is done, so that the stream of its own port, which
   may still hold that plan, is never held by a datagram that waits for it.
2. It reads the first leaf and, for a chain of more than 31 blocks, the word of the second leaf
   that lists the last block. The kept bytes are the last ``length`` bytes of the IP payload, so
   they start ``skip`` bytes into the chain, the IP payload end less ``length``.
3. It holds the port's store stream at the next packet boundary and waits until the payload
   buffer has room for the datagram's ``length`` bytes.
4. It reads the blocks in order, one 4-beat read at a time (tag ``0x40``), starting at the beat
   that holds byte ``skip``, realigns every beat by ``skip`` mod 64 with the beat before it and
   writes the beats into the payload buffer. Blocks wholly before ``skip`` are freed without a
   read, every other block once its last beat has returned, and each leaf once its blocks are
   done.
5. It hands the packet to the head stage with the plan's index and releases the stream.

The plans of a port must reach its run stage in creation order, whatever carries their payload,
because the run stage starts a plan whose ``after`` it has taken without waiting. A datagram's
payload is ready long after its plan was created, so while a datagram of the port has not been
handed to the head stage, a packet on the store stream whose plan is younger than that datagram's
waits at its first beat. Older packets go on, including the one the datagram's step 1 may wait
for. Plans are ordered by their ring distance from ``plan_oldest``, which is exact because both
are live.

Every block and leaf of a stored datagram's chain is therefore freed by the store engine, and
the datagram's bytes are written to the blocks its plan reserved. A plan of a datagram differs
from a packet's only in where its payload comes from, so ``after`` ordering, internal rule 4 and
the compare of overlapped bytes (``EVENT_RETRANS_DIFFER``) hold unchanged.

Drains
------

The head segment drains once it starts at or before the in-order point. Creating the drain sets
``draining`` on entry 0, moves n to the segment's end and records the drain's gap, end of stream
(the held FIN is at the segment's end) and abort (the direction is aborting and this is its last
segment). The drain is pushed to its lane's ready list when every plan of the direction created
before it has been reported and its cut-through count is known, and stays in ``DRAIN_WAIT`` until
then.

Each lane has a ready list of 64 arrays on chip and a queue of four drains read from their
arrays. Arrays pushed while the on-chip list is full, or while earlier ones wait in DRAM, are
threaded through ``ready_next`` of their headers: the tail's header is written with the new array
(a link request through the array pipe) and the head is read back when the on-chip list has room
(an unlink request), one link request per lane at a time. A push therefore never waits for a pop,
and pops run from the on-chip list. Arrays that wait to be threaded sit in a queue of 16 per lane,
and operations, commits, reports and counts are admitted only while it has room for every push
that the requests already admitted still owe (`Array pipe`_). Link and unlink requests, which empty
that queue, are not held by it. A pop
reads the array through the array pipe, forms ``drain_t`` from the header and the head segment
(start, the published stop, the first leaf, entry 1, skip 0, and with a gap the bytes from
``delivered`` to the start in ``gap_bytes``) and marks the drain running. The
queue in front of the slots is searched by every extension. An extension of a drain behind the
offered one updates it in place and is not sent. The offered drain never changes while it waits,
so its extension is held in a pending register per lane and sent once the slot has popped the
drain, in a cycle in which the lane's extension port carries nothing else.

Bytes that extend the draining segment raise the drain's stop at once, and its published stop
when the plan that wrote them is reported. Publishing a running drain sends an extension with the
published stop. Reports of one direction arrive in creation order, and a report never lowers the
published stop.

A drain-done report is matched by flow ID and direction, and finishes the drain only when it names
the drain's current stop, that stop is published and its flags equal the published
end_of_stream and abort. Otherwise it is ignored and the slot waits for the extension. An
extension that changes nothing is never sent, because the slot would take it as new and report
again after cro_seg had already finished the drain. Finishing sends ``finish``, frees the segment's root, lowers the block count
by the segment's blocks and removes entry 0. The next drain is then created if the new head
segment is deliverable or the direction is being flushed.

Flushes and deletion
~~~~~~~~~~~~~~~~~~~~

A flush moves n to the end of the last segment and sets ``flushing``. The segments then drain one
after another, each pushed after the previous one finishes, with a gap marker over every hole.
In-order bytes that arrive meanwhile extend the last flushed segment and move n with it. A hole
opened after the flush is not part of it, and ``flushing`` clears when the last flushed segment
has drained. A drain that reaches a held FIN ends its stream with end_of_stream, never with
abort.
``SEG_FLUSH_ALL`` and ``SEG_DELETE`` handle the sender's direction and then, in a second pass,
the peer's, and set ``aborting``, so the last drain of each direction ends its stream with abort. A
running drain of the last segment is extended with abort. ``SEG_DELETE`` also sets ``dying``.
Dispatch takes both directions of the operation from the record as it was before the request
(``seg_dir_t`` of cro_tcpst), so a recreate deletes the old flow's arrays under the old flow ID.

A direction whose stream is still open but has nothing left to drain ends with a stream end, a
drain without a leaf (``entry`` 0) whose start and stop are the end of the delivered bytes and
whose abort is set. A direction without an array gets one when the pass's ``open`` flag is set
(``peer_open`` on the second pass). An array with no segment and no drain whose stream has not
ended is marked ended and gets a stream end under the same flag. A FIN without payload held in an
array does not begin the stream, so a direction that has sent only such a FIN gets no stream end.
The drain's ``seg_ptr`` field carries its lane in bit 0 and whether it
belongs to a deletion in bit 1, and its cut-through count is that of its own lane
(``cut_count`` for the sender, ``peer_cut_count`` for the peer). Stream ends wait in a queue of 16
per lane and go to the lane's slots ahead of the ready list, once no pop of the lane is in flight.
Their drain-done report has ``leafless`` set and is answered with a finish at once, without an
array. A deletion or valid RST is admitted only while those queues have room for the two stream
ends of every deletion or valid RST in flight.

A ``SEG_DATA`` or ``SEG_DATAGRAM`` whose refused in-order bytes carry n past its own FIN, or onto a
FIN held without payload, while the direction has no segment and no drain left, ends the stream in
the same way, with end_of_stream in place of abort and no deletion bit, and so does a
``SEG_DATAGRAM`` whose FIN ends its stream (`Reassembled datagrams`_). The answer to such a packet
is the only place where this stream end is made. A held FIN is known only once the array is read,
so every ``SEG_DATA`` and ``SEG_DATAGRAM`` counts one stream end from its admission to its answer,
with or without ``fin``, and is admitted only while the queues have room for it as well.

``data_room`` tells dispatch that a ``SEG_DATA`` or ``SEG_DATAGRAM`` offered now will be admitted,
and dispatch offers one only while it is set. It is set while the queues have room for two stream
ends beyond those counted and beyond a stream end in stage 4 of the array pipe, which has already
left the count but is not yet in its queue. While the operation is offered no other operation is admitted, and only
counted operations make stream ends, so the room cannot fall before the operation is admitted. A
data operation therefore never waits on the operation port in front of the drain-done reports
whose finishes free the drain slots that the queued stream ends need.

The result of a deletion that leaves anything dying has ``hold_handle`` set, and dispatch then
keeps the handle. ``cro_seg`` counts the dying arrays and the stream ends of each deleted flow
(16 flows at a time) and returns the handle with its next generation on ``handle_valid`` when the
last one is freed or finished. The first pass of a deletion counts the peer in advance, and the
second pass adds to that count or withdraws it, without returning the handle when the peer leaves
nothing dying, so the handle cannot come back between the passes.

An array is returned when it holds no segment, no drain is queued or running, no FIN is held unended
and every plan has been reported, by whichever request leaves it so, as long as no gap marker is
owed. A dying array, or one whose stream has ended, owes no gap and no FIN. An array that owes only
a gap marker (``delivered`` short of n, or ``drain_gap`` set with no drain) is returned only by an
operation whose record names the array, so that dispatch writes the marker into the record with the
result: a ``SEG_DATA`` answer or commit, or a ``SEG_FLUSH``. The result then has ``seg_valid`` 0 and
``gap`` set. Drain-done reports reach cro_seg without the record's fields, so an array emptied by
its last drain while a marker is owed stays until the next such operation. The record may otherwise
still name a returned array. A freed array keeps its cache
line with a cleared header (``live`` 0), so an operation whose record names an array that is no
longer its own (``live`` clear, or another flow ID or direction) is handled as for a direction
without an array, and its result clears ``seg_valid``. A FIN without payload at the record's
in-order point then takes no new array. On the lane's port it is cut through with end_of_stream.
On the other port it would pass the lane's packets if it were cut through, so it is answered with
``REASON_OTHER_LANE`` and the stream ends with a stream end on the lane that carries
end_of_stream. A FIN without payload that reaches the in-order point of an array with nothing to
drain ends the stream in the same two ways.

Drain-done reports are not ordered with their flow's packets. While the plan builder holds an
operation of a direction (``building`` set in the header), a drain-done report, flush or deletion
of that direction goes round the array pipe again until the commit clears it, because each of
them changes the segments that the commit is about to write.

Array pipe
----------

Every request that reads or writes a segment array goes through one pipe (``cro_seg_front``).
Stage 0 picks one request a cycle in the priority order fill, eviction, commit, retry of a request
other than an operation, second pass, retry of an operation, cut-through count, report, link or
pop, operation. An operation that meets a line whose plan is being built goes round as a second
pass until the plan's commit arrives, and that commit is a retry when the array was evicted while
the plan was built. Retries other than operations therefore go ahead of the second passes, and
the miss engine offers them before the retries of operations.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - Checks the tag of the array's cache line, parks the request on a miss and reads the line.
       Stalls while an earlier request to the same line is in stage 2 or 3, because the line is
       written at the end of stage 3 and a read in that cycle returns the old contents.
   * - 2
     - Tests the owner of the line, forms the image (the line, the fill's image, or a new array
       for a request without one) and decides the case (``cro_seg_decide``). The request, the
       line as read, the decision and its flags are registered.
   * - 3
     - Forms the image again from the registered line, applies the request (``cro_seg_apply``),
       settles the drain (``cro_seg_settle``) and writes the line, its tag and flags, and the
       second-pass and deletion queues.
   * - 4
     - Holds the registered results, hand-overs, pushes, extensions, finishes, frees and events.

A fill takes its image from its fetch slot in stage 2, which then releases the slot
(``fill_done``). A commit is held by the plan builder until it leaves stage 3 (``commit_done``),
because stages 1 to 3 read it.

Stages 2 to 4 never stall, so each request is admitted only while the structures it can fill have
room for everything in flight: the ready lists' spill queues, the park queue and the free queues
for every operation, commit, count and report, the plan builder for ``SEG_DATA`` and
``SEG_DATAGRAM`` only, and the queues of stream ends for ``SEG_FLUSH_ALL``, ``SEG_DELETE``,
``SEG_DATA`` and ``SEG_DATAGRAM`` only. Links and unlinks, which empty the spill queues, and pops
wait only for the park queue. Operations, and commits that flushed for the quota, also wait for an
empty second-pass queue, because they may go round again. The margins are listed below. A request
taken in stage 0 is counted with those in flight.

Pushes to the ready lists are counted per request instead (``push_owed``), because a request can
park in the miss engine for any length of time. From its admission until its last pass leaves
stage 4, an operation, commit, report or count owes one push, and a deletion or valid RST with a
peer direction to flush, or a commit that flushed for the quota, owes two. A request keeps what it
owes while it is parked or goes round again, so a retry or second pass never waits for the spill
queues. A deletion that waits for the dying table owes nothing until it is taken from its queue,
which it is only while the spill queues have room, so the drain-done reports that release the
table are still admitted while it waits.

.. list-table:: Admission margins
   :header-rows: 1
   :widths: 24 10 26 40

   * - Queue
     - Depth
     - Admits while
     - Counted in flight
   * - Free roots, free arrays
     - 8 each
     - 3 or fewer queued
     - One root and one array from each of stages 1 to 4 and the request taken
   * - Plan builder (``cro_seg_reserve``)
     - 16
     - Queued, parked and in busy fetch slots together 8 or fewer
     - Four pipe stages and four second passes
   * - Park queue (``cro_seg_miss``)
     - 16
     - 8 or fewer queued
     - Stage 1, the request taken and four second passes. Requests park only in stage 1.
   * - Spill queue, per lane
     - 16
     - Queued arrays and owed pushes together 14 or fewer
     - The pushes owed and two for the request taken
   * - Second passes
     - 4
     - Empty
     - Stages 1 to 3 and the request taken
   * - Deletions waiting for the dying table
     - 5
     - 1 or fewer queued
     - The deletions in stages 1 to 3 and the one taken
   * - Stream ends, per lane
     - 16
     - Owed stream ends and 2 fit in the free entries
     - Counted from admission to stage 3, see ``data_room``
   * - Datagram plans, per port
     - 8
     - Unanswered datagrams and queued plans fewer than 8
     - Counted from admission to the answer

The dying table holds 16 flows. It is checked in stage 3 and updated from stage 4, so two free
entries cover the deletion checked and one in stage 4. A deletion whose first pass finds fewer than
two free entries, or six or more returned handles waiting, changes nothing and waits in the queue
of deletions, apart from the second passes, and goes round again once the table has room. A
deletion is admitted only while that queue has room for it, and the room stays up while one
deletion waits, so it does not fall while dispatch offers a second one. Drain-done operations,
pops, reports and counts never wait for the table, so the drains of the dying arrays finish and
release their entries while the deletion waits. ``delete_room`` tells dispatch that both the
stream-end queues, counted as for ``data_room``, and this queue have room, and dispatch offers a
deletion or valid RST only then, with at most two deletions unanswered, so neither waits on the
operation port in front of the drain-done reports that make the room.

The cache is direct-mapped by the array number. A request whose array is not in its line parks,
so other flows pass it. The miss engine hands parked requests in order to eight fetch slots. A
slot taken for a line that an earlier slot is working on waits until every such slot is free, so
the slots of one line work in the order they were taken while the queue behind them moves on. A
waiting slot whose array is already in the line goes first once no slot works on the line,
because otherwise two live arrays of one line would evict each other for every request. Only one
slot of a line starts at a time. A slot first evicts the line's array through the array pipe,
which invalidates the line in pipe order, and writes it back (four beats on ``CLIENT_SEG``) if it
was dirty, then reads the wanted array (one four-beat read, tagged with the slot), fills the line
and sends the request again. One eviction at a time holds the write-back buffer. A slot judges its
line only once no request in stages 1 to 3 holds that line (``pipe_lines``), so an install or
write already in the pipe is never overtaken by the fill.

A new array is installed in its line by its commit without a read. If the line holds another
dirty array, the commit hands the old image to the write-back buffer in the same pass and the
miss engine writes it back without a slot. This is done only while no slot is working on the line
and no eviction holds the buffer or is waiting for it, otherwise the commit parks and a slot
evicts the line first. A slot that wants the buffer waits for that write-back as for another
eviction, so the old array is never read from DRAM before it has been written. The plan builder
waits for each commit, so a commit that parked would hold every store behind it for a fetch.

Nearly every operation on an existing array misses at line rate, because the next frame of a
direction comes thousands of cycles after its last one, and a fetch takes about 145 cycles with
the 120-cycle DRAM model. The verdict of a packet waits for its operation, and the packet ring of
a port is reclaimed in arrival order, so the time an operation spends in the unit is what the
ring has to cover (512 beats, about 1,000 cycles at line rate). In the full-length run of
``dv/tests/top/test_top.py::test_line_rate_out_of_order[10]`` (``CRO_MEASURE=1``) the 757
operations took a median of 28 cycles and at most 673, and all eight fetch slots were busy for
162 of 29,455 cycles.
``CRO_PROBE=1`` adds the occupancy of the queues from the ingress ring to DRAM to the results of
the line-rate runs (``dv/tests/top/top_probe.py``).

Plan builder
~~~~~~~~~~~~

Operations that store bytes leave the pipe for the plan builder. It reserves (one request to
``cro_buf`` at a time), then builds the plan one item a cycle, popping each pointer in the cycle
that uses it, and finally sends a commit back through the pipe with the new segments. The commit
merges them into the current line, so reports and pops that changed the header in the meantime
are kept. The entries are written back from the builder's copy, taken before the hand-over pass
settled the line. This loses nothing, because only the settle step changes entries outside a
commit (it sets ``draining`` when it creates a drain), a drain is created on the write that makes
the head reachable, and a hand-over pass does not move the in-order point. While the builder holds
the operation, the passes that change entries wait for the commit. The reservation of the next
operation overlaps the building of the current one. The
queue and the reservation are held in ``cro_seg_reserve`` and the builder in ``cro_seg_back``, which
instantiates it.

Operations wait for the builder in a queue of 16 entries, which never refuses one. A parked
operation comes back through a retry of the miss engine, which nothing holds, so the queue's
admission margin counts the parked requests and busy fetch slots (`Array pipe`_).

Store plans
-----------

Every packet that ``cro_seg`` accepts for storing gets one plan. The verdict carries the plan's
index (``plan_t``), and so does ``pay_meta_t.plan`` on every beat of the packet's store payload.
A plan consists of a head in the plan table and a run of consecutive items in the item ring.
Plans are allocated in the order ``cro_seg`` creates them, from a ring of 256 entries, and items
from a ring of 1,024. An entry of either ring is reused only after it and every older entry have
been reported issued, so the order of creation is also given by a plan's 9-bit ring position
(``plan_seq_t``).

.. list-table:: plan_head_t
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - ``flow_id``, ``dir``
     - Direction of the packet, for ``EVENT_RETRANS_DIFFER``
   * - ``array``
     - Segment array of the direction
   * - ``seq``, ``length``
     - Sequence number of the first payload byte on the store stream, and the bytes on it
   * - ``policy``
     - Overlap policy of the packet
   * - ``overlap``
     - The plan has ``ITEM_COMPARE`` or ``ITEM_OVERWRITE`` items
   * - ``first``, ``items``
     - Index of the first item in the item ring, and the number of items (1 to 63)
   * - ``after_valid``, ``after``
     - Ring position of the direction's previous plan, valid when that plan had not been
       reported issued when this one was created

.. list-table:: plan_item_t
   :header-rows: 1
   :widths: 18 82

   * - Kind
     - Meaning
   * - ``ITEM_WRITE``
     - New bytes: ``bytes`` (1 to 256) payload bytes from stream offset ``src`` are written to
       ``entry.block`` at byte ``offset``, and ``entry`` is written to word ``word`` of leaf
       ``leaf``. ``entry`` already counts the new bytes.
   * - ``ITEM_COMPARE``
     - First-wins overlap: ``bytes`` payload bytes from ``src`` are compared with the buffered
       bytes from sequence number ``seq`` on, found through root node ``root``. The buffered bytes
       are kept.
   * - ``ITEM_OVERWRITE``
     - Last-wins overlap: as ``ITEM_COMPARE``, and the payload bytes then replace the buffered
       ones in place.
   * - ``ITEM_WORD``
     - Word ``word`` of node ``node`` is written with ``value`` (leaf headers, root entries and
       root headers).
   * - ``ITEM_COPY``
     - Words 1 to ``count`` of node ``from`` are copied to words ``at`` to ``at + count - 1`` of
       node ``to``, with ``span`` added to bits 52:40 (``span_offset``) of every word. With
       ``header`` set, word 0 of ``to`` is also written with word 0 of ``from``, its count (bits
       4:0) replaced by ``at - 1 + count``. Used when a packet merges segments (root entries,
       ``span`` 0, or the leaf entries of a packed leaf with ``header``) and to move a leaf's
       entries back behind a prepend (``from`` equal to ``to``, with ``header``).

``ITEM_WRITE`` and ``ITEM_WORD`` also carry ``fresh``. The plan builder sets it on the first item
of a plan that writes a node popped for that plan (a new leaf or a new segment's root), and the
rest of the node is then written as zero. Every reader of an index node reads all four of its
lines, and a line last written before a reset must not be read (:doc:`interface`, "Reset and
bring-up"). A node whose first item is an ``ITEM_COPY`` gets no ``fresh`` item, because the zeros
would erase the copied words. The present builder never copies into a node it has just popped.

An overlap item is resolved against the index as it was before the plan, and the plan builder
emits overlap items first. A plan's own node words describe only new bytes, and the nodes that a
merge copies from are not freed before the plan is issued. Other items may run in any order,
except that a copy that moves a leaf's entries comes before the writes of the new entries in front
of them, and a root copy comes before the word that replaces the first entry it wrote. The store
engine runs every plan's items in the order of the plan. An overlap
item may cross block and leaf boundaries. Bytes of the stream that no item names (old bytes after
a flush moved the in-order point) are dropped.

``cro_seg`` acts on a report only once the plan's store has been committed to the segment array,
because the store engine can read and report a plan before the array pipe has written the array
that names it. The store engine reports a plan as issued on ``issued_valid`` once every write of
every item,
payload and node words alike, has been accepted by ``cro_mem``. The rules it follows are:

1. A plan whose ``after`` plan is not done waits before its first item (internal rule 4). A plan
   without overlap items whose ``after`` plan was made for the same port does not wait, because
   the port runs its plans in order. The run stage takes one plan at a time, so a waiting plan
   holds every later plan of its port, of any direction, while the head stage and the payload
   buffer go on filling the four slots.
2. A plan is reported only after its ``after`` plan is done, so plans of one direction are
   reported in the order they were created.
3. A plan is done when its ring position is older than ``plan_oldest`` or its bit of
   ``plan_issued`` is set (``cro_seg_pkg::plan_done``).
4. Every overlapped byte is compared. A difference anywhere in a plan raises one
   ``EVENT_RETRANS_DIFFER`` with the flow, the direction, the sequence number of the first
   overlapped byte, the overlapped byte count in bits 13:0 of the detail and the policy in bit 14.

``cro_seg`` acts on a report as follows. Drains that cover bytes of the plan are pushed to their
ready list, extensions that cover them are sent, and a root that a merge copied from is freed.
Blocks are never freed by ``cro_seg``. A drain slot frees them after reading.

.. list-table:: Store engine ports of the plan table
   :header-rows: 1
   :widths: 26 10 64

   * - Signal
     - Dir
     - Meaning
   * - ``plan_read_valid``, ``plan_read_plan``
     - in
     - Read of a plan head, answered on ``plan_read_head`` in the next cycle
   * - ``item_read_valid``, ``item_read_index``
     - in
     - Read of an item, answered on ``item_read_data`` in the next cycle
   * - ``issued_valid``, ``issued_ready``, ``issued_plan``
     - in, out, in
     - Issue report of one plan
   * - ``plan_issued``
     - out
     - One bit per ring entry, set from the report until the entry is allocated again
   * - ``plan_oldest``
     - out
     - Ring position of the oldest plan not yet reclaimed

DRAM clients
~~~~~~~~~~~~

``CLIENT_SEG`` belongs to the control half and carries only segment-array fills and write-backs.
Payload writes, node words, node copies and the root and leaf reads of overlap look-ups use the
store client of the port the packet arrived on (``CLIENT_STORE0`` or ``CLIENT_STORE1``), so a
plan's report covers its node words as well as its payload.

Store engine
------------

``cro_seg_store`` holds one engine per port (``cro_seg_store_port``) and shares the plan-table
read ports, the issue report and the event output between them, granting each in turn. An engine
takes the store payload of its port, runs the plans of its packets in stream order and hands every
write to its own cro_mem client. The engines of the two ports run independently, except that a
plan may wait for a plan of the other port.

Each engine has three parts:

* The payload buffer holds up to 256 beats in two RAM banks of even and odd beats, so that any two
  neighbouring beats are read in one cycle. A packet is handed on once its last beat is in. A read
  returns 64 payload bytes from any byte address of the packet, rotated out of the two beats, and
  is what realigns payload bytes to block offsets.
* The head stage reads the plan head of each complete packet and places it in one of four slots.
  Slots are reported in the order they were filled.
* The run stage executes one plan at a time, reading its items two ahead. Items may come in any
  order, because every item addresses the payload by its own ``src``.

The payload buffer is ``cro_seg_store_buffer``, the slots and reports are kept by
``cro_seg_store_slots``, the root search of an overlap walk is ``cro_seg_store_root``, the
returns of its block reads are handled by ``cro_seg_store_return`` and the chain reads of
datagrams by ``cro_seg_store_gram``. The walk has the read port first, and chain reads take the
cycles it leaves. The sources are listed in
``rtl/seg/store.f``.

Items
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Kind
     - Execution
   * - ``ITEM_WRITE``
     - One write beat per 64-byte part of the block that the piece covers (1 to 4), with the
       strobes of the piece's bytes. The leaf entry goes into the pending node beat.
   * - ``ITEM_WORD``
     - The word goes into the pending node beat.
   * - ``ITEM_COPY``
     - A 4-beat read of node ``from``, shifted by ``at - 1`` words, ``span`` added to the span
       offset of every word, and written to node ``to`` with the strobes of words ``at`` to
       ``at + count - 1`` (1 to 4 beats).
   * - ``ITEM_COMPARE``, ``ITEM_OVERWRITE``
     - The overlap walk below.

A ``fresh`` item first writes the other three lines of its node with zero and full strobes, and
its own word then enters the pending node beat with the strobes of the whole line. A new node
therefore costs three write beats more than the words in use.

The pending node beat collects leaf entries and node words while they fall in the same 64-byte
line, so the entries of consecutive blocks of a leaf cost one write beat between them. It is
written when a word of another line arrives, before a copy or a walk, and at the latest while the
next plan starts. It counts as a write of the plan that filled it.

An overlap walk reads the root (4 beats) and takes the entry with the greatest start at or before
the first overlapped byte. Root entries are not sorted, and only entries less than 2^13 bytes
before the byte take part, because a leaf spans less than that. The walk then reads the leaf and
marks every entry that holds overlapped bytes. Each marked entry becomes one read of the beats of
its block that hold those bytes, with up to four reads in flight (tags 0 to 3; node reads use tag
128). Bytes past the end of the leaf start the search again from the root already read. Every
returned beat is compared byte by byte with the realigned payload, and under
``ITEM_OVERWRITE`` it is written back with the payload bytes and the strobes of the overlapped
bytes. A returned beat never waits, because room in the write queue is reserved for it when its
read is issued.

Order and waits
~~~~~~~~~~~~~~~

``after`` names the direction's previous plan. Plans of one port are taken in creation order,
datagrams included (`Reassembled datagrams`_), and handed to cro_mem in that order. cro_mem keeps
the order of one client's writes and puts a read behind every write it has accepted, so only a
previous plan of the other port, or writes that are still queued, can be missed. The engine
therefore waits as follows:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Plan
     - Runs once
   * - Without overlap items, ``after`` taken by this engine
     - at once
   * - Without overlap items, ``after`` from the other port
     - ``after`` is done. No write of the plan, node words included, is issued before.
   * - With overlap items
     - ``after`` is done, wherever it came from, so the root and leaf reads and the compares see
       every earlier write (internal rule 4)
   * - ``ITEM_COPY``
     - its node read waits until ``after`` is done

The waiting plan holds the run stage of its port, so later stored packets of that port, of any
direction, wait behind it. The port's store stream keeps taking beats while the payload buffer has
room for 256 beats and the packet queue for 16 packets, and the ring read-out of other packets
stalls only once these are full. A wait lasts until the other engine has issued one older plan,
and that engine never waits for a younger one, so waits cannot form a cycle. A packet held behind
a datagram of its port waits only for that older datagram, whose chain read waits for an older
plan and for buffer room that older plans release.

A plan is reported on ``issued_valid`` once all its items have run, every write beat has been
accepted by cro_mem and every block read has returned. Plans are reported in the order the engine
took them. A plan whose compares found a difference first raises ``EVENT_RETRANS_DIFFER`` with the
fields given in the store plan rules above. Its payload space is released with the report.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - logic
     - Clock and synchronous active-low reset
   * - ``base_block_pool``, ``base_link_table``
     - ``mem_addr_t``
     - Region bases from ``cfg_t``
   * - ``store[2]``
     - ``cro_pay_if.sink``
     - Store payload of each port, ``pay_meta_t.plan`` on every beat
   * - plan-table signals
     - see the table of store plans
     - Head and item reads, issue reports, ``plan_issued`` and ``plan_oldest``
   * - ``event_valid``, ``event_ready``, ``event_data``
     - logic, ``event_t``
     - ``EVENT_RETRANS_DIFFER``, to be merged into the unit's event output
   * - ``store_rd[2]``, ``store_wr[2]``
     - ``cro_mem_*_if.client``
     - ``CLIENT_STORE0`` and ``CLIENT_STORE1``. Writes ask for no completion.

.. list-table:: Storage of one engine
   :header-rows: 1
   :widths: 40 20 40

   * - Structure
     - Entries
     - Bits
   * - Payload buffer (RAM, two banks)
     - 256 beats
     - 2 x 128 x 512
   * - Packet queue
     - 16
     - 16 x 24
   * - Write queue (RAM)
     - 32 beats
     - 32 x 618
   * - Plan slots
     - 4
     - heads and counters, about 4 x 240
   * - Root and leaf of a walk or copy
     - 2 nodes
     - 2 x 2,048 flip-flops
   * - Block list and previous beat of a datagram's chain
     - 31 blocks, 1 beat
     - 31 x 23 + 512 flip-flops

Throughput
~~~~~~~~~~

A port's engine hands at most one write beat a cycle to cro_mem. Packets of 1,024 bytes stored as
four whole blocks of one leaf, with cro_mem, the plan table and the event queue never stalling,
were taken at 0.776 beats a cycle (``dv/tests/unit/seg_store/test_seg_store.py``,
``stream_rate``). Each such plan needs 16 data beats and one node beat, and about four cycles
pass between plans.

Checks and testbench
~~~~~~~~~~~~~~~~~~~~

``cro_seg_store_chk`` is bound to every engine. It asserts that requests and reports hold until
taken, that a read stays within one block, that plans are reported in the order the engine took
them and only by that engine, that a plan runs only after its wait and writes only while it runs
(a pending node beat of the plan before excepted), that node reads wait for ``after``, that every plan starts only once its ``after`` is done or has
started in the same engine (so the plans of one direction start in creation order), that block
returns match a read in flight, that the write queue never overflows, that no count drops below
zero and that a reset leaves every plan slot empty with no count or flag set.

``tb_cro_seg_store`` holds ``cro_seg_store`` alone. ``dv/tests/unit/seg_store`` plays the plan
table and a DRAM that returns reads after 8 to 200 cycles in any order, and checks the DRAM image,
the events and the reports against a reference that applies each plan in creation order. Its
tests are ``piece_layouts`` (pieces at every offset, length and source alignment, items in random
order, both ports), ``backpressure`` (the same with cro_mem, the plan table and the event queue
mostly stalled), ``compare_and_overwrite`` (equal and differing compares and overwrites across
blocks and leaves of unsorted roots of up to 24 leaves, with new bytes in the same plan),
``rule4_wait`` (a plan waiting for a plan of the other port whose payload comes 300 cycles late),
``root_copy`` (root entries, and leaf entries whose span offsets move), ``reset_mid_traffic``,
``stream_rate``, ``overlap_after_new_segment``, ``datagram_chains``, ``fresh_nodes``,
``datagram_order`` and ``datagram_queue``.
``overlap_after_new_segment`` stores new segments as the plan
builder writes them, each behind a long store and followed by a store of another direction on the
same port and an overlap of the new segment, with writes accepted on 30% of cycles, and checks every
node word of a plan in the DRAM image when the plan is reported. ``datagram_chains`` hands 36
datagram plans to both engines, each with a chain of one or two leaves built as cro_frag builds
it (TCP headers of 20 to 60 bytes, 1 to 9,156 bytes of payload, trims inside and past the first
blocks), 40% of them behind the previous plan, between stream packets of both ports, and checks
the DRAM image and that every block and leaf of every chain is freed exactly once.
``fresh_nodes`` fills 1,000 nodes with random bytes, as if written before a reset, and stores 40
new segments of 1 to 9,000 bytes (one or two leaves) in the item order of the plan builder, with
``fresh`` on the first item of every new node, between stream packets of both ports and with
writes accepted on 40% of cycles. Besides the DRAM image, in which the unused words of every new
node must read zero, it checks that all four lines of each new node were written with full
strobes before its plan was reported. ``datagram_order`` sends 15 datagrams, each followed on its
port by one or two packets of its direction, and every third by a datagram of the other port
between them. Every plan of a direction rewrites one leaf header, and the packets reach the stream
while the chain reads (60 to 200 cycles each) are still running, so the DRAM image holds the
last plan's header only if the plans ran in creation order. ``datagram_queue`` sends 15 pairs of
datagrams of one direction on the two ports, each pair followed by one or two packets on the port
of its second datagram, which waits for the first while the packets are on the stream.

Segment array
-------------

A segment array is the image of ``seg_array_t`` in 256 bytes: bit b of the image is bit b mod 8 of
byte b / 8, so word w holds bits 64w + 63 to 64w, little-endian. The header takes bits 307:0 and
entry k bits 308 + 192k + 191 to 308 + 192k, for k from 0 to 8. Bits 2047:2036 are zero.
The first ``count`` entries are valid, in ascending sequence order. A segment ends at
``start + length``.

.. list-table:: Header (seg_header_t)
   :header-rows: 1
   :widths: 12 26 62

   * - Bits
     - Field
     - Meaning
   * - 307:276
     - ``flow_id``
     - Flow ID of the direction, used to match drain-done reports
   * - 275
     - ``dir``
     - Record direction
   * - 274
     - ``lane``
     - Lane of the direction, written by every commit and every cut. An array made for a FIN
       held before the direction carried payload starts with lane 0.
   * - 273:242
     - ``isn``
     - Initial sequence number, for the stream offset of a drain
   * - 241:210
     - ``next_seq``
     - In-order point, returned in every result
   * - 209:206
     - ``count``
     - Valid entries, including a draining head segment
   * - 205:182
     - ``blocks``
     - Blocks holding buffered or queued bytes, without the earlier leaves of a running drain
       (`Root at the in-order point`_), reported to cro_age
   * - 181
     - ``fin_valid``
     - A FIN is held
   * - 180:149
     - ``fin_seq``
     - Sequence number of the held FIN
   * - 148:147
     - ``drain``
     - ``DRAIN_NONE`` 0, ``DRAIN_WAIT`` 1, ``DRAIN_QUEUED`` 2 or ``DRAIN_RUNNING`` 3
   * - 146:115
     - ``drain_published``
     - Stop that the slot may read up to
   * - 114
     - ``published_end_of_stream``
     - The published stop ends the stream at a FIN
   * - 113
     - ``published_abort``
     - The published stop ends the stream with abort
   * - 112
     - ``drain_plan_valid``
     - The drain waits for ``drain_plan`` to be reported
   * - 111:103
     - ``drain_plan``
     - Ring position of the plan the drain waits for
   * - 102:71
     - ``delivered``
     - Sequence number up to which bytes are delivered or queued for a drain. A new drain
       leaves it at the start of its gap until the pop, which moves it to the drain's stop.
   * - 70
     - ``drain_gap``
     - The drain starts with a gap marker. With no drain, a marker taken over from the record
       is owed, which the next drain starts with; a finish clears it.
   * - 69
     - ``drain_end_of_stream``
     - The drain ends at the held FIN
   * - 68
     - ``drain_abort``
     - The drain ends the stream with abort
   * - 67
     - ``drain_counted``
     - ``drain_cut_count`` is known
   * - 66:35
     - ``drain_cut_count``
     - Cut-through count of the drain (internal rule 1)
   * - 34
     - ``flushing``
     - The direction is being flushed
   * - 33
     - ``aborting``
     - The last flushed drain ends the stream with abort
   * - 32
     - ``ended``
     - The stream has ended
   * - 31
     - ``dying``
     - The flow was deleted, the array is freed after its last drain
   * - 30
     - ``ctx_valid``
     - The direction has a saved scanner context
   * - 29
     - ``live``
     - The array belongs to ``flow_id`` and ``dir`` (clear once freed)
   * - 28
     - ``building``
     - The plan builder holds an operation of the direction
   * - 27:10
     - ``ready_next``
     - Next array of the lane's ready list in DRAM
   * - 9
     - ``last_plan_valid``
     - A plan of the direction has not been reported
   * - 8:0
     - ``last_plan``
     - Ring position of the direction's last plan

.. list-table:: Entry k (seg_entry_t), bits relative to 308 + 192k
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Meaning
   * - 191
     - ``draining``
     - The segment is being drained (entry 0 only)
   * - 190:181
     - ``blocks``
     - Blocks of the segment
   * - 180:149
     - ``start``
     - Sequence number of the first byte
   * - 148:131
     - ``length``
     - Bytes in the segment
   * - 130:110
     - ``root``
     - Root node
   * - 109:105
     - ``root_count``
     - Leaves listed in the root
   * - 104:84
     - ``head_leaf``
     - First leaf
   * - 83:63
     - ``tail_leaf``
     - Last leaf
   * - 62:58
     - ``tail_count``
     - Entries in the last leaf
   * - 57:53
     - ``head_count``
     - Entries in the first leaf
   * - 52:40
     - ``tail_span``
     - Bytes covered by the last leaf
   * - 39:17
     - ``tail_block``
     - Last block
   * - 16:9
     - ``tail_first``
     - Offset of the first valid byte of the last block
   * - 8:0
     - ``tail_bytes``
     - Valid bytes of the last block

The DRAM copy is current only for arrays that are not in the cache. A line is written back when
it is evicted, so a testbench that reads arrays from DRAM sees each array as it was at its last
eviction. The index nodes follow :doc:`interface` and are written by the store engine: leaf word 0
is ``leaf_header_t``, leaf words 1 to 31 ``leaf_entry_t``, root word 0 the number of leaves in bits
4:0 and root words 1 to 31 ``root_entry_t``. Root word 1 lists the first leaf and word
``root_count`` the last one. The others are not sorted, and a look-up takes the entry with the
greatest start at or before the byte. A prepend that adds leaves writes the first new one to word
1 and moves the old first leaf to the last leaf's word, whose entry goes to the new last word. A
merge copies the next root behind the last word, or, when it packs the next segment's first leaf,
onto the last word, which is then rewritten with the packed tail leaf.

A root fills when a store would make it list more than 31 leaves, and the direction is then
flushed (``EVENT_QUOTA_FLUSH``, cause 1). This applies to segments after the in-order point only. The decision is made before the reservation, so a store
that both fills the root and exceeds the quota raises cause 1. Appends fill every leaf but the
last, a prepend packs into the first leaf whenever the entries fit, and a merge packs at every hole
whenever they fit. Every two neighbouring leaves of a segment therefore hold at least 32 entries,
whatever the arrival order, and a root of 31 leaves lists at least 481 blocks. A run of
descending packets of one block each fills every leaf, so its root lists 961 blocks when it is
full. The bound is met by segments of a one-entry leaf ahead of a full one, merged through holes
that fit in the room of the last block, which give leaves of 1, 31, 1, 31 and so on.

Root at the in-order point
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every byte of the segment that ends at n (the draining head, or the last flushed segment while a
flush drains) lies before n, so no overlap walk reads its root again. A store whose first touched
segment ends at n therefore restarts that root. ``root_count`` starts again at 1 with the tail leaf
in word 1, leaves added by the store follow it, and the roots of segments merged into it are freed
without being copied. Such a store fills the root, and flushes the direction with cause 1,
only when the restarted listing and the roots of the segments it merges would pass 31 leaves.
In-order bytes that only extend the segment never fill it.

When the segment is the head of a running drain (``DRAIN_RUNNING``), the slot follows the leaf chain
on its own and needs nothing more from the entry than its stop. After such a store, once the tail
leaf starts at or before n, entry 0 describes the tail leaf alone: ``start``, ``length``,
``blocks``, ``head_leaf`` and ``head_count`` are those of the tail leaf. The blocks of the earlier
leaves leave the header's ``blocks`` with the commit, whether or not the slot has freed them yet,
and the finish lowers it by the blocks of the tail leaf only. A drain that waits or is queued, and
the last flushed segment, keep their whole segment, because the pop reads the segment's start and
first leaf.

The entry's ``blocks`` (10 bits) and ``length`` (18 bits) must therefore be guarded. For the
segment S that ends at n, the case decision bounds the entry that the store would leave:

* blocks: the blocks of S and of every segment the packet touches, one more block for each of
  them, and the packet's length rounded up to blocks, at most 1,024,
* length: the lengths of S and of every segment the packet touches, and the packet's length, at
  most 262,143 bytes.

A store that fails either bound closes S. It reserves nothing and its commit has outcome
``STORE_FLUSHED`` with ``close_point`` set, and the packet goes through the array pipe again with
``close`` set in its request, without a flush. The case decision then passes over S as it passes
over a queued segment. S keeps its entry, its drain and its stop, and the bytes start a new
segment at n behind it, or are prepended to the next segment when they reach it. The bound is
taken before the store and before any rebase, so a head of a running drain is closed as well when
a merge could take its entry past the range. In-order bytes on the other port keep
``REASON_OTHER_LANE``.

The new segment starts at n, which then moves to its end. It is the only segment that can start
where another one ends, and it always starts at or before n. It drains without a gap once the
closed segment's drain has finished: the finish removes S, the new head starts at or before n, so
its drain is created at once with the finished drain's cut-through count, and ``delivered`` is
already at its start. A FIN held at its end ends the stream with that drain.

Checkers
--------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Checker
     - Properties
   * - ``cro_seg_front_chk``
     - Every written array is sorted, disjoint and non-adjacent, except that a segment may start
       where the one before it ends when it starts at or before n, with no empty segment; only
       entry 0 drains and a drain state other than none has it; a pop takes a queued drain; a
       request answers or goes to the plan builder, never both; a stream end has entry 0, start
       equal to stop and exactly one of abort and end_of_stream set; every stream end was counted
       when its operation was admitted; only a deletion waits for the dying table, and its queue
       never overflows; ``data_room`` implies the room that admits a data operation and falls
       only in a cycle in which an operation is admitted; every push to a ready list was owed by
       its request, and no request releases more than it owes.
   * - ``cro_seg_back_chk``
     - Pops stay within the granted reservation and all are taken before the commit; one
       reservation at a time; reservation and plan allocation hold until taken; items follow the
       allocation; a root or leaf is popped only once the node of the same kind popped before it
       has had its first write, which the new-node flag of the items relies on.
   * - ``cro_seg_order_chk``
     - Every commit and every written line is sorted, disjoint and non-adjacent under the same
       exception, and owns its nodes and blocks once; a hand-over pass writes the entries it
       read; the entries the builder was handed are still the line's when its commit arrives.
   * - ``cro_seg_plan_chk``
     - A report names an allocated plan not yet reported; the ring holds at most 256 plans;
       handshakes hold.
   * - ``cro_seg_store_gram_chk``
     - A reset leaves the chain reader idle; reads, frees and the packet hand-off hold until
       taken; a job is taken only while idle; no read and no hold of the store stream while the
       reader waits for ``after``; the payload buffer is written only while the stream is held
       between packets and never past the packet's beats; the packet is handed on whole; only
       blocks and leaves are freed. ``cro_seg_store_chk`` also asserts that the stream is not
       ready while the chain reader holds it.

Testbench
---------

``tb_cro_seg`` holds ``cro_seg_ctrl`` with ``cro_buf`` and exposes the plan table, the drain ports
and three DRAM clients. ``dv/tests/unit/seg`` drives it with a DRAM model, a stand-in for the store
engine that reads every plan and reports it after a set delay, and drain slots that report
drain-done after a set delay and again after every extension. Expected actions, reasons,
in-order points, written and compared byte counts and drains come from a small model of the rules
above in the test. Every pop and extension is checked
against the plans the stand-in has reported: it may cover only bytes whose plans have issued.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Sequence
   * - ``five_cases``
     - New segment, prepend, append, merge, narrow, fill, and a last-wins overlap
   * - ``ninth_hole``
     - Eight holes, a ninth refused with its event on the result (the packet's sequence number and
       length), then a packet joining two segments
   * - ``merge_racing_drain``
     - A merge into the running head drain whose plan issues after the slot's drain-done at the
       old stop (``seg_merge_extend_order``), and the same merge while the drain is offered to a
       busy lane, sent as an extension after the pop
   * - ``dying_array``
     - Deletion with a running drain, the last drain with abort, the handle returned last
   * - ``dying_table_full``
     - Eighteen flows deleted while their drains run, more than the dying table holds, and
       every handle and array returned
   * - ``stream_ends``
     - A valid RST and a deletion of directions with nothing buffered: one stream end with abort
       per open direction on its own lane, finished at once, and the deleted flow's handle
       returned after its stream end
   * - ``quota_flush``
     - A store over ``DIR_QUOTA``: flush with gaps, then the packet stored behind the new
       in-order point, and a packet continuing the last flushed segment stored in order
   * - ``quota_flush_straddle``
     - A store over ``DIR_QUOTA`` that straddles the in-order point set by its flush: its bytes
       after the point extend the last flushed segment, the plan head names the whole packet and
       the writes start at stream offset 100
   * - ``owed_gap``
     - A pool of nine blocks: refused in-order bytes of a direction with a waiting drain, whose
       drain-done result returns the array with the marker; a refused FIN that ends the stream on
       the waiting drain; the marker taken into a new array, whose drain counts no gap bytes; a
       refused FIN of a direction without an array, ended on a stream end
   * - ``stale_array``
     - Drain-done reports without a record, the emptied array freed, and a packet and then a
       payload-less FIN whose record still names it
   * - ``fin_below_held``
     - Bytes 420 to 449 held, a FIN at 400 carrying 350 to 399 refused with
       ``REASON_OUT_OF_WINDOW`` and no plan, then 100 to 419 cut through without a stream end and
       420 to 449 drained
   * - ``fin_at_held_start``
     - FINs without payload at 400 and at 420 while 420 to 449 is held, and at 400 while 400 to
       429 is held, all refused
   * - ``fin_inside_held``
     - A FIN without payload at 430 and one on bytes 400 to 439, inside a held 420 to 449, both
       refused. A FIN on 400 to 449 is stored and ends the stream on the drain after the fill.
   * - ``fin_in_order_held``
     - In-order FINs at 400, at 420 and at the in-order point while 420 to 449 is held, none cut
       through, then the fill without a FIN
   * - ``fin_datagram_held``
     - Datagrams with a FIN below a held segment, out of order and in order, refused without a
       plan
   * - ``fin_reached_cut``
     - A FIN without payload held at 1,081, then bytes 100 to 1,080 without a FIN cut through
       with end_of_stream, and the array returned
   * - ``fin_reached_store``
     - The same bytes on the other port, stored and drained with end_of_stream
   * - ``fin_reached_refusal``
     - A pool of nine blocks: the same bytes on the other port refused, with one stream end at
       100 carrying end_of_stream
   * - ``fin_reached_datagram``
     - A datagram without a FIN stored up to a FIN held at 1,081 and drained with
       end_of_stream, and on a pool of nine blocks one refused up to a FIN held at 1,600, ended by
       a stream end
   * - ``fin_reached_flush``
     - A segment from 400 up to a FIN held at 600, then a pressure flush, and on another flow a
       valid RST: each drains 400 to 600 with a gap and end_of_stream, without abort
   * - ``held_fin_only``
     - An array that holds only a FIN without payload at 300, met by a valid RST and by a deletion
       on the first and on the second pass: a stream end with abort at 100 on its lane when 100
       bytes were cut through before, none when the direction never carried payload, and one for
       the open direction without an array on the other lane
   * - ``held_fin_cut_lane``
     - A FIN without payload held at 300 before the direction has a lane, then bytes 0 to 99 cut
       through on lane 1, then a valid RST or a deletion on either pass: the stream end with abort
       at 100 is on lane 1
   * - ``murphi_push_before_issue``
     - ``seg_push_before_issue``: a stored in-order packet's drain waits for its plan
   * - ``murphi_flush_push_order``
     - ``seg_flush_push_order``: a deletion's flush drain waits for the outstanding plan
   * - ``murphi_done_generation``
     - ``seg_done_generation``: a deleted flow's drain-done never touches the new flow
   * - ``murphi_dying_queued``
     - ``seg_dying_array``: a flow deleted while its drain is queued
   * - ``murphi_fin_below_held``
     - ``seg_fin_below_held``: byte 1 held, then byte 0 with a FIN at 1 refused, and byte 0
       without a FIN as the fill
   * - ``murphi_fin_reached_cut``
     - ``seg_fin_reached_cut``: a FIN without payload held at 1, then byte 0 without a FIN cut
       through with end_of_stream
   * - ``murphi_delete_held_fin_only``
     - ``seg_delete_held_fin_only``: a FIN without payload held at 1 with nothing cut through,
       then a deletion, and on another flow a valid RST: no stream end, the array returned and
       the handle not held
   * - ``swapped_pairs``
     - A lost packet, then 62 adjacent pairs that arrive swapped (a prepend and 61 merges), then
       the lost packet: nothing is flushed and one drain covers every byte
   * - ``descending_packets``
     - A lost packet, then 40 packets in descending order (39 prepends), then the lost packet,
       with the same checks
   * - ``root_fill_point``
     - A hole of two blocks, then 961 packets of one block in descending order: no event, and
       the index image built from the plans has 31 leaves of 31 entries in a chain that matches the
       root. A prepend of one more block is flushed with cause 1 and answered with
       ``REASON_OLD_DATA``.
   * - ``long_head_drain``
     - 250 in-order packets of 1,460 bytes on the other port, and 250 on the lane's own port
       behind a running drain, with drain-done reports 3,000 cycles late: each stream passes 961
       blocks, every packet is stored, the drains cover every byte without a gap and the block
       counts end at zero
   * - ``queued_head_long``
     - Pops held, four drains of lane 0 in the queue ahead of the slots, then 200 in-order
       packets of 1,460 bytes on port 1 extending a head whose drain stays queued: every packet is
       stored with ``REASON_OTHER_LANE``, no event is raised, and once pops resume the drains
       cover every byte in order without a gap, each finishes and the block counts end at zero
   * - ``waiting_head_long``
     - A fill cut through on lane 1 whose cut-through count is held back, so the head drain waits
       (``DRAIN_WAIT``), then 200 in-order packets of 1,460 bytes on port 0, with the same checks
       once the count is given
   * - ``queued_head_merge``
     - A queued head of 126 in-order packets of 1,460 bytes (719 blocks), a hole of one packet and
       80 packets behind it (457 blocks), then the packet in the hole, with the same checks
   * - ``flushed_tail_long``
     - Pops held, two segments behind holes flushed, then 200 in-order packets of 1,460 bytes on
       port 1 extending the last flushed segment: the drains cover every byte in order with a gap
       marker at each hole only, each finishes and the block counts end at zero
   * - ``nine_closed_segments``
     - Pops held, four drains of lane 0 in the queue ahead of the slots, then in-order packets of
       4,380 bytes on port 1 until nine segments of 59 packets are closed at n. The next packet is
       refused with ``REASON_NO_BUFFER`` and ``EVENT_NINTH_HOLE`` and n moves past it. Once pops
       resume and the drains finish, one more packet is stored, and the drains cover every byte
       before the refusal in order without a gap, then a gap marker over the refused bytes, each
       finishes and the block counts end at zero
   * - ``running_head_merges``
     - A head drain kept running by drain-done reports 60,000 cycles late, then twice a segment of
       100 packets of 1,460 bytes (about 571 blocks) behind a hole of one packet and the packet in
       the hole on the other port, so that two merges in a row pass the entry's range: every
       packet is stored, no event is raised, and the drains cover every byte in order without a
       gap, each finishes and the block counts end at zero
   * - ``three_segment_merge``
     - Segments of 3, 32 (a leaf of one entry ahead of a full one) and 2 blocks, and one packet
       over both holes: the index image has leaves of 5, 31 and 3 entries. The lost packet then
       drains every byte.
   * - ``ready_spill`` (``test_seg_spill``, ready lists of four, four cache lines)
     - Twenty directions of one lane queue a drain each while the slots take none, so the list
       spills to the arrays in DRAM, and every drain is then popped exactly once
   * - ``murphi_spill_room`` (``test_seg_spill``)
     - ``seg_spill_room``: 28 drains pushed at once while the slots take none fill the spill
       queue, whose links go on, and every drain is then popped once
   * - ``murphi_dying_room`` (``test_seg_spill``)
     - ``seg_dying_room``: 18 flows deleted while their drains wait in the ready list, more than
       the dying table holds, and every handle returned once the slots take the drains
   * - ``datagram_cases`` (``test_seg_datagram``)
     - ``SEG_DATAGRAM`` in order on the lane's port and on the other one, out of order before the
       bytes ahead of it, into the hole between the in-order point and a segment, and around a
       segment whose bytes differ under first-wins and under last-wins
   * - ``datagram_limits`` (``test_seg_datagram``)
     - A datagram as a ninth hole, refused with its event, and a datagram past ``DIR_QUOTA``,
       stored behind the in-order point of the flush it causes
   * - ``one_array`` (``test_seg_pipe``, ready lists of four, four cache lines)
     - One flow whose directions each offer the next packet in the cycle after the answer, in and
       out of order, with pressure flushes, drain-done reports and pops between them, deleted half
       way and replaced: results, delivered bytes and DRAM images match the model
   * - ``shared_line`` (``test_seg_pipe``)
     - Eight flows on 16 arrays, every idle direction of one cache line offered back to back and
       then those of the next line, with deletions, so that requests stall, evict and fetch behind
       earlier requests to the same line
   * - ``full_rooms`` (``test_seg_pipe_rooms``)
     - Pops of both lanes held, 40 drains on lane 0 and 20 open streams on lane 1, plan reports
       held and then released in a burst, deletions that fill the stream ends of lane 1 and the
       dying table while packets keep the operation port busy: every operation answered and every
       stream complete once the lanes resume, with ``data_room``, ``delete_room`` and the spill
       room each seen low

``test_seg_datagram``, ``test_seg_pipe`` and ``test_seg_pipe_rooms`` run on the bench of ``test_seg_random``, whose expected results come from
``DirectionModel`` (``dv/model/cro_model/seg_unit_model.py``, a datagram being never cut through),
whose store stand-in applies every plan to the DRAM image and whose slots check the delivered
bytes. It also checks that every stored datagram hands exactly one head, with its chain and
length, to the store engine. The chain reads are checked by ``datagram_chains`` of the store
engine's bench.

``make model`` checks the admission of requests into the array pipe on its own in
``seg_msg_admit`` (``ADMIT`` set, ``DATA`` clear, one entry each in the dying table, the spill
queue, the ready list and the slot). The variants ``seg_msg_dyingroom`` and
``seg_msg_spillroom`` gate every request on the dying table or the spill queue and reach a
deadlock, kept as ``seg_dying_room`` and ``seg_spill_room``.

The counterexamples ``seg_node_word_order``, ``seg_walk_stale_node`` and
``seg_rule4_overwrite_order`` concern the store engine, and ``seg_side_queue_start`` and
``seg_extend_before_start`` the drain slots, so they have no test here. The plan items are
checked for byte counts and block bounds, not for the node words they write.

Limitations
-----------

* The unit testbench drives the control half with a stand-in for the store engine. The two halves
  run together only at the top level.
* Line rate at 5% and 10% out of order is not met. The full-length runs of
  ``test_line_rate_out_of_order`` stop ingress for 0 and 103 cycles of 29,766 at 5%, and for 0
  and 318 cycles of 29,455 at 10%. At 10% the stalls begin when the operations in the unit hold
  all seven data wait slots of dispatch, which then holds every packet behind its head. At 5% two
  live arrays of one line evict each other, so one direction's operation and then its commit each
  wait for a fetch (the array is evicted while its plan is built), and one frame holds the ring of
  its port for about 1,100 cycles.
* A stored datagram's bytes are copied from its chain into blocks that its plan reserves, and the
  chain is then freed. Internal rule 6 of :doc:`interface` and :doc:`frag` ask for the chain to be
  linked into the segment array without a copy, with buffered bytes copied into the datagram's
  blocks under first-wins. Until then a datagram needs its blocks twice while it is stored, and
  the reservation can be refused where a link would need none. A link is not possible with the
  present request, because the commit writes the segment entry before the store engine reads the
  chain. The entry's tail fields (``tail_leaf``, ``tail_count``, ``tail_span``, ``tail_block``,
  ``tail_first`` and ``tail_bytes``) depend on the second leaf, the last block, the TCP header
  length and the trimmed entries, while ``seg_op_t.detail`` carries only the first leaf and the
  block count.
* The chain is read one block at a time, so a datagram costs about one DRAM round trip per
  block, and the port's store stream is held from the first block read until the last beat is in
  the payload buffer. The time has not been measured.
* A datagram whose lookup deletes an old flow that holds segments or an open stream (expiry or a
  closed flow, with a recreate) is not stored. cro_tcpst gives it the deletion as its one segment
  operation, so its chain is returned and its bytes are skipped.
* An array that owes only a gap marker when a drain-done report, a plan report or a pop empties it
  stays until the next packet or pressure flush of its direction, because only such a result can
  hand the marker to the record.
* A closed segment keeps its entry until its drain has finished. A direction whose drains cannot
  start, because the scanner takes no beats or the drain waits for its cut-through count, thus
  holds at most nine segments at or before n, about 9 x 1,023 blocks of in-order bytes, and a
  packet that then needs another entry is refused as a ninth hole, with a gap marker.
* Internal rule 4 of :doc:`interface` parks only the waiting direction, while a plan that waits
  for its ``after`` plan holds the run stage of its port (store plan rule 1). The plans of other
  directions on that port wait with it.
* Timing of the case decision (stage 2) and of the plan builder has not been measured.

Design review
=============

The architecture was reviewed against the requirements before design work, by working concrete
cases through it, and each fault found is listed below with its fix and the test or run that will
cover it. Rules R16 to R21 came from a second pass over the revised plan and are specified in
:doc:`interface`. Rows R22 to R30 came from a review of the out-of-order path as built (segment
store, block pool, drain slots and their budgets), worked against the unit chapters and checked
against the RTL where a case depended on it. The Covered by column of each says whether it is
fixed.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Two SYNs of new flows that hash to the same bucket miss together, both see the same way
       free, and both records are given that way. The later write-back of one overwrites the
       other.
     - Data corruption
     - Choosing a free way claims the bucket until the new record's key and valid bit are in DRAM.
       Other free-way choices and displacements check the claims.
     - test: ``unit/lookup/test_lookup.py::test_lookup`` (shared_bucket_syns at 2^10 buckets);
       ``make model`` (flow_msg without claims)
   * - R2
     - A displacement reads a victim's record from DRAM while a newer dirty copy sits in the
       record cache. The cache writes the newer copy to the new slot, and the engine then writes
       its stale copy over it.
     - Data corruption
     - The rehome acknowledgement returns the cached copy and pins the line until the engine's
       writes are issued. Without a cached copy the engine reads the old slot again after the
       acknowledgement. A chain that ends at a deleted record clears the slot its last move
       vacated.
     - test: ``unit/lookup/test_lookup.py::test_lookup`` (dirty_victim_rehome,
       murphi_chain_refused_vacated); ``make model`` (flow_msg without the rehome record, and
       without the clearing)
   * - R3
     - In context mode, one direction sending a packet every 19 cycles waits for the scanner's
       context of each burst before the next, so any return latency above about 9 cycles backs up
       the lane, the ring and ingress.
     - Throughput
     - Ready data of the same direction continues the open burst, and a burst whose context is
       still outstanding steps aside into a per-direction side queue so other directions pass.
     - test: ``unit/emit/test_emit.py::test_emit`` (single_direction_trains at return latencies of
       20 and 100 cycles, open_burst_continuation, side_queue)
   * - R4
     - An in-order fragmented datagram is drained from DRAM while the next unfragmented packet of
       the direction is cut through and reaches the scanner first.
     - Wrong delivery
     - An in-order reassembled datagram always goes through a one-segment array and a drain, so
       later packets of the direction queue behind it.
     - planned: an in-order fragmented datagram followed at once by an in-order packet, IPv4 and
       IPv6
   * - R5
     - A packet of a cached flow waits about 150 cycles in the ring behind a packet whose record
       is being fetched, missing the 48-cycle latency target.
     - Latency target
     - Read-out follows verdict order. Pass-through keeps the order of each flow and of the
       packets that bypass the lookup, not the order of the port.
     - test: ``unit/lookup/test_lookup.py::test_lookup`` (hit_passes_miss),
       ``unit/parse/test_parse.py::test_parse`` (order_test)
   * - R6
     - After a fill moves the in-order point by 60 KB, the TCP checks still use the old point:
       in-window packets are rejected, and a RST at the old point is accepted while the exact one
       is not.
     - Wrong delivery
     - Every segment-store result returns the new in-order point, which the record write-back
       stores within the flow's hazard window.
     - planned: valid RST with eight segments buffered after a fill, a RST at the stale point
       rejected, window checks after a large fill at scale 14
   * - R7
     - A flow is deleted while its flush waits for a drain slot. Its segment array and handle are
       reused by a new flow, and the late drain reads garbage, frees blocks twice and writes
       another flow's context.
     - Data corruption, hang
     - Deletion marks a queued or draining array dying. The last drain-done frees the array and
       then the handle, and drain-done is matched by flow generation.
     - planned: RST flush with every drain slot busy and a close timeout shorter than the drain,
       then a new flow on the same 5-tuple
   * - R8
     - A fast direction with one reordered packet keeps every later packet behind a drain that
       reads one scattered block per DRAM round trip, about 6.5 Gb/s, until the quota is reached.
     - Throughput
     - Consecutive block allocation and whole link-line reads first reduced it. Superseded by the
       index nodes of R17.
     - planned: single-direction drain rate for consecutive and scattered blocks
   * - R9
     - A picked-up connection with window scale 7 has every packet beyond the unscaled window
       rejected, and its stream stops without a gap marker.
     - Wrong delivery
     - A picked-up direction's scale is unknown and it is checked against 65,535 x 2^14. PAWS
       starts from the first timestamp seen.
     - test: ``unit/tcpst/test_tcpst.py::test_tcpst`` (midstream pickup of a scale-7 connection
       with a lost packet), ``top/test_top.py::test_midstream_pickup``
   * - R10
     - 4,096 datagrams in 1,024 fixed sets overflow sets with half the table free, and a
       9,216-byte datagram in 8-byte fragments exceeds any fixed fragment list.
     - Wrong delivery
     - Descriptors come from a free list behind two-choice tags with spare ways and a stash. Each
       descriptor has a coverage bitmap in 8-byte units and an offset-indexed block table.
     - planned: 4,096 concurrent datagrams, and a 9,216-byte datagram in 8-byte fragments in random
       order
   * - R11
     - With a pool block per segment array, one-packet segments of 64 to 1,460 bytes give 66.5%
       utilization at one hole and 79.9% at four.
     - Target missed
     - Segment arrays have their own region and free stack, so pool blocks hold payload only. The
       array overhead is reported beside the figure.
     - planned: utilization measured at one to eight holes with that segment mix
   * - R12
     - Packets that close a hole on a cached flow go through DRAM and take at least 240 cycles to
       reach the scanner.
     - Latency target
     - Narrow and fill packets are cut through when no drain is queued or running, and the head
       segment's drain is created after the fill packet's verdict.
     - planned: latency of hole-closing in-order packets at 5% and 10% out of order
   * - R13
     - Popping the drain ready list from DRAM allows 3.2 million drains a second per lane against
       14.7 million fills at 10% out of order with 65-byte frames.
     - Target missed
     - An on-chip ready FIFO of 64 handles per lane spills to DRAM only when full, and each lane
       has at least 16 drain slots.
     - planned: line rate at 10% out of order with 65-byte frames and 1,024 flows
   * - R14
     - The slot tables, 512 entries of at least 564 bits, were missing from the SRAM budget and
       push it past 6 Mbit.
     - SRAM overflow
     - The parser applies the IPv6 digest and the policy lookup so an entry is about 360 bits, and
       parking structures hold slot indices. The budget is about 5.8 Mbit.
     - test: ``cro_pkg_check`` at elaboration and ``model/test_model_layout.py`` (descriptor of 385
       bits); planned: the memory report of make synth
   * - R15
     - With 1,024 flows and 256 context cache entries, most bursts miss their context slot and wait
       a DRAM round trip. Caching a context for every cached record would take 8.4 Mbit.
     - Latency target at risk
     - No change. A cached flow is defined as one whose record and context slot are both on chip,
       and the figure with a context miss is reported beside the target.
     - test: ``top/test_top.py::test_latency`` (context slot cached and missing),
       ``unit/emit/test_emit.py::test_emit`` (directions_1024)
   * - R16
     - In context mode a fill packet steps aside into its direction's side queue to wait for a
       context return. The lane has already counted it, so the drain it created starts and its
       bytes reach the scanner before the fill packet's.
     - Wrong delivery
     - A drain starts only once its recorded cut-through count has been delivered and its
       direction's side queue is empty.
     - planned: context mode with a 100-cycle context return, a hole filled while the previous
       burst's context is outstanding, offsets checked in order
   * - R17
     - With one link entry per block, a drain of blocks scattered over a fragmented pool reads one
       block per DRAM round trip, so one direction cannot keep up with its lane.
     - Throughput
     - Blocks are listed in chained 256-byte index nodes of 31 entries, so one read yields up to 31
       blocks wherever they lie.
     - planned: single-direction drain rate on a pool fragmented by random frees, against the lane
       rate
   * - R18
     - A last-wins retransmission overlaps bytes more than 64 blocks into a segment. The bounded
       walk resolves it first-wins without a compare, so the policy is broken and a difference goes
       unreported.
     - Wrong delivery
     - Each segment has a root node keyed by start sequence above its leaf nodes, so any byte is
       found in two dependent reads. The walk bound is removed and the quota is capped at 961
       blocks.
     - planned: differing last-wins and first-wins retransmissions at the start, middle and end of
       a 240 KB segment
   * - R19
     - A packet overlaps bytes whose store plan has not yet issued its writes. The compare reads
       stale DRAM, or a last-wins overwrite is later overwritten by the earlier plan's writes.
     - Data corruption
     - Overlap compares and in-place overwrites wait until every earlier store plan covering the
       bytes has issued its writes, parking only that direction.
     - planned: back-to-back overlapping out-of-order packets of one direction under AXI write
       backpressure, under both policies
   * - R20
     - A client reconnects on a 5-tuple shortly after a RST. Its SYN finds the reset flow and every
       packet is passed as reset until the close timeout, so the new connection is never scanned.
     - Missed delivery
     - An initial SYN on a reset or fully closed flow deletes it and creates a new flow with a new
       handle and generation in the same pipeline operation.
     - test: ``unit/tcpst/test_tcpst.py::test_tcpst`` (rst_handling),
       ``unit/lookup/test_lookup.py::test_lookup`` (recreate_after_reset)
   * - R21
     - A reassembled datagram that overlaps buffered bytes is linked in without a copy, so its
       blocks cannot carry the buffered bytes that first-wins keeps, and the blocks it replaces
       leak.
     - Wrong delivery, leak
     - The overlapped bytes are compared, winning buffered bytes are copied into the datagram's
       blocks before they are linked, and the replaced blocks are freed.
     - planned: a fragmented datagram overlapping a buffered segment with differing bytes, under
       both policies, with the free block count checked after the flow is deleted
   * - R22
     - Fifteen flows with buffered data are deleted within a short time. Each deletion takes an
       entry of the dying table, which only the finish of the flow's drains releases. With the
       table full cro_seg admits no operation, including the drain-done reports that would empty
       it, so the pipeline and ingress stop. The ready-list spill queue gates the link requests
       that empty it in the same way.
     - Hang
     - Gate each request only on the structures it can fill. Drain-done reports, pops and counts
       bypass the dying-table room, link and unlink requests bypass the spill room, and a deletion
       that finds the table full waits while other requests proceed.
     - test: ``unit/seg/test_seg.py::test_seg`` (dying_table_full), ``::test_seg_spill``
       (murphi_spill_room, murphi_dying_room); ``make model`` (seg_msg_admit, and
       seg_msg_dyingroom and seg_msg_spillroom without the gating)
   * - R23
     - A flow with buffered data expires and a SYN on the same tuple recreates it in one
       operation. The deletion is built from the new, empty record, so the old arrays, blocks and
       nodes are never freed, the old streams never end with abort, and the old handle is returned
       while an old drain may still write its context slot.
     - Leak, wrong delivery
     - cro_tcpst passes the old record's segment pointers and in-order points of both directions,
       and dispatch builds the deletion from them. The old arrays die and hold the old handle as
       for any deletion.
     - test: ``unit/tcpst/test_tcpst.py::test_tcpst`` (stream_ends),
       ``top/test_top.py::test_recreate_with_buffered_data``
   * - R24
     - A pressure flush from cro_age, or a quota flush from cro_seg, enters the lookup by flow key,
       but the largest-flow table and cro_seg hold only the flow ID, so the lookup misses and
       nothing is flushed while the pool stays under pressure.
     - Hang of out-of-order buffering
     - Carry the flow key in the segment operation and on the block-count report into the
       largest-flow table, and send it in the request. Built instead without a new field in the
       segment operation: the report of a store reads the key from the store's wait slot in
       dispatch (:doc:`interface`, internal rule 9).
     - test: ``top/test_top.py::test_pressure_flush``, ``unit/age/test_age.py::test_age``
       (tracker_choice, tracker_random). cro_seg makes its quota flush at the store itself, and
       its request slot in the lookup arbiter is tied off.
   * - R25
     - The store payload buffers, plan rings, store write queues, drain read rings, side queues
       and the wider lane FIFOs add about 741 kbit that no budget line holds, which brings the
       on-chip SRAM to about 6.52 Mbit.
     - Overflow
     - Re-budget with the unit sizes. The largest saving is to let the store engine read payload
       from the packet ring, keeping ring space until its plan has issued.
     - ``make synth`` SRAM report; not yet fixed. cro_emit elaborates with ``CRO_RAM_MACROS`` to
       625,664 macro bits, against 697,856 before, after its side queues were merged into one
       RAM per lane and the lane FIFOs dropped keep
       (doc/emit.rst "On-chip memory")
   * - R26
     - At 10% out of order with 65-byte frames about 300 segment arrays are live at once, against
       a 32-line array cache with 8 fetch slots. Misses arrive at 0.16 to 0.21 a cycle against
       about 0.06 fetches a cycle, so cro_seg stalls and ingress backs up. The array traffic also
       takes DRAM use past the 55 to 65% budget.
     - Throughput, target missed
     - None within the present budgets. The cache must be sized to the live arrays, or each
       request must move less (a header line fetched alone).
     - ``make measure`` (``test_line_rate_out_of_order``); not yet fixed. A queue probe of
       the 10% run found fetch slots and DRAM reads below their limits and the plan builder
       waiting for commits that miss the cache, which was changed (:doc:`seg`, Array
       pipe); the target is still missed
   * - R27
     - The drain fetch engine reads one leaf per DRAM round trip and starts the next drain's leaf
       read only when the current turn's leaf is ready, so a lane starts about 3 million drains a
       second against 14.7 million needed at 10% out of order with 65-byte frames.
     - Throughput, target missed
     - Read the first leaf of every popped drain as soon as its slot holds it, or carry the first
       block entry in the drain hand-off.
     - Fixed with a leaf store that reads every popped slot's leaf and two leaves ahead of each
       slot: 19.7 million one-block drains a second per lane (``unit/emit/test_emit.py::
       test_emit``, drain_start_rate). ``make measure`` has not been run on it
   * - R28
     - Pressure counts free blocks only. Segment arrays run out at about 11% pool use with one
       hole per direction, and index nodes at about 43% with eight holes, after which every new
       segment is refused and no flush starts.
     - Wrong delivery
     - Drive the pressure signal from all three gauges, with marks for nodes and arrays, and
       state the array and node limits beside the pool size.
     - test: ``unit/buf/test_buf.py::test_buf`` and ``::test_buf_small`` (pressure_gauges); no
       top-level test runs out of nodes or arrays
   * - R29
     - After a quota flush the flushed blocks count against the quota until their drain finishes,
       so the packet that caused the flush and the in-order packets during the drain are skipped
       with gaps.
     - Wrong delivery
     - Take the flushed segments out of the quota count at the flush, and store the packet that
       caused it against the new in-order point.
     - test: ``top/test_top.py::test_quota_and_pool``; only segments after the in-order point
       count against the quota, and a packet at or before the in-order point is not held to it
   * - R30
     - Every merge and prepend adds a leaf to a segment's root, so the root fills after 31 merges
       or prepends, far below 961 blocks. A lost packet followed by swapped pairs then flushes the
       direction with a gap, and the late retransmission is trimmed unscanned.
     - Wrong delivery
     - On a merge pack the next segment's first leaf into the tail leaf when their entries fit,
       and place a prepend's entries in front of the first leaf's when they fit. State the quota
       cap from the resulting bound.
     - fixed (internal rule 3): test: ``unit/seg/test_seg.py::test_seg`` (swapped_pairs,
       descending_packets, root_fill_point, three_segment_merge)

Model runs
----------

Both models are run by ``make model`` (``dv/murphi/run.sh``). Each fault was first shown by a
variant of the model without its fix, and the fixed model then passes. The figures below are from
one run on an 8-core machine.

.. list-table::
   :header-rows: 1
   :widths: 30 16 34 20

   * - Model and variant
     - Finding
     - Result
     - States, time
   * - Flow-record messages, no bucket claims
     - R1
     - Fails: two records share a slot
     - 181, under 1 s
   * - Flow-record messages, rehome without the current record
     - R2
     - Fails: DRAM and cache lose the newest version
     - 86,147, 8 s
   * - Flow-record messages, chain ended early without clearing the vacated slot
     - R2
     - Fails: a live record has two homes
     - 160,047, 10 s
   * - Flow-record messages, fixed, chains of two victims (two runs)
     - R1, R2, write-through order, rehome of a waiting fill
     - Passes
     - 1,558,833 and 1,243,059, 136 s and 141 s
   * - Lookup pipeline, hazard window opened at the data read
     - Hazard window
     - Fails: a request reads a stale record
     - 41,839, under 1 s
   * - Lookup pipeline, fixed, with liveness
     - Hazard window
     - Passes
     - 372,540, 25 s

The faults the models found beyond R1 and R2 are described with their rules in :doc:`model`,
and each counterexample is kept in ``dv/tests/cases/murphi`` for the lookup pipeline tests.

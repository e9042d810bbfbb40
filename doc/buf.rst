Block pool (cro_buf)
====================

cro_buf owns the three buffer resources of the out-of-order path: the 256-byte pool blocks, the
256-byte index nodes and the segment arrays. Each resource is numbered from 0 and kept by its own
free stack (``cro_free_stack``), which hands out never-used numbers from a bump pointer before it
pops numbers that were freed. The free stack of the blocks holds 512 entries on chip and the rest
in DRAM. cro_seg and cro_frag reserve what a store needs in one request, and after a grant they
pop the reserved numbers one per cycle from staging queues that cro_buf has already filled.
Freed numbers come back on four free ports.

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
     - Clock and synchronous active-low reset.
   * - ``cfg``
     - in, ``cfg_t``
     - Configuration. The unit reads ``enable``, ``pool_blocks``, ``node_count``,
       ``seg_array_log2``, ``base_block_stack``, ``base_node_stack``, ``base_seg_stack``,
       ``dir_quota_blocks``, ``low_watermark`` and ``high_watermark``.
   * - ``seg_buf``
     - ``cro_buf_if.pool``
     - Reservations and pops of cro_seg.
   * - ``frag_buf``
     - ``cro_buf_if.pool``
     - Reservations and pops of cro_frag.
   * - ``seg_free``
     - ``cro_free_if.pool``
     - Frees from cro_seg.
   * - ``frag_free``
     - ``cro_free_if.pool``
     - Frees from cro_frag.
   * - ``drain_free[2]``
     - ``cro_free_if.pool``
     - Frees from the drain slots of lane 0 and lane 1.
   * - ``block_rd``, ``block_wr``
     - ``cro_mem_rd_if.client``, ``cro_mem_wr_if.client``
     - DRAM client ``CLIENT_BLOCK_STACK``, the block free stack. Tag 0.
   * - ``seg_stack_rd``, ``seg_stack_wr``
     - ``cro_mem_rd_if.client``, ``cro_mem_wr_if.client``
     - DRAM client ``CLIENT_SEG_STACK``, shared by the segment-array free stack (tag 0) and the
       index-node free stack (tag 1).
   * - ``event_out``
     - ``cro_event_if.source``
     - ``EVENT_POOL_EMPTY`` and ``EVENT_SEG_ARRAYS_EMPTY``, event source ``EVENT_BUF``.
   * - ``stat``
     - ``cro_stat_if.source``, ``COUNT`` 4
     - Refused reservations, one increment each: bit 0 quota, bit 1 pool empty, bit 2 nodes
       empty, bit 3 arrays empty (``BUF_STAT_*`` in ``cro_buf_pkg``).
   * - ``free_blocks``
     - out, 24 bits
     - ``status_t.free_blocks``, blocks neither reserved nor held.
   * - ``free_nodes``
     - out, 22 bits
     - ``status_t.free_nodes``.
   * - ``free_seg_arrays``
     - out, 19 bits
     - ``status_t.free_seg_arrays``.
   * - ``pressure``
     - out
     - ``status_t.pressure`` and the pressure input of cro_age. The same level is driven on
       ``pressure`` of both ``cro_buf_if`` ports.

Parameters
----------

==============  =======  ========================================================================
Parameter       Default  Meaning
==============  =======  ========================================================================
BLOCK_W         23       Bits of a block number
NODE_W          21       Bits of an index-node number
ARRAY_W         18       Bits of a segment-array number
BLOCK_CACHE     512      On-chip entries of the block free stack
BLOCK_REFILL    192      Block stack refills while it holds fewer entries than this
BLOCK_SPILL     384      Block stack spills while it holds at least this many entries
SMALL_CACHE     128      On-chip entries of the node and array free stacks
SMALL_REFILL    32       Refill mark of the node and array stacks
SMALL_SPILL     96       Spill mark of the node and array stacks
STAGE_BLOCKS    96       Block staging queue of each client
STAGE_NODES     8        Node staging queue of each client
STAGE_ARRAYS    2        Array staging queue of each client
==============  =======  ========================================================================

The top level uses the defaults. A cache holds rows of sixteen entries and needs at least four
rows, so the smallest cache is 64 entries. The configuration of the block ownership proof uses
4-bit numbers (16 blocks, nodes and arrays), caches of 64 entries with marks 16 and 48, and
staging queues of 8, 4 and 2. It elaborates in Yosys (``read_slang`` with these parameters on
``tb_cro_buf``), is simulated by ``test_buf_small`` and is the configuration of ``make formal``
(see :doc:`verification`, Formal proofs). With 16 numbers per kind no stack can spill, so the proofs
do not reach the DRAM side of the stacks.

Reservations
------------

A store reserves everything it needs in one request on ``reserve_*``: up to 39 blocks, up to 3
index nodes and at most one segment array. ``reserve_valid`` must stay high with the fields stable
until ``reserve_ready``. ``reserve_ready`` is high whenever the client has no request waiting for
its decision, so a client can present its next request before the previous one is answered.

One request is decided per cycle, the two clients taking turns when both wait. A request is
decided only when the client's staging queues have room for all it asks, counting the numbers
already queued and those still owed. The decision takes the first failing reason in this order:

1. ``RESERVE_QUOTA`` when ``reserve_quota`` is set and ``reserve_dir_blocks + reserve_blocks``
   exceeds ``DIR_QUOTA``,
2. ``RESERVE_POOL_EMPTY`` when fewer blocks are free than requested,
3. ``RESERVE_NODES_EMPTY`` when fewer index nodes are free than requested,
4. ``RESERVE_ARRAYS_EMPTY`` when an array is requested and none is free,
5. otherwise ``RESERVE_OK``.

A refusal takes nothing. A granted request is subtracted from the free counts at once, and its
numbers are moved from the free stacks into the client's staging queues, one number of each kind
per cycle for both clients together.

Every request gets exactly one answer, a one-cycle pulse of ``grant_valid`` with ``grant``, and
the answers of a client come in the order of its requests. A refusal is answered in the cycle after
its decision unless an earlier answer of the client is still waiting. ``RESERVE_OK`` is answered
only once every reserved number is in the staging queue. From the cycle after the grant the client
pops the reserved numbers in any cycles it likes, at most one of each kind per cycle. The number
on ``block_ptr``, ``node_ptr`` or ``array_ptr`` is valid in every cycle in which its pop is
asserted and is taken by the pop. A client must not pop more than it was granted, and it must not
hold back the pops of a grant until a later grant arrives, because the later request may be
waiting for the room those pops free.

A request that finds the staging queue empty is granted 43 cycles after ``reserve_valid`` for 39
blocks, because its numbers are staged one per cycle before the grant. When a client keeps its
next request waiting, the staging of that request overlaps the pops of the previous one, so a
client that pops every cycle takes one block per cycle without gaps.

Free stacks and the block cache
-------------------------------

Each resource has a ``cro_free_stack``. It hands out the numbers 0, 1, 2 and so on from a bump
pointer until the bump pointer reaches the size register, and only then pops numbers that were
freed. The pool, the index nodes and the segment arrays therefore need no clearing, and the free
stacks in DRAM are built by frees alone. The stacks load their sizes (``POOL_BLOCKS``,
``NODE_COUNT`` and 2^``SEG_ARRAYS``) and stack bases in the cycle ``cfg.enable`` is first seen
high after reset. No reservation and no free is accepted before that cycle.

A stack entry holds one number, and freed numbers come back out in the reverse order of their
frees. In DRAM an entry is a 4-byte little-endian value with the number in the low bits (23 bits
for blocks, 21 for index nodes, 18 for segment arrays) and the other bits zero. Entry k of a stack
lies at its base + 4k, sixteen entries to a 64-byte beat, and the depth of the stack is kept on
chip. ``cro_free_stack`` can also merge ascending frees into runs (``COALESCE``), with the run
length above the number, but cro_buf builds its three stacks without, so every entry in DRAM holds
a single number. The drains do not need consecutive blocks, because a leaf node lists 31 blocks
wherever they lie.

The block stack keeps up to 512 entries on chip in rows of sixteen. It writes a full row to DRAM
when it holds at least 384 entries and reads one back, with up to eight reads in flight, when it
holds fewer than 192. Allocations and frees that alternate therefore stay on chip. A spill is one
64-byte write and a refill one 64-byte read, both on ``CLIENT_BLOCK_STACK``. The node and array
stacks work in the same way with 128 entries and marks of 32 and 96. They share
``CLIENT_SEG_STACK`` through an arbiter that alternates between them and keeps a request in place
until the memory takes it. Read data returns to both, and each keeps the responses with its own
tag (0 for the array stack, 1 for the node stack).

Frees
-----

The four free ports take ``FREE_BLOCK``, ``FREE_NODE`` and ``FREE_ARRAY`` numbers. Each port has a
skid buffer, so ``ready`` is a registered signal, and one free of each kind per cycle is passed to
its stack by a round-robin arbiter over the ports. A free must name a number that its sender holds
(popped and not yet freed), and a port holds ``valid``, ``kind`` and ``ptr`` until ``ready``. A
free is added to the free count when its stack takes it, in the cycle after the port handshake
unless the stack is waiting to write a spill.

Quota, gauges and pressure
--------------------------

``free_blocks``, ``free_nodes`` and ``free_seg_arrays`` count the numbers that are neither held by a
client nor reserved. They are the counts the decisions use, and they equal the size registers less
everything held once no request, pop or free is in flight.

Each count has a pressure flag with a low and a high mark: ``LOW_WATERMARK`` and
``HIGH_WATERMARK`` for ``free_blocks``, and 1/16 and 1/8 of the size (``NODE_COUNT`` and
2^``SEG_ARRAYS``, rounded down) for ``free_nodes`` and ``free_seg_arrays``. A flag is set in the
cycle after its count is below the low mark and cleared in the cycle after it is above the high
mark, and between the two it keeps its value. ``pressure`` is high while any flag is set. The
quota and the watermarks are read every cycle, so a change takes effect at the next decision.

Events and counters
-------------------

A refusal for blocks raises ``EVENT_POOL_EMPTY`` with detail 0, one for index nodes
``EVENT_POOL_EMPTY`` with detail 1, and one for arrays ``EVENT_SEG_ARRAYS_EMPTY`` with the
request's ``reserve_length`` as detail. The event carries the request's flow ID, direction and
sequence number. Each of the three has an arming flag, set at reset. A refusal for that resource
raises the event only while the flag is set and clears it, and the next grant that takes some of
the resource sets it again. A quota refusal raises no event.

Every refusal is counted on ``stat``, one bit per reason. The register map has no statistics
index for these counts yet, so the top level does not connect them.

Reset
-----

Reset clears every request, answer, staging queue, stack and count. The stacks start again from
their bump pointers at the next enable, so nothing freed before the reset is handed out after it.

Verification
------------

The unit testbench ``tb_cro_buf`` wraps cro_buf with flat ports. The cocotb bench
(``dv/tests/unit/buf``) drives both clients and the four free ports with random backpressure and
gaps, models the two DRAM clients with random ready and a read latency of 1 to 120 cycles, and
checks every answer, pop and free against ``PoolModel`` (``dv/model/cro_model/buf_model.py``).
Every spilled stack row is checked to be sixteen entries of one number each, below the size of its
stack and with the bits above the number zero. The model follows this chapter, not the RTL. It keeps the numbers each client holds and fails on a
number handed out twice, a free of a number never handed out, and a double free. Where the order
of a decision relative to a young free or the other client's request is not visible at the ports,
the model accepts each outcome that some order allows. The stack checker and the four
``cro_buf*_chk`` checkers are bound in every simulation.

.. list-table::
   :header-rows: 1
   :widths: 28 50 22

   * - cocotb test
     - Checks
     - Result
   * - first_cycle_and_bump
     - Request in the first cycle after reset, bump order 0, 1, 2 and so on, empty reservation,
       no DRAM traffic
     - pass
   * - exhaust_and_recover
     - Exhaustion of blocks, nodes and arrays, exact refusal order, one event per run-out, event
       fields, recovery after frees, re-arming, whole pool taken back out once
     - pass
   * - quota_refusals
     - Quota boundary, quota before pool empty, refusals take nothing
     - pass
   * - random_traffic
     - Both clients and all free ports with backpressure, spills and refills of all three
       stacks, exhaustion, levels, counters, whole pool taken back out once
     - pass
   * - sustained_rate
     - Allocation and free rate (figures below)
     - pass
   * - alternating_without_thrash
     - Block stack transfers while allocations and frees alternate after a spill
     - pass
   * - pressure_hysteresis
     - ``pressure`` along a path through both watermarks
     - pass
   * - pressure_gauges
     - ``pressure`` from free index nodes and from free segment arrays, each through both of its
       marks, and from both at once until the last of them is above its high mark
     - pass
   * - reset_mid_traffic
     - Reset under traffic, first-cycle request afterwards, fresh numbering, levels
     - pass

``test_buf`` runs all nine on the default parameters, ``test_buf_small`` runs six of them on the
proof configuration, and ``test_model_decisions`` and ``test_model_ownership`` test the model
without a simulator. The figures below were measured by ``unit/buf/test_buf.py::test_buf`` with
seed 12345 and are written to ``$CRO_BUILD/results/buf.txt``.

=====================================================================  ================
Figure                                                                 Measured
=====================================================================  ================
Block pops per cycle, one client, 39-block reservations                1.000
Block pops and frees per cycle, one client popping, one free a cycle   1.000 and 1.000
Block pops and frees per cycle, both clients                           0.997 and 1.000
Block stack transfers over 1,012 alternating allocations and frees     1
Grant latency, 39 blocks, empty staging queue                          43 cycles
=====================================================================  ================

The mutants of cro_buf are m022, m023 and m024 in ``dv/mutants/mutants.tsv``. All three are killed
by ``test_buf`` through bound assertions (``a_pressure_rise``, ``a_held_bound`` and
``a_push_owed``). The answer and decision properties of cro_buf are proved by ``make formal``,
and block ownership is checked there to a depth of 13 cycles. No coverage run or synthesis of
cro_buf has been made. In ``cro_tre`` the segment store uses the cro_seg port, and the cro_frag
port is held idle until cro_frag is connected.

Verification
============

Cromer-TRE is verified in simulation against one transaction-level reference model. The model and
the tests are written from the specification (:doc:`interface`, the unit chapters and
:doc:`model`), and expected values come from the model or from an independent tool, not from the
RTL. Separate testbenches exist only for the shared blocks and for the units whose behaviour is
hard to reach from the ports. Everything else is checked at the top level, where the model receives
the same frames as the design and predicts the pass-through streams, the scanner streams, the
statistics counters and the event queue.

Reference model
---------------

The model is the Python package ``dv/model/cro_model``. It has no simulator dependency, so the model
tests (``dv/tests/model`` and the ``test_model_*`` functions beside each unit test) run in pytest
without a build.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Content
   * - ``layout``
     - Types, field widths, the flow-record layout, reason and event codes. The layout is compared
       with ``cro_pkg`` by ``test_layout_against_package``.
   * - ``toeplitz``
     - Keyed Toeplitz hash and the 128-bit IPv6 address digest, checked against the standard RSS
       key and its IPv4 verification vectors
   * - ``parse_model``
     - Frame parsing in the order of checks of the specification, reason codes and descriptor
       fields
   * - ``tcpst_model``
     - Per-direction TCP state, packet classes, window and PAWS checks, RST validation, midstream
       pickup and timeouts
   * - ``lookup_model``
     - Cuckoo table with stash, flow handles and generations, and the verdicts of the lookup
       pipeline
   * - ``flows``, ``streams``, ``fragments``
     - Flows with their two directions and expected streams, and fragment reassembly
   * - ``segments``
     - The segment array of one direction: up to eight sorted, disjoint and non-adjacent
       segments, the five fill cases, the overlap compare under either policy, and the blocks of
       each segment by the placement rules of :doc:`interface` (new segments at a block start,
       appends in the last block's free space, prepends ending at a block boundary)
   * - ``buf_model``
     - The block pool seen from its ports: reservation outcomes, the numbers each client holds
       (a number handed out twice, a free of a number never handed out and a double free fail),
       arming of the empty events, refusal counts, gauges and pressure
   * - ``top_model``
     - The whole block, frame by frame: the outcome of each frame (reason, flow, direction), the
       expected streams, events and counters
   * - ``emit_model``, ``mem_model``, ``csr_model``
     - Expected behaviour of cro_emit (context slots, beats), cro_mem (port mapping, write IDs,
       per-block order, arbitration) and the register file
   * - ``scanner_model``
     - The scanner of one lane. It checks the scanner stream rules and returns contexts.
   * - ``dram``
     - AXI4 subordinate memory for the top level and a client-side memory for unit harnesses
   * - ``invariants``
     - The delivery check of the first invariant
   * - ``ownership``
     - The testbench's shadow of the free stacks, built from the DRAM writes and reads it sees

``TopModel`` takes a set of feature switches. ``FIRST_INTEGRATION`` gives the specified behaviour
of a build without out-of-order buffering, fragment reassembly, the aging sweep and the pressure
flush, and ``FULL_DESIGN`` gives the full behaviour. The top-level tests run with out-of-order
buffering switched on, the blocks built so far, and the tests of blocks not yet built with
``FULL_DESIGN``. When traffic reaches behaviour the model does not cover, it raises
``NotModelled`` instead of guessing.

When a test gives it the hash keys, ``TopModel`` places every new flow in the cuckoo table of
``lookup_model`` (bucket 1, then bucket 2, then the shortest displacement chain, then the stash)
and predicts ``STAT_STASH_OCCUPANCY`` and the refusals of a full stash (``REASON_TABLE_FULL`` with
``EVENT_TABLE_FULL``). A deleted flow frees its way or stash slot at the deletion, and a flow
created again by the packet that deletes it keeps the home of its line. The model moves no stash
record into a freed way as the displacement engine does, so after a flow in a bucket is deleted
its ``STAT_STASH_OCCUPANCY`` holds only once the ways are full again.

The out-of-order store keeps each direction's segments with their blocks and the entry count
of each of their leaves. It predicts the delivered bytes and gaps, ``EVENT_RETRANS_DIFFER``,
``EVENT_NINTH_HOLE``, quota flushes, flushes at a full root node (cause 1), refusals for want of
blocks or segment arrays, and the free block and segment-array gauges at every quiescent point.
Drains are taken as instantaneous, so a quota or pool refusal is predicted only where the test
lets the traffic drain first.
A packet whose bytes end beyond a held FIN, or whose FIN lies below held bytes or a held FIN, is
refused with ``REASON_OUT_OF_WINDOW``, and the record keeps the last-seen time and the
direction's ``ts_recent``, ``lane``, ``lane_valid`` and ``fin_seen`` that it had before the
packet. A store that its own quota flush leaves wholly before the in-order point gets
``REASON_OLD_DATA`` and keeps the last-seen time, ``ts_recent`` and ``fin_seen`` in the same way.

Leaves are counted by internal rule 3 of :doc:`interface` and the fill cases of :doc:`seg`. A new
segment and every append fill leaves of 31 entries. A prepend goes into the first leaf where the
entries fit, and otherwise into one or two new leaves ahead of it, the second of two holding 31
entries. At every hole of a merge the next segment's first leaf is packed behind the tail leaf
where the entries fit. A store that takes a segment past 31 leaves flushes the direction with
cause 1 before the packet is handled again, as a quota flush does. The root is checked before
the quota, so a store that also crosses the quota gets cause 1.

The model raises ``NotModelled`` where the outcome depends on timing or on a choice the
specification leaves free: an in-order store with the pool nearly empty, a refusal whose event
depends on whether an in-order store re-armed it, payload beyond a FIN that a quota flush
reached, and index nodes close to running out.

Simulation
----------

Unit tests call ``cro_sim.run()`` (``dv/cro_sim.py``), which builds the design with Verilator,
runs a cocotb module against it and fails the pytest test when a cocotb test fails or none runs.
The build always includes the checker file list of the unit (``dv/chk/<unit>_chk.f``), so the
bound assertions are active whenever the unit is simulated.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Option
     - Effect
   * - ``--assert``
     - Concurrent and immediate assertions are checked
   * - ``--x-assign unique``, ``--x-initial unique``
     - X assignments and flops without a reset take random values instead of zero
   * - ``+verilator+rand+reset+2``, ``+verilator+seed+<seed>``
     - Those random values are drawn at run time from the seed
   * - ``-Wno-lint``, ``-Wno-style``, ``-Wno-fatal``
     - Lint warnings are left to ``make lint``
   * - ``CRO_BUILD``
     - Build and run folders are placed under ``$CRO_BUILD/sim/<name>``

The top-level tests build ``cro_tre`` once with the same options from ``rtl/cro_tre.f`` and
``dv/tests/top/tb.f``, which adds the checker lists of the units, and run each cocotb test in a
folder of its own. Parallel pytest workers take turns on that build through a lock file. Without
``rtl/cro_tre.f`` all top-level tests fail.
cocotb picks the tests of a run by the end of their names, so the name of a top-level test must
not end in the name of another (``latency`` would also run a test named ``drain_latency``).

Seeds
~~~~~

Random choices in the tests are made by ``random.Random`` objects with fixed seeds, so a run can
be repeated. ``CRO_SEED`` (default 12345) sets the Verilator seed of the random initial state.
The top-level tests also derive their stimulus from it (``CRO_SEED`` + n for test n of ``top_tb.py``,
counted from zero), so a new value gives new top-level traffic as well as a new initial state. Unit
testbenches seed their stimulus from constants or from the test name, so ``CRO_SEED`` changes only
their initial state, and ``test_lookup`` passes seed 1 and ignores it. A failing seed is repeated
with, for example:

.. code-block:: sh

    CRO_SEED=7 CRO_BUILD=$PWD/build/seed7 python3 -m pytest dv/tests/top -q

``CRO_STIMULUS_SEED`` (default ``CRO_SEED``) takes the place of ``CRO_SEED`` as the stimulus seed of
``top_tb.py``, ``top_pool_tb.py``, ``top_mixed_tb.py``, ``top_frag_tb.py`` and
``top_cover_tb.py``, so their traffic can be changed while the initial state is kept, and the
initial state while the traffic is kept. Tests that pin a seed of their own
(``test_block_fill_seed_2024``, ``test_mixed_plain_90210``) ignore both.

``CRO_TOP_SCALE`` (default 1) scales the number of connections and frames in the larger top-level
tests.

Unit testbenches
----------------

Pytest nodes in this chapter are given relative to ``dv/tests``, and cocotb tests run by a node are
named after it in parentheses. Where a unit has handshakes, its testbench drives random ready
signals, resets the unit in mid-traffic and presents a transfer in the first cycle after reset.

.. list-table::
   :header-rows: 1
   :widths: 22 16 24 38

   * - Unit
     - Harness
     - Pytest nodes
     - cocotb tests
   * - cro_fifo, cro_fifo_direct, cro_skid, cro_arb_rr, cro_arb_pri, cro_ram_1rw, cro_ram_1r1w,
       cro_rst_sync
     - the module itself
     - ``unit/common/test_common.py`` ``::test_fifo``, ``test_fifo_direct``, ``test_skid``,
       ``test_arb_rr``, ``test_arb_pri``, ``test_ram_1rw``, ``test_ram_1r1w``, ``test_rst_sync``,
       ``test_ram_1rw_macro``, ``test_ram_1r1w_macro`` (the macro tiling of :doc:`synthesis`)
     - random_traffic, full_throughput, reset_mid_traffic, ordering, throughput,
       fixed_priority, round_robin_random, round_robin_fairness, one_port_against_dict,
       two_port_against_dict, release_timing, short_pulse
   * - cro_free_stack
     - ``tb_cro_free_stack``
     - ``unit/common/test_common.py::test_free_stack`` (four parameter sets)
     - bump_then_exhaust, sequential_frees_come_back_consecutive, random_traffic_with_spills,
       churn_around_the_thresholds, init_with_spill_pending, init_with_reads_in_flight,
       reset_mid_traffic, sustained_rate, generation_wraps
   * - cro_parse
     - ``tb_cro_parse``
     - ``unit/parse/test_parse.py::test_parse``, ``::test_parse_port1``
     - header_variants_test, random_readout_test, line_rate_test, ring_full_test, order_test,
       reset_test, enable_test, spec_cases_test, send_fairness_test
   * - cro_tcpst
     - ``tb_cro_tcpst``
     - ``unit/tcpst/test_tcpst.py::test_tcpst``, ``::test_tcpst_random``,
       ``::test_tcpst_random_strict``
     - directed_scenarios, reset_in_traffic, random_stream (``::test_tcpst_random``),
       random_stream_strict (``::test_tcpst_random_strict``)
   * - cro_age, cro_age_sweep, cro_age_track
     - ``tb_cro_age``
     - ``unit/age/test_age.py::test_age``
     - sweep_rate_and_coverage, expiry_classes_across_wrap, time_base_wrap, probe_backpressure,
       tracker_choice, tracker_random, reset_mid_sweep
   * - Lookup pipeline (cro_flow, cro_fcache, cro_tcpst, cro_mem)
     - ``tb_cro_lookup``
     - ``unit/lookup/test_lookup.py::test_lookup``, ``::test_lookup_deletions``,
       ``::test_lookup_full_buckets``
     - bring_up, handshakes_both_ports, sustained_hits, hit_passes_miss, miss_merging,
       shared_bucket_syns, stash_fill_refused, displacement_chain, dirty_victim_rehome,
       expiry_and_age_probe, recreate_after_reset, reset_in_traffic; refused_beyond_held_fin,
       data_waits_for_end_room, deleted_bucket_ways_freed, deleted_ways_of_three_buckets,
       deleted_pinned_victim, deleted_by_merged_replay (``::test_lookup_deletions``);
       new_flow_beside_full_buckets (``::test_lookup_full_buckets``);
       mover_deleted_in_chain, victim_deleted_in_chain, middle_victim_deleted_in_chain,
       merged_victim_deleted_in_chain (``::test_lookup_chain_deletions``)
   * - cro_mem
     - ``tb_cro_mem``
     - ``unit/mem/test_mem.py::test_mem``, ``::test_mem_random``, ``::test_mem_stalled_ar``;
       ``unit/mem/test_mem_status.py::test_mem_status``, ``::test_mem_status_random``
     - first_cycle_after_reset, priority_order, starvation_guard_writes,
       starvation_guard_reads, read_after_write, throughput; random_traffic_with_reset
       (``::test_mem_random``); granted_read_behind_stalled_ar (``::test_mem_stalled_ar``);
       write_stall_under_backpressure, read_stall_and_reads_in_flight
       (``::test_mem_status``); random_traffic_with_errors (``::test_mem_status_random``)
   * - cro_buf
     - ``tb_cro_buf``
     - ``unit/buf/test_buf.py::test_buf``, ``::test_buf_small`` (proof configuration)
     - first_cycle_and_bump, exhaust_and_recover, quota_refusals, random_traffic,
       sustained_rate, alternating_without_thrash, pressure_hysteresis, pressure_gauges,
       reset_mid_traffic
   * - cro_frag with cro_buf
     - ``tb_cro_frag``
     - ``unit/frag/test_frag.py::test_frag``, ``::test_frag_open_4096``
     - first_cycle_after_reset, orders_ipv4_ipv6, drops_and_events, timeout,
       datagram_9216_in_8_byte_fragments, full_pool, reset_mid_traffic, stash_and_full_rows,
       open_4096
   * - cro_seg control half with cro_buf
     - ``tb_cro_seg``
     - ``unit/seg/test_seg.py::test_seg``
     - five_cases, ninth_hole, nine_closed_segments, merge_racing_drain, dying_array,
       dying_table_full, quota_flush, stale_array, murphi_push_before_issue, murphi_flush_push_order, murphi_done_generation,
       murphi_dying_queued; ``::test_seg_spill`` (ready_spill)
   * - cro_emit
     - ``tb_cro_emit``
     - ``unit/emit/test_emit.py::test_emit``
     - context_mode, replay_mode, mode_change, single_direction_trains,
       open_burst_continuation, side_queue, directions_1024, reset_mid_traffic
   * - cro_csr
     - ``tb_cro_csr``
     - ``unit/csr/test_csr.py::test_csr``
     - reset_values_and_access_types, field_readback_and_cfg, locking,
       range_checks_with_strobes, reserved_bits_on_ranged_registers, unmapped_addresses,
       counters_cross_high_word, gauges_and_status, event_queue, event_threshold_interrupt,
       interrupt_clear_races, bus_corner_cases, reset_in_mid_traffic, random_register_traffic,
       random_raw_traffic

The random stream of cro_tcpst has 6,000 steps over up to 24 connections: handshakes with
scales 0 to 15, sequence numbers across the 2^32 wrap, RST validation, PAWS, data in and far out
of the window, and drain, probe and flush requests. random_stream checks every step against the
model except the datagrams whose lookup deletes the flow and creates it again (internal rule 5 of
:doc:`interface`, 12 steps), which it counts and logs. It fails on any other mismatch, on a
latency that changes or lies outside 1 to 6 cycles, and when fewer than 5,001 steps are checked.
random_stream_strict runs the same stream with those datagrams checked as well and is a strict
expected failure until a datagram on an expired flow that holds segments is stored.

Every cro_mem test checks the order of reads and writes at both AXI ports. An AW handshake opens
its bytes until the B response of its ID, and an AR whose bytes overlap an open write must not be
presented, so the AR of a read that comes before a write must have its handshake before that
write's AW. An AR and an AW in the same cycle count as the AW first, and a write is still open in
the cycle of its B. granted_read_behind_stalled_ar holds ``arready`` low while a read of a block is
granted behind zero, one or two other reads, and then offers a write to that block from the same
or another client with ``awready``, ``wready`` and ``bvalid`` prompt (B after 60 to 80 cycles).
``arready`` rises once the write's AW is out, or after 150 cycles without it. Both ports are
covered. The test then runs random traffic on four blocks with ``arready`` low for 40 to 200 cycles
at a time, and fails when fewer than 20 writes are offered while a read of their block is waiting
for its AR.

The cro_seg testbench holds the control half with cro_buf, a DRAM model and stand-ins for the
store engine and the drain slots (described in :doc:`seg`). Its directed tests take their expected
values from a small model of the buffering rules in the test. The overlap policies and the
store engine's compares are not covered there. cro_frag is simulated alone in ``tb_cro_frag`` (see
:doc:`frag`) and at the top level by ``dv/tests/top/test_top_frag.py``, both with scapy's
``defragment`` as the independent check.

Top-level testbench
-------------------

The top-level testbench (``dv/tests/top``) drives ``cro_tre`` through its flat ports and feeds each
frame to ``TopModel`` as it is sent.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Component
     - Function
   * - MAC drivers
     - A cocotbext-axi ``AxiStreamSource`` on ``s0_rx`` and ``s1_rx``. Frames are built with scapy
       by ``top_traffic.Conversation``: handshakes, data, FIN, RST, segments at any sequence
       offset and IP fragments, over IPv4 or IPv6, with zero to two VLAN tags, window scale and
       timestamp options. Cycles with ``tvalid`` high and ``tready`` low are counted while a
       target is measured.
   * - Pass-through sinks
     - Random ``tready`` on ``m0_pt`` and ``m1_pt``. Each frame is compared with the frame sent,
       and its reason, flow_valid, flow ID and direction with the model. Order is checked per
       order class: frames decided by the parser per port, and frames that enter the lookup per
       flow key.
   * - DRAM model
     - ``AxiDram`` on ``m0_axi`` and ``m1_axi``, both backed by one memory. Read data is taken at
       the AR handshake and returned 120 cycles later at the earliest. When several reads are due,
       the next burst is picked at random among their IDs, so reads of different IDs return out of
       order while one ID keeps its order. B responses follow after 8 to 60 cycles, also out of order across
       IDs. Lines that were never written read as a hash of their address, so a read before the
       first write returns visibly wrong data. All responses are OKAY.
   * - Ownership shadow
     - ``OwnershipShadow`` sees every write burst and read address of both DRAM ports. A
       pointer written to the block, index-node or segment-array free stack is known to be free
       until a read covers its entry. A write to that block, node or array in the meantime, a
       pointer spilled twice, or an access outside every configured region is an error. Every
       whole segment array written back is decoded by the layout of :doc:`seg`, and its valid
       segments must be sorted, disjoint and non-adjacent, at most eight besides a draining head,
       none empty and none longer than its blocks. A segment that starts at or before the
       array's in-order point may start where the one before it ends and hold up to 1,023
       blocks, and the others at most 961. Pointers that never leave the on-chip stack
       caches are not seen. At every quiescent point the arrays whose last access was a live
       write-back (so their DRAM copy is current) are walked from the root and the leaf chain
       down to the blocks, as described below.
   * - Scanner model
     - One ``ScannerLane`` per lane with random ``tready`` and, in ``test_reorder``, pauses of
       50 to 400 cycles started with a chance of 1 in 1,500 per cycle. It checks the scanner rules of
       :doc:`interface` beat by beat and returns a context a set number of cycles after each
       context-mode burst. The returned context is a hash of the previous context and the bytes
       delivered, so a lost, stale or reordered context is detected. A context beat marked fresh
       is an error when the direction's previous burst was a context burst and ``SCAN.MODE`` has
       not changed since 64 cycles before that burst.
   * - CSR master
     - A cocotbext-axi ``AxiLiteMaster`` on ``s_csr``. ``Bench.bring_up()`` follows the bring-up
       sequence of the specification: sizes, region bases and keys, then ``CTRL.ENABLE``, then
       ``STATUS.READY``.

At the end of each test ``Bench.finish()`` checks the following:

1. Each scanner stream equals the model's stream run by run, with its gaps and its end kind.
2. Every accepted byte was delivered once, in order, or lies under a gap marker (the first
   invariant). Where the stream has not ended, an accepted byte past the last delivered one
   must lie in a segment that the model still holds.
3. Streams cut by a reset in mid-traffic match the model's streams as far as they got.
4. The statistics counters that the model predicts have their predicted values, record cache hits
   and misses add up to the lookups, and the AXI error and event overflow counters are zero. In
   tests of the full design ``STAT_FREE_BLOCKS`` and ``STAT_FREE_SEG_ARRAYS`` equal the model's
   count, and ``STAT_FREE_NODES`` equals ``NODE_COUNT`` when nothing is buffered.
5. The event queue, popped through the registers, holds exactly the model's events.
6. For the conversations without deliberate errors that the test names (at most 48), tshark's
   follow-TCP output of the recorded frames equals the bytes delivered to the scanner. A missing
   tshark is an error. Reordered frames and retransmissions with equal contents count as
   conversations without errors, because tshark reassembles them as well.
7. The ownership shadow reported nothing.
8. The segment walk found no fault.

The segment walk runs in ``Bench.finish()`` and at each quiescent point a test waits for with
``Bench.settle()``. For every segment array whose DRAM copy is current it follows each valid
entry's leaf chain from its head leaf as a drain does (the tail leaf's count and last block are
taken from the entry, leaf headers and root words from DRAM) and checks the following:

* no block and no index node is listed twice, whether by one segment or two;
* no listed block, node or array lies in a free-stack entry that was spilled and not read back;
* the leaves of the chain are those listed in the segment's root, and the listed bytes add up to
  the segment's length and its blocks to the entry's block count;
* the array holds exactly the segments the model holds for the direction, each with the block
  placement of the placement rules, the leaf entry counts of the packing rules and the payload
  bytes the model predicts.

Arrays held in the segment-array cache are not walked, so the walk sees only directions whose
array was evicted, in practice tests with more than 32 buffered directions (``test_block_fill``)
or with long waits. The log line ``segments walked from DRAM to their blocks`` gives the count.

The segment-array invariant (sorted, disjoint and non-adjacent) is asserted by the model at every
store. In the design it is checked on the segment arrays written back to DRAM and, for arrays
that stay cached, only through the delivered streams.

The tshark check of item 6 runs in these out-of-order tests of ``test_top.py``, on the
conversations that end with FINs or stay open: ``test_out_of_order_delivery``,
``test_reorder``, ``test_fill_cases``, ``test_merge_racing_drain``,
``test_wrap_hole_scale_14``, ``test_fill_steps_aside``,
``test_scattered_pool_single_connection``, ``test_latency_during_drains``,
``test_drain_root_other_port``, ``test_drain_root_own_port``,
``test_line_rate_out_of_order`` (the first 40 conversations), ``test_block_fill`` (the first
48 flows) and ``test_fin_after_drain_closes``, and in ``test_syn_data_established``.
``test_top_mixed.py`` runs it as described below. The tests that send differing bytes, are
refused or flushed, expire, or reconnect on the same 5-tuple are compared with the model only
(``test_retransmission_differs``, ``::test_retransmission_differs_deep``,
``::test_overlap_waits_for_store``, ``::test_rst_with_eight_segments``,
``::test_quota_and_pool``, ``::test_owed_gap``, ``::test_recreate_with_buffered_data``, the
cases of C10 to C15 other than those two, the cases of C20 and C21, and the pool tests). Each run logs how many
conversations tshark followed.

The measured targets are written to ``$CRO_BUILD/results/``: ``line_rate.txt``,
``line_rate_ooo5.txt``, ``line_rate_ooo10.txt``, ``block_fill.txt``, ``drain_rate.txt``,
``latency_during_drains.txt`` and ``latency.txt``. ``make test`` runs the out-of-order line-rate
and block-fill tests with 300 frames per port and 48 flows. ``make measure`` runs them at full length (``CRO_MEASURE=1``, 1,200
frames per port and 256 flows) together with ``test_line_rate`` and
``test_scattered_pool_single_connection``, and it fails where a test still marked as an expected
failure fails. In the line-rate tests 5% or 10% of the data frames of each port are sent late. They are
drawn from the frames that have a later frame in their flow, and each is sent behind one to
three later frames of its flow. The result file gives the number of frames that the model
classes as out of order.

``test_top_mixed.py`` sends random traffic of 16 connections (12 with fragments) over IPv4 and
IPv6 on both ports, in three phases. Under ``CRO_MEASURE=1``, which ``make measure`` sets, both
variants run 64 connections in six phases. In each phase the new bytes of each direction are
cut into pieces of 1 to 1,460 bytes, which are sent in a random order with at most eight
segments buffered, 5% of them on the other port, with retransmissions of
equal bytes and retransmissions into buffered segments with some bytes changed. A third of the
connections match a last-wins entry of the prefix table and the rest use the first-wins default.
The scanner is ready on 70% of the cycles and pauses, and the DRAM model accepts write addresses
on 50%, write data on 60% and returns write responses on 70% of the cycles. Each phase is split
by a quiescent point with the segment walk. The last phase ends each connection by FINs, by a
valid RST while the other direction holds segments behind a hole, by FINs and a new connection
on the same 5-tuple, or not at all. ``test_mixed_plain`` sends no fragments, and
``test_mixed_plain_90210`` repeats it with stimulus seed 90210 on initial state 31337. In
``test_mixed_fragments`` a fifth of the pieces are 1,500 to 5,000 bytes long, and in most
parts of a phase one piece of 200 bytes or more of the connection is sent as a datagram of at
least two IP fragments in order, reversed or shuffled, some spread over both ports, and some
after bytes inside its range that differ. The order of a
datagram against later packets of its flow is free, so a datagram is the last frame of its flow
before the next quiescent point. The model gives every delivered byte, gap, end and event. The
test also fails when the stimulus misses one of its cases (each policy's differing
retransmission, an equal retransmission, each ending, and with fragments a datagram in order,
behind a hole, filling the hole at the in-order point and around differing bytes under each
policy) or when no segment array was written back during the run. Data frames acknowledge only
what the other side had sent when the phase began, because tshark treats bytes acknowledged
before it saw them as lost. Connections with changed bytes, a RST or a reconnect are left out
of the tshark check, and scapy's ``defragment`` checks the datagrams of the connections without
changed bytes.

The cases of ``test_top_frag.py`` that place datagrams against buffered bytes give each flow one
arrangement: behind one or two holes (``test_frag_lands_late``), filling the hole at the in-order
point, between two segments, in front of a segment and behind one (``test_frag_fills_hole``), and
around buffered bytes that differ, in order and out of order, over the head or the tail of a
segment, over two segments and over equal bytes (``test_frag_surrounds_first_wins``,
``::test_frag_surrounds_last_wins``). The delivered bytes are built by the test from the policy,
the ``EVENT_RETRANS_DIFFER`` of each flow (direction, first overlapped sequence number, overlap
length and policy) is compared with the test's own list, and 48 further directions with one
segment each push the flows' arrays out of the direct-mapped cache before the walk. An array
that is still cached or was read after its last write-back is not current in DRAM, so the walk
reaches only some of these flows, and the test fails when it reaches none.
``test_frag_recreate_half_open`` and ``::test_frag_recreate_expired`` send a SYN with data as
fragments on the 5-tuple of an expired flow, without and with an open stream and segments.
In both, the datagram must be stored for the new flow, so its bytes reach the scanner exactly
once under the new flow ID from offset 0. ``::test_frag_recreate_expired`` also checks that the
old flow's streams are aborted as an expiry ends them and that every block, node and array is
free at the end. It is a strict expected failure, because the design does not yet store such a
datagram (:doc:`flow`, Known limitations). ``test_frag_syn_unfragmented`` sends such SYNs whole
on new flows.

The remaining cases of ``test_top_frag.py`` are listed below. Each gives every flow its own
arrangement and ends with the checks of ``Bench.finish()``, so the three invariants hold in each.
Where two flow counts are given, the one in parentheses runs under ``CRO_MEASURE=1``.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Stimulus and checks
   * - ``test_frag_atomic``
     - IPv6 data frames with a fragment header of offset 0 and M clear, in order and behind a
       hole, on 2 (4) flows. They reuse the identification of a datagram that is left open
       meanwhile and completed afterwards. The frames must be handled as whole packets, the
       datagram must be unaffected, and tshark follows the flows.
   * - ``test_frag_checksum``
     - 2 (4) flows over IPv4 and IPv6, each with a datagram of odd length that passes, three
       datagrams with one byte changed in the first fragment, in a middle fragment or in the TCP
       checksum field (each discarded and counted under ``STAT_REASON_TCP_CHECKSUM``, then sent
       again whole), and a datagram whose bytes were changed by +1 and -1 in two 16-bit words
       of different fragments, which passes and is delivered as changed.
   * - ``test_frag_bridges_first_wins``, ``::test_frag_bridges_last_wins``
     - Datagrams against buffered bytes that differ, one arrangement per flow, 6 (12) flows.
       The datagram runs from inside a segment's last block to inside the next segment's first
       block with both or only the second overlap differing, ends inside the first block of a
       segment, starts inside the last block of one, starts at the in-order point and covers the
       first block of the next segment, or is 8,200 bytes long (a chain of two leaves) around
       two segments and over the first block of a third. Each arrangement runs over one family,
       and over IPv4 and IPv6 under ``CRO_MEASURE=1``. The bytes
       each policy gives, one ``EVENT_RETRANS_DIFFER`` per datagram with its flow, direction,
       first overlapped sequence number, overlapped length and policy, and every block, node
       and array free at the end are checked. The free-block gauge is not compared while the
       datagrams are buffered and the arrays are not walked, because the blocks that a linked
       datagram holds are not specified yet.
   * - ``test_frag_recreate_closed``
     - A SYN datagram on the 5-tuple of a flow that both FINs closed is stored for the new flow,
       and its bytes reach the scanner once under the new flow ID from offset 0. The old
       streams stay ended by their FINs, and every block, node and array is free at the end.
       2 (4) flows.
   * - ``test_frag_recreate_reset``
     - A SYN datagram is sent on the 5-tuple of a flow reset by a valid RST while both
       directions held segments. The record still names the peer's array, so the datagram
       deletes the old flow as ``SEG_DELETE`` does and must then be stored for the new flow.
       The checks are those of ``test_frag_recreate_closed``, with the old streams aborted by
       the RST. 2 (4) flows.
       Strict expected failure, because the design does not yet store such a datagram
       (:doc:`flow`, Known limitations).
   * - ``test_frag_recreate_in_line``
     - An ACK deletes an expired half-open or established flow, and a SYN datagram then creates
       the flow again in the cache line of the deleted record. Its bytes must reach the scanner
       under the new flow's ID from offset 0. 2 (4) flows.

The model takes a datagram at its completing fragment, while the design may process it after
packets of its direction sent later. The cases of items C16 and C17 therefore send only stimuli
whose streams, reasons, events and gauges are the same in every processing order: no bytes overlap,
packets with payload that follow a datagram arrive on the direction's lane, where a stored and a
cut packet both get ``REASON_NONE``, no order opens a ninth hole (a direction has at most eight
datagrams outstanding, or sixteen of consecutive ranges, which leave at most eight segments), and
nothing stays buffered at the end, because the blocks of buffered segments depend on the order in
which they were stored. ``test_frag_random_split`` sends its frames without holding a flow for its
frames on the other port, and a port that stops reading out fails the case after 30,000 cycles
without quiescence.

Top-level tests of blocks that are not built yet run against ``FULL_DESIGN`` and carry a strict
``xfail`` mark that accepts only an ``AssertionError``. A failed check is then the expected outcome,
while a build error or an unexpected pass fails the suite. The mark is removed when the block
lands. The tests of the out-of-order path also count a design assertion that stops the
simulation as a failed check, and fail when the model does not cover their stimulus
(``NotModelled``) or the testbench itself breaks.

Seed probes
~~~~~~~~~~~

The out-of-order tests were repeated on the RTL of an earlier release with stimulus seeds 4242, 60606
and 271828 on initial state 12345, and with initial states 1, 7 and 31337 on stimulus seed 12345,
one simulation per pytest node. Every run in the table passed, ``test_pool_reset_stale`` as its
expected failure.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Test
     - Seeds run
   * - ``test_top.py::test_reorder`` (5% and 10%), ``::test_block_fill``
     - all six
   * - ``test_top_mixed.py::test_mixed_plain``, ``::test_wrap_edge_scale_14``
     - all six
   * - ``test_top_pool.py``, every case but ``pool_race``
     - all six
   * - ``test_top_pool.py::test_pool_race``, ``::test_pool_race_flush``
     - 4242, 60606, 1 and 7
   * - ``test_top_mixed.py::test_mixed_fragments``, ``test_top.py::test_line_rate_out_of_order``
       (10%)
     - 4242, 60606 and 7
   * - ``test_top.py::test_line_rate_out_of_order`` (5%)
     - 4242 and 7
   * - ``test_top.py::test_out_of_order_delivery``
     - 4242

The other seeds of these tests were not run, and
``test_block_fill_seed_2024`` and ``test_mixed_plain_90210`` pin their own seeds. The
full-length ``test_mixed_plain`` (``CRO_MEASURE=1``) failed on that release at five of its eight
segment walks, and it passes in ``make measure`` on this release.

Block pool tests
~~~~~~~~~~~~~~~~

``dv/tests/top/test_top_buf.py`` runs the cases of ``top_buf_tb.py`` on the top-level bench, with
the bound checkers of every unit on.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Stimulus and checks
   * - ``test_acked_fill_seed_2024``
     - The block fill of ``test_block_fill_seed_2024`` (48 flows, bench seed 2024) with every
       handshake followed by the responder's ACK, then the fills and both FINs of every flow
   * - ``test_acked_fill_flows_160``
     - The same with 160 flows and bench seed 2028 on initial state 2024. The free port of cro_seg
       waits here while a higher-priority free of cro_seg arrives, so ``m_free_stable`` of
       ``cro_buf_free_chk`` checks that the port holds its waiting free
   * - ``test_out_of_window_refusals``
     - Packets and RSTs beyond the window, and payload past a held or reached FIN, sent into
       directions that hold holes only, that drain behind a scanner ready 40% of cycles, or that
       hold a FIN behind a hole. Once every flow has ended, ``STAT_FREE_SEG_ARRAYS``,
       ``STAT_FREE_BLOCKS`` and ``STAT_FREE_NODES`` must read 2^``SEG_ARRAYS``, ``POOL_BLOCKS`` and
       ``NODE_COUNT``

Pool, flush and reset tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/top/test_top_pool.py`` runs the cases of ``top_pool_tb.py`` on a bench derived from
the aging bench, with the scanner and the DRAM ready 85% of cycles. Where the outcome of a frame
depends on a race with a pressure flush, the frame is sent without a prediction. Once its
pass-through frame shows the outcome, the model takes it in the order the block chose: a store
refused for a resource that a flush had not yet freed, or granted because one had, and a flush
before or after the direction's own packet. Every other frame is predicted as it is sent, and
every test ends with ``Bench.finish()``. The flushes are learned from the events and applied to
the model once per direction. A repeated flush event of a direction and a choice against the
largest-first rule are collected in their own known-issue category, so each case that flushes
under pressure or resets is a pair of pytest tests: the case and the check of those categories.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - Stimulus and checks
   * - ``pool_race``
     - POOL_BLOCKS 256, LOW_WATERMARK 1. In each trial one direction takes the whole pool in
       two segments behind a hole, and the packet that fills the hole follows the last store
       by 0 to 120 cycles, on the lane's port (cut through) or the other one (refused for want
       of a block). Pressure is unmasked to ``irq``. The flush event's in-order point and the
       packet's reason tell the order. The case fails when either order never happened, and it
       stops at the first trial that leaves the pool short. Under ``CRO_MEASURE=1`` it runs 64
       trials with the packet 0 to 62 cycles after the last store.
   * - ``pool_arrays``
     - SEG_ARRAYS 4 (16 arrays). The 16th array taken raises pressure, and six more directions
       store right behind it. Fails unless at least one store was refused for want of an
       array. Every ``EVENT_SEG_ARRAYS_EMPTY`` must name a refused store.
   * - ``pool_nodes``
     - NODE_COUNT 64. Thirty one-block segments hold 60 nodes, the 31st segment raises
       pressure, and four more directions store behind it. The model counts two nodes for a
       segment made by one packet of at most 31 blocks and otherwise predicts only the outcome
       the block chose. Fails unless a store was refused for want of a node.
   * - ``pool_stale_key``
     - A flow holding 80 blocks expires, and with the scanner held its key is taken by a new
       flow holding 4 blocks. Three larger directions then raise pressure. No flush event may
       name the new flow with a count it never reported.
   * - ``pool_context_refused``
     - Context mode. A direction's first payload is refused out of order, its in-order store on
       the other port is refused as well, and later payload is cut through. The first burst of
       the direction must start with a fresh context beat.
   * - ``pool_context_datagram``
     - Context mode. A direction's first payload is a reassembled datagram, followed by two
       packets. Its first burst must start with a fresh context beat.
   * - ``pool_flushed_streams_end``
     - POOL_BLOCKS 256, LOW_WATERMARK 64, HIGH_WATERMARK 128. Eight directions store six
       segments of 1,000 bytes behind a hole (seven for the first), and the last store of the
       eighth raises pressure.
       A valid RST from the other direction ends one flushed flow and the rest expire. Every
       stream that a flush began must end with abort.
   * - ``pool_reset``
     - Resets of 3 cycles during the clear sweep, 1 cycle while pressure flushes drain and 8
       cycles while the sweep deletes flows. In each cycle of reset and the two after it every
       ready and valid output of ``cro_tre`` must be low, and an ID read presented from the
       first cycle after reset must be accepted two cycles after ``rst_n`` is first sampled
       high. After each reset no DRAM line written before it may be read before it is written
       again. Streams cut by a reset must match the model as far as they got, counting bytes
       the model still held as possibly flushed.
   * - ``pool_queued_extend``, ``pool_queued_merge``, ``pool_waiting_extend``,
       ``pool_flushed_extend``
     - Lane 0's scanner is held while in-order segments on port 1 extend a segment whose drain
       is queued or flushed, or one stored back to back behind a slow store path (item C19).
       The frames are followed to their pass-through frames while the scanner is held, and the
       streams, counters, events and gauges are checked after it is released. A drain waits
       only until the plans made before it are reported, so the stores that extend it while it
       waits are bounded by the store path, and no case holds a waiting drain past the range.

Stalled-scanner tests
~~~~~~~~~~~~~~~~~~~~~

``dv/tests/top/test_top_stall.py`` runs the cases of ``top_stall_tb.py`` (items C30 and C31) on
the pool bench. The scanner of lane 0 is held by setting its ready rate to zero, and the frames
are followed to their pass-through frames while it is held. The model has no rule for a
direction whose drains cannot start, so in ``test_stall_nine_segments`` the bench gives it the
refused piece as an in-order store refused with no pool block free. That skips its bytes in the
same way, and the bench then names the event ``EVENT_NINTH_HOLE`` and leaves the gap marker
with the array, which counts its bytes.

Assertions
----------

Each checker module in ``dv/chk`` is bound to one RTL module and compiled into each simulation
that contains that module. Properties named ``m_*`` are assumptions on the testbench, which Verilator checks
like assertions. The checkers of cro_arb_pri and cro_rst_sync use immediate assertions.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Checker (bound to)
     - Properties
   * - cro_ram_1rw_chk
     - a_addr_range, a_no_x_control, a_rdata_held
   * - cro_ram_1r1w_chk
     - a_waddr_range, a_raddr_range, a_no_x_control, a_rdata_held
   * - cro_fifo_chk
     - a_ready_in_reset, a_valid_in_reset, a_count_range, a_no_push_full, a_no_pop_empty,
       a_ready_when_space, a_count_step, a_out_stable
   * - cro_skid_chk
     - a_ready_in_reset, a_valid_in_reset, a_skid_needs_out, a_ready_registered, a_out_stable,
       a_no_loss
   * - cro_arb_rr_chk
     - a_onehot, a_subset, a_work_conserving, a_index, a_rotates
   * - cro_arb_pri_chk
     - a_onehot, a_subset, a_work_conserving, a_lowest_wins, a_index
   * - cro_rst_sync_chk
     - a_release_timing
   * - cro_free_stack_chk
     - a_free_ready_reset, a_alloc_valid_reset, a_no_alloc_empty, a_empty_flag, a_alloc_range,
       a_free_range, a_count_range, a_count_init, a_count_step, a_alloc_stable, a_rd_stable,
       a_wr_stable, a_rd_one_beat, a_wr_aligned, a_spill_after_reads, a_reads_bounded
   * - cro_parse_chk (cro_parse)
     - a_ready_in_reset, a_valid_after_reset, a_pt_stable, a_cut_stable, a_store_stable,
       a_desc_stable, a_frag_stable, a_rx_stable, a_verdict_stable, a_reread_latency,
       a_reread_no_stray, a_frag_no_reread, a_slots_bound, a_verdict_for_sent_slot,
       a_no_readout_before_verdict, a_readout_once, a_reread_sent_slot, a_desc_is_pipe,
       a_frag_is_fragment, a_cut_empty_closes, a_store_empty_closes
   * - cro_parse_rx_chk
     - a_ring_bound, a_ring_no_overwrite, a_end_fifo_room
   * - cro_parse_build_chk
     - a_result_room
   * - cro_parse_slots_chk
     - a_pipe_queue_room, a_frag_queue_room, a_pipe_out_room, a_frag_out_room,
       a_pipe_direct_alone, a_frag_direct_alone, a_one_read, a_read_needed
   * - cro_parse_readout_chk
     - a_bypass_room, a_ctx_room, a_beat_room, a_one_pick, a_pt_push_room, a_cut_push_room,
       a_store_push_room, a_frag_push_room, a_pop_pushes_pt, a_flush_single, a_flush_first
   * - cro_tcpst_chk
     - a_valid_in_reset, a_latency, a_request_passes, a_write_back_packet,
       a_unchanged_without_write_back, a_no_write_back_without_record, a_recreate_deletes,
       a_wscale_dir0, a_wscale_dir1, a_cut_advance, a_cut_from_next_seq, a_next_seq_held,
       a_peer_next_seq_held, a_ctl_keeps_directions, a_cut_no_seg_op, a_store_seg_data,
       a_kept_bytes, a_nothing_kept, a_rejected_not_kept, a_end_of_stream_cut,
       a_payload_binds_lane, a_lane_kept, a_action_has_lane, a_lane_less_fin,
       a_abort_on_valid_rst
   * - cro_age_sweep_chk
     - a_rd_valid_in_reset, a_rd_stable, a_rd_whole_bucket, a_rd_in_table, a_rd_tag_free,
       a_rsp_in_flight, a_probe_valid_in_reset, a_probe_stable, a_probe_source, a_credit_range
   * - cro_age_track_chk
     - a_flush_valid_in_reset, a_flush_stable, a_flush_source, a_select_under_pressure,
       a_selected_leaves, a_replace_keyed, a_select_spaced, a_blocks_held, a_unique
   * - cro_flow_chk
     - a_desc_reset, a_desc_before_sweep, a_quiet_after_reset, a_verdict_stable,
       a_seg_op_stable
   * - cro_flow_hazard_chk
     - a_key_once, a_release_found, a_owner_found, a_park_once, a_park_free_range,
       a_out_stable, a_out_reset
   * - cro_flow_table_chk
     - a_claim_released, a_lock_after_claim, a_fill_quiet_reset
   * - cro_fcache_chk
     - a_lookup_ready_reset, a_tcpst_quiet_reset, a_replay_stable, a_miss_stable,
       a_stash_wb_stable, a_line_once, a_replay_hits, a_write_back_order, a_pinned_kept,
       a_busy_kept
   * - cro_mem_chk (cro_mem, cro_mem_wr_engine)
     - a_quiet_in_reset, a_ar_stable, a_aw_stable, a_w_stable, a_ar_burst, a_aw_burst,
       a_ar_id_range, a_aw_id_range, a_ar_id_free, a_reads_limit, a_r_id_known,
       a_r_not_interleaved, a_w_after_aw, a_wlast, a_b_id_known, a_aw_whole_burst,
       a_ready_in_reset, a_rsp_in_reset, a_rsp_issued, a_rsp_beats_owed, a_rsp_contiguous,
       a_rsp_burst_length, a_ack_issued, a_no_overflow
   * - cro_emit_chk (cro_emit_lane)
     - a_cut_idle_in_reset, a_cut_ready_in_reset, a_ctx_ready_in_reset, a_scan_valid_in_reset,
       a_scan_stable, m_ctx_stable, a_fifo_bound, a_outstanding_bound, a_notice_no_overflow,
       a_notice_before_payload, a_outstanding_no_overflow, a_keep_contiguous, a_header_first,
       a_header_not_last, a_context_full, a_end_is_last, a_return_has_burst,
       m_return_expected, a_direction_order
   * - cro_emit_cache_chk
     - a_fill_expected, a_update_pinned, a_claims_in_banks, a_updates_in_banks,
       a_fill_not_delayed, a_no_read_without_use, a_read_room, a_write_room, a_held_kept
   * - cro_emit_drain_chk (cro_emit_drain)
     - a_pop_ready_in_reset, a_done_idle_in_reset, a_read_idle_in_reset, a_free_idle_in_reset,
       m_pop_stable, a_done_stable, a_free_stable, a_read_stable, a_read_in_block, a_done_source,
       a_free_kind, a_extend_one, a_finish_one, m_finish_after_done,
       m_one_drain_per_direction, a_pending_bound, a_pop_has_beat
   * - cro_emit_ring_chk (cro_emit_ring)
     - a_ring_no_overwrite, a_ring_in_range, a_piece_no_overflow, a_piece_bound, a_out_bound,
       a_out_room
   * - cro_buf_chk
     - a_init_once, a_blocks_balance, a_nodes_balance, a_arrays_balance, a_stack_rd_stable,
       a_stack_wr_stable
   * - cro_buf_reserve_chk
     - m_block_pop_granted, m_node_pop_granted, m_array_pop_granted, m_reserve_stable,
       m_reserve_size, a_ready_closed, a_grant_answer, a_decide_held, a_quota_first,
       a_one_decision, a_blocks_bound, a_nodes_bound, a_arrays_bound, a_pressure_rise,
       a_pressure_fall, a_block_pressure_low, a_node_pressure_low, a_node_pressure_high,
       a_node_pressure_hold, a_array_pressure_low, a_array_pressure_high, a_array_pressure_hold,
       a_pressure_any, a_marks, a_event_refusal, a_stat_refusal
   * - cro_buf_stage_chk
     - a_pop_staged, a_push_owed, a_push_room, a_held_bound, a_one_push, a_alloc_taken
   * - cro_buf_free_chk
     - a_ready_closed, m_free_stable, m_free_kind, a_block_open, a_node_open, a_array_open
   * - cro_frag_chk
     - a_req_stable, a_req_source, a_reserve_stable, a_reserve_bound, a_free_stable,
       a_wr_stable, a_rd_stable, a_pay_slot, a_no_overlap, a_coverage_monotonic,
       a_coverage_count
   * - cro_frag_tags_chk
     - a_one_command, a_answer_expected, a_fresh_index, a_release_held, a_open_count,
       a_list_bounds
   * - cro_buf_pool_chk (cro_buf)
     - a_answer, a_decide_held, a_stacks_on_chip (only where a spill cannot happen),
       a_answer_wait
   * - cro_buf_own_chk (in cro_buf_pool_chk, once per kind)
     - a_pop_unheld, a_stage_reserved, a_granted_reserved, a_free_once, a_balance,
       a_take_exact
   * - cro_csr_chk
     - a_quiet_in_reset, a_b_stable, a_r_stable, a_aw_stable, a_w_stable, a_ar_stable,
       a_aw_one, a_w_one, a_ar_one, a_b_after_aw_w, a_r_after_ar, a_resp_known,
       a_event_count_range, a_event_no_overfill, a_event_pop_nonempty, a_event_count_step,
       a_event_lost_when_full, a_event_level, a_irq_follows, a_irq_reset

Verilator does not check the sequence operators ``or``, ``within`` and ``[->N]``, so no property
uses them. No checker contains cover properties yet, and there is no checker for the ports of
``cro_tre`` itself.

Murphi models
-------------

The flow-record protocol, the lookup pipeline, the segment and drain protocol and the plan order of
the store engines are model-checked with rumur. ``make model`` runs ``dv/murphi/run.sh``, which
translates each model with ``rumur --threads 2`` (one thread for the variants of ``seg_msg`` and
``seg_plan``), compiles it with ``cc -O2 -mcx16`` and runs it under a 300-second limit. Besides the
fixed models, it runs variants with one fix switched off (``FIX_CLAIM``, ``FIX_REHOME``,
``FIX_WINDOW`` and those of ``seg_msg`` and ``seg_plan``), and each variant must fail with the
property named in the script, so the run also shows that the property can fail. The
models, their sizes, their results and what they leave out are described in :doc:`model`. Each
counterexample is kept in ``dv/tests/cases/murphi`` and mapped to a simulation test in the test
plan. The models are not part of CI and need the rumur package.

Formal proofs
-------------

``make formal`` runs ``dv/formal/run.sh``, which runs the tasks of ``dv/formal/cro_buf.sby`` and
``dv/formal/cro_seg.sby`` ``JOBS`` at a time, the longest first, each under a time limit of 600
seconds (``FORMAL_LIMIT``). It prints one line per task with its status and seconds and a last line
with the total, and fails unless every task ends in PASS. A timeout, an undecided induction and a
missing status file all fail. Logs are placed under ``$CRO_BUILD/formal``. The target is part of
``make ci``, after ``make elab``.

cro_buf
~~~~~~~

cro_buf is checked with SymbiYosys on ``tb_cro_buf`` in the configuration of ``test_buf_small``:
4-bit numbers (16 blocks, 16 index nodes and 16 segment arrays), caches of 64 entries with marks
16 and 48, and staging queues of 8, 4 and 2 entries.

The harness ``cro_buf_proof`` (``dv/formal``) is bound into cro_buf. It reads the unit's ports,
the decision of ``cro_buf_reserve``, the staging queues, the free skid buffers and the ports of the
three free stacks. For each kind it keeps one flag per number for the numbers a client holds
(popped and not yet freed) and one for the numbers between a free port and their stack, and it
counts the numbers reserved at each decision and granted at each answer. The environment is
constrained as follows:

* reset is asserted in the first cycle only,
* the sizes are constant and at most 16 per kind, while the quota, the watermarks and the stack
  bases are free,
* a request is held stable until ``reserve_ready`` and asks for no more than its staging queues
  hold,
* a client pops only numbers of a grant it has received,
* a free names a number that a client holds and that no other port presents in the same cycle,
* the DRAM returns one beat for each accepted read and sends no write responses.

The properties are checked on two models. The full model contains the three ``cro_free_stack``
instances. In the cut model their outputs are replaced by Yosys ``cutpoint``, so each stack can
offer any number in any cycle. A result on the cut model therefore holds for every stack.

.. list-table::
   :header-rows: 1
   :widths: 20 46 18 16

   * - Property
     - Checks
     - Task, engine
     - Result
   * - a_answer
     - Each ``grant_valid`` answers the oldest decided request of its client, with the outcome of
       that decision
     - ``counts``, cut model, abc pdr
     - proved (PDR)
   * - a_decide_held
     - A decision is taken only for a request that was accepted and not yet answered
     - ``decide``, cut model, smtbmc yices, with the lemma ``a_waiting``
     - proved by 2-induction
   * - a_take_exact
     - A refusal leaves the free count of each kind unchanged apart from frees taken by the
       stack, and a grant subtracts exactly the numbers requested
     - ``counts``
     - proved (PDR)
   * - a_pop_unheld
     - A popped number is below the size, is held by no client, is not on its way back to the
       stack and is not popped by the other client in the same cycle
     - ``stack_blocks``, ``stack_nodes``, ``stack_arrays``, full model, abc bmc3
     - bounded, 13 cycles
   * - a_free_once
     - A stack takes only a number that was freed at a port and not yet taken, so no number is
       freed twice
     - ``stack_*``
     - bounded, 13 cycles
   * - a_balance, a_counts
     - The free count plus the numbers held, on their way back and reserved equals the size
     - ``stack_*``
     - bounded, 13 cycles
   * - a_stack_alloc
     - A stack offers only numbers it holds
     - ``stack_*``
     - bounded, 13 cycles
   * - a_pop_staged, a_stage_reserved, a_granted_reserved
     - A pop always finds its number staged, the staging queue and the numbers owed to it equal
       the numbers reserved, and no client is granted more than was reserved for it
     - ``stack_*``
     - bounded, 13 cycles
   * - a_stacks_on_chip
     - No stack makes a DRAM access
     - ``stack_*``
     - bounded, 13 cycles
   * - a_answer, a_decide_held, a_take_exact
     - As above, on the full model
     - ``stack_*``
     - bounded, 13 cycles

The results and run times of every task are listed in `Formal results`_.

Each ``stack_*`` task uses one kind, with requests and frees of the other two kinds held at zero,
so requests that mix kinds are covered only by the ``counts`` task. The bounded tasks start from
reset and the pool opens in the third cycle. The cover task ``reach_blocks``, which ``make formal``
does not run, reaches an exhausted pool of 16 blocks (``c_empty``) in cycle 6, but it found no
trace up to cycle 14 in which a freed block is handed out again (``c_reuse``) before it was
stopped after 7 minutes. A fault planted in ``a_pop_unheld`` that rejects number 0 fails
``stack_arrays`` in cycle 8, at the first pop. The bound of 13 cycles therefore covers grants,
pops, frees and exhaustion, and not the reuse of a freed number.

The following is not proved:

* Block ownership by induction. The ``ownership_*`` tasks of ``cro_buf.sby`` state the ownership
  properties on the cut model for 2-induction. They assume the stack contract, the staging
  properties and ``a_take_exact``, and add lemmas that place every number in exactly one of the
  stack, a staging queue, a client and a free skid buffer, and that tie the running counts to the
  flags. The induction step was not decided by yices or bitwuzla within 10 minutes, and without
  the counting lemmas it fails on unreachable states, so ``make formal`` does not run these
  tasks.
* Spills and refills. A spill needs three cache rows of 16 entries and a full parked row, each
  entry holding at least one number, so with marks of 16 and 48 a spill needs 65 distinct
  numbers. No configuration with 16 numbers can reach the DRAM side of a stack, which
  ``a_stacks_on_chip`` checks within the bound. A configuration that spills needs 7-bit numbers
  and over a hundred cycles before its first spill, which is beyond these tasks. The DRAM
  model therefore counts reads and holds no data, and spills and refills are covered only by the
  unit tests.
* Progress. No bound on the answer latency is proved. ``a_answer_wait`` in ``cro_buf_pool_chk``
  checks in simulation that a waiting request is answered within 2 x ``STAGE_BLOCKS`` + 8 cycles
  while both clients pop their granted numbers at once and no stack has DRAM traffic.
* Illegal frees. cro_buf has no check for a free of a number that is not held, so the harness
  allows only legal frees and nothing is proved about the others.

Every property above except ``a_stack_alloc`` and ``a_counts`` is also written as concurrent SVA
in ``cro_buf_pool_chk``, ``cro_buf_own_chk`` and (``a_pop_staged``) ``cro_buf_stage_chk``, which
are bound in every simulation of cro_buf. These two and the induction lemmas are in the harness
only, because they would scan a flag per number in every cycle of the full-size simulation.

cro_seg
~~~~~~~

cro_seg is checked in its proof configuration, four segments (``SEGMENTS``) and 8-bit sequence
numbers (``SEQ_BITS``), in which the case decision compares the low eight bits of every sequence
number relative to the in-order point. The segments of an array change in two places. The plan
builder (``cro_seg_back``) computes the segments of a store from the array that was handed over
with the operation, and stage 3 of the array pipe (``cro_seg_apply`` and ``cro_seg_settle``)
computes every line that it writes, taking the builder's segments with the commit and
dropping the head segment when its drain finishes. Each has its own harness in ``dv/formal``.
The invariant functions are in ``cro_seg_order_pkg`` (``dv/chk``), which the harnesses and the
checker share.

An array is ordered when its segments, at most ``SEGMENTS`` + 1 of them, each hold at least one
byte, each start after the stop of the one before, with at least one byte between them, and the
last stop lies less than 2^(``SEQ_BITS`` - 1) after the first start. The last condition makes the
serial compare of any two of its sequence numbers agree with their order. An array is owned once
when no root, leaf or tail block is named by two of its segments and no root is also a leaf of
its own segment.

``cro_seg_build_proof`` holds ``cro_seg_back`` and ``cro_seg_decide``. The outputs of
``cro_seg_reserve`` (the operation at the head of its queue, its presence and its outcome) are
replaced by Yosys ``cutpoint``, so the queue is removed and the operation and its reservation
outcome are free. The environment is constrained as follows:

* reset is asserted in the first cycle, and the builder takes one operation in the cycle after.
  The builder sets every register it reads when it takes an operation, and the proof starts the
  others at any value, so this build stands for every later one,
* the plan ring, the root-free queue and the commit are always ready, because a stall holds the
  builder's state,
* the outcome is any of done, refused and flushed, and a merged root that would list too many
  leaves is never done.

The two tasks constrain the operation differently:

* ``build_order`` takes an ordered array of at most one segment (``HELD``) with its decision
  from ``cro_seg_decide``, neither a ninth hole nor too long. The packet starts at or after the in-order point, and every start and
  stop of the array and the packet lies within 64 bytes of it, so the result fits in 128. The
  in-order point is placed in 256 to 511, which loses nothing, because the builder handles
  sequence numbers only by differences.
* ``build_owned`` and ``build_owned_two`` take an array of at most one and two segments that is
  owned once, and any decision that names a run of present segments (two neighbours for a
  packed merge) or a free place for a new segment, with fewer than 128 new bytes in each run. Pointers are only copied and compared, so the array's pointers are
  taken below 32 and the pool hands out rising pointers from 32 up, which makes every popped
  pointer new.

``cro_seg_update_proof`` holds ``cro_seg_apply`` and ``cro_seg_settle``, wired as in
``cro_seg_front``, with every input free. It assumes that the line read is ordered, owned once
and drains only with a head segment, and that a commit carries what ``build_order`` and
``build_owned`` check. The harness has no state, so the one step of ``update_order`` checks every
input. A line filled from DRAM is one that the pipe wrote before, so these two cuts cover every
line write.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Property
     - Checks
     - Task
   * - a_commit_ordered
     - A commit of a done store leaves an ordered array
     - ``build_order``
   * - a_commit_owned
     - A commit of a done store leaves an array owned once
     - ``build_owned``, ``build_owned_two``
   * - a_commit_freed
     - A root or leaf that a merge returns is not named by the commit
     - ``build_owned_two``
   * - a_commit_head
     - A direction that had segments keeps at least one
     - ``build_order``, ``build_owned``, ``build_owned_two``
   * - a_build_bound
     - The builder is back in its idle state within ``BUILD_CYCLES`` cycles of taking an
       operation (27 on one segment, 48 otherwise)
     - ``build_order``, ``build_owned``, ``build_owned_two``
   * - a_line_ordered, a_line_owned
     - Every line that stage 3 writes is ordered and owned once
     - ``update_order``
   * - a_drain_head
     - A written line with a drain has a head segment
     - ``update_order``
   * - a_finish_unnamed
     - The root returned by a finished drain is not named by the written line
     - ``update_order``

Every property except ``a_build_bound`` is also written as concurrent SVA in
``cro_seg_order_chk``, which is bound to ``cro_seg_ctrl`` from ``dv/chk/seg_chk.f`` and so runs in
the unit simulations of cro_seg and in every top-level simulation, at the full configuration
there. Builds at full size take longer, so ``a_build_bound`` stays in the harness.

A bounded task of cro_seg takes its one operation in step 1, and a commit is checked in the step
after it is offered. ``build_order`` and ``build_owned`` also check ``a_build_bound`` with 27
cycles, so within their 30 steps every build on an array of one segment ends and is checked
whole: a new segment before or after it, appends, prepends and packets that overlap it.
``build_owned_two`` stops at 20 steps, which reaches new segments, appends, prepends and merges of
two segments, but not every build. The cover task ``build_reach``, which ``make formal`` does not
run, reaches a commit in step 3, a merge in step 18 and the merge of all five segments into one
in step 39.

Larger arrays were not decided. With two segments, bitwuzla passed step 12 of the order check and
had not decided step 13 after three minutes. With the full array of five segments, step 11, in
which the first append is checked, was not decided in runs of one to five minutes by yices,
bitwuzla or abc (bmc3 and pdr), for either property, on a machine loaded with other builds. On
larger arrays the builder's result is therefore checked in simulation only, by
``cro_seg_order_chk`` and by ``a_array_ordered`` of ``cro_seg_front_chk``. cro_seg never returns
a payload block (drain slots return them after reading), so the nodes that a merge or a finished
drain returns are the only pointers whose release ``a_commit_freed`` and ``a_finish_unnamed``
have to check.

Formal results
~~~~~~~~~~~~~~

The times were measured by one ``make formal`` run with ``JOBS=2`` (276 s in all) and one with
``JOBS=4`` (251 s in all), on the shared 8-core machine while other simulations and a
synthesis ran, at a load of 15 to 20. They are therefore upper figures. An earlier run with
``JOBS=4`` at a load of about 20 took 390 s, its longest task (``stack_blocks``) 332 s, within the
limit of 600 s.

.. list-table::
   :header-rows: 1
   :widths: 16 28 14 14 12 8 8

   * - Task
     - Properties
     - Engine
     - Result
     - Depth
     - ``JOBS=2``
     - ``JOBS=4``
   * - ``counts`` (cro_buf)
     - a_answer, a_take_exact
     - abc pdr, cut model
     - PASS, proved
     - unbounded
     - 23 s
     - 32 s
   * - ``decide`` (cro_buf)
     - a_decide_held, lemma a_waiting
     - smtbmc yices, cut model
     - PASS, proved by 2-induction
     - unbounded
     - 4 s
     - 7 s
   * - ``stack_blocks`` (cro_buf)
     - the properties of the cro_buf table on the full model, blocks only
     - abc bmc3
     - PASS, bounded
     - 13 cycles
     - 84 s
     - 206 s
   * - ``stack_nodes`` (cro_buf)
     - as ``stack_blocks``, nodes only
     - abc bmc3
     - PASS, bounded
     - 13 cycles
     - 71 s
     - 166 s
   * - ``stack_arrays`` (cro_buf)
     - as ``stack_blocks``, arrays only
     - abc bmc3
     - PASS, bounded
     - 13 cycles
     - 55 s
     - 94 s
   * - ``build_order`` (cro_seg)
     - a_commit_ordered, a_commit_head, a_build_bound
     - smtbmc bitwuzla
     - PASS, bounded
     - 30 steps, every build on one segment
     - 50 s
     - 64 s
   * - ``build_owned`` (cro_seg)
     - a_commit_owned, a_commit_head, a_build_bound
     - smtbmc yices
     - PASS, bounded
     - 30 steps, every build on one segment
     - 128 s
     - 122 s
   * - ``build_owned_two`` (cro_seg)
     - a_commit_owned, a_commit_freed, a_commit_head, a_build_bound
     - smtbmc yices
     - PASS, bounded
     - 20 steps, up to two segments
     - 75 s
     - 129 s
   * - ``update_order`` (cro_seg)
     - a_line_ordered, a_line_owned, a_drain_head, a_finish_unnamed
     - smtbmc bitwuzla
     - PASS, proved (no state)
     - one step, every input
     - 60 s
     - 73 s

The following is not proved for cro_seg:

* The plan builder's result on arrays of more than one segment, apart from the ownership of
  builds of up to 19 cycles on two segments (see above). ``update_order`` assumes the builder's
  properties for every commit, so the line proof holds only as far as the builder tasks reach.
* Any result by induction on the builder. A build sets its state afresh, so one complete build
  from reset stands for every build, but on the full array that needs about 50 steps.
* The window. The tasks assume that every segment and the packet lie within 64 bytes of the
  in-order point, the 8-bit image of the TCP window that cro_tcpst enforces. Refused in-order
  bytes that move the in-order point past segments are outside it.

Mutants
-------

Mutation testing checks that the tests notice one-line faults. ``dv/mutants/mutants.tsv`` holds one
row per mutant (location, old and new text, operator, class, the pytest node that must kill it, the
``ci`` flag and a waiver). ``make mutants`` copies the tree for each row with ``ci`` set to yes
under ``build/mutants/<id>``, applies the change to the copy, and runs the row's test with
``pytest -x`` under a wall-clock limit (``MUTANT_TIMEOUT``, 900 s). The run ends as soon as the
simulation log of the copy reports a failed cocotb case, which counts as a kill, because a bench
module otherwise runs its remaining cases first. A run that reaches the wall-clock limit could not
run and fails the target, so the limit is set well above the longest passing run. The proofs start
first, then the tests of proved and waived rows, which must pass whole (m016 and m015 run the
lookup bench, about 250 s each in a whole ``make mutants`` run on 8 cores). ``make mutants-draw UNIT=<unit> COUNT=<n> [SEED=<n>]
[TEST=<node>]`` adds rows for a unit. The operators, the line selection with
``shuf`` and the table format are specified in ``dv/mutants/operators.md``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Operator
     - Change
   * - cond-invert
     - An ``if`` condition is negated
   * - eq-ne
     - ``==`` and ``!=`` are swapped
   * - relational
     - ``<`` and ``<=`` are swapped, likewise ``>`` and ``>=``
   * - add-sub
     - Binary ``+`` and ``-`` are swapped
   * - and-or
     - ``&&`` and ``||``, or ``&`` and ``|``, are swapped
   * - const-flip
     - A one-bit constant or fill literal is inverted
   * - term-drop
     - One operand of a top-level ``&&``, ``||``, ``&`` or ``|`` chain is removed
   * - reset-stuck
     - A register update is replaced by the register's reset value
   * - off-by-one
     - A numeric literal is incremented or decremented

Half of each draw comes from control lines (inside ``always_ff`` and ``always_comb``) and half from
data lines. A row counts as passed when its test fails (killed), when it is proved equivalent, or
when it carries a waiver. A survivor, a proof that does not pass again, a build error, a timeout, a
line or file that no longer matches and a test that cannot be found fail the run. The last line of
``make mutants`` counts every row of the table and each result (``dv/mutants/operators.md``,
Results).

A row whose waiver column begins with ``equivalent by eqy: make mutants-prove`` holds the command
of its equivalence proof and does not count as a waiver. ``make mutants`` runs that proof again
from the waiver, with two eqy jobs under the same time limit, and also runs the row's whole test,
which must pass. Five rows are proved this way and none is waived on an argument. The figures
below are from runs of ``make mutants-prove`` with two eqy jobs on a machine shared with other
jobs.

.. list-table::
   :header-rows: 1
   :widths: 8 22 12 58

   * - Row
     - Location
     - Proof
     - Why the mutant is equivalent
   * - m004
     - ``cro_parse_hdr.sv``
     - 300 partitions, 2 min
     - ``<`` becomes ``<=`` in a select whose two arms are equal when the operands are equal. The
       bits of each wide buffer are merged into one partition (``MERGE``), which only makes
       partitions larger.
   * - m006
     - ``cro_tcpst.sv``
     - 459 partitions, 4 min
     - ``&&`` becomes ``||`` in the condition that writes the two directions back into the new
       record. ``no_record`` is set only for packets, so the mutant also writes them back for
       control requests and for packets without a record, and in both cases every flag that
       changes a direction is clear, so each direction is stored back as it was. The stage-3
       nets and ``s4_next`` are left unmatched, so that the stage-3 flags are computed inside the
       proof from ``s2`` instead of being free inputs at a cut, and the bits of each stage
       register are merged into one partition.
   * - m008
     - ``cro_csr_regs.sv``
     - 140 partitions, 4 min
     - An inverted constant in the ``default`` arm of the access-type case. With ``write_word``
       unmatched, the partition of ``write_allowed`` holds the address decode, every path of
       which assigns one of the six access codes. The configuration registers and the policy
       prefixes are merged into one partition each.
   * - m015
     - ``cro_flow_arb.sv``
     - 3,693 partitions, 3 min
     - Control requests of the lookup arbiter carry an all-ones slot. The harness
       ``dv/mutants/harness/cro_flow_arb_used.sv`` compares the handshakes, the source, the port
       and the slot, and clears the slot of a request that is neither a port packet nor a
       reassembled datagram. That rule stands for the readers of the slot, which were read, not
       proved: the record cache, ``cro_flow_hazard`` and ``cro_tcpst`` carry it, dispatch puts it
       in the verdict of a port packet only and in the segment operation, which ``cro_seg`` never
       reads, ``cro_flow_represent`` re-reads a descriptor only for a port packet and reads a held
       fragment descriptor only for a datagram, and ``cro_flow`` frees a fragment slot only for a
       datagram. The other request fields are left out, because the fault changes only the slot
       argument of ``build_req``. The mutant also passed the 73 top-level tests of
       ``test_top_age.py``, ``test_top_fin.py`` and ``test_top_frag.py``, which send age probes,
       age flushes and segment flushes (70 passed, 1 skipped, 2 expected failures).
   * - m016
     - ``cro_flow_slots.sv``
     - 428 partitions, 2 min
     - The read slot index differs only while no read is found. The harness
       ``dv/mutants/harness/cro_flow_slots_used.sv`` takes reads and registers their address and
       tag only while a read is found, as ``cro_flow_table`` does (induction depth 20). The bits of
       each wide net of the slot table are merged into one partition.

The proofs of m006 and m008 are of the mutated module at its own ports. A proof inside a harness
holds for the outputs as the harness uses them, so it is only as good as the harness's account of
the parent. At most two rows may carry a waiver on an argument, and none does. The table has rows
for the units parse, tcpst, csr, mem, emit, flow, fcache, buf, age, frag and seg, and none for the
shared blocks, the packages or the top level (``rtl/common``, ``rtl/pkg`` and ``rtl/top``).

Table history
~~~~~~~~~~~~~

Since each row was drawn, its fault (the ``old`` and ``new`` text) has stayed the same, except
where m013 and m015 came back on rewritten lines. Three draws made on side branches used ids that the
integration branch held for other rows when they were merged, and they were renumbered at the
merge with their faults kept. The other changes are listed below. Line numbers were also updated
in many commits as the code above a row moved, and the revert ff9b3f2 returned m030 and m031 to
their earlier lines.

.. list-table::
   :header-rows: 1
   :widths: 14 38 14 34

   * - Row
     - Change
     - Commit
     - Reason
   * - m004
     - Committed in its draw with a written equivalence argument as its waiver, which was later
       replaced by the proof command
     - 2e394e2, 7c954dc
     - eqy proved the row equivalent
   * - m008
     - Waived
     - 19ed3b8
     - The ``default`` arm cannot be reached
   * - m010
     - Test ``test_mem.py::test_mem`` replaced by ``test_mem_status.py::test_mem_status``
     - 4fd3b52
     - The status outputs, which the row's line drives, got their own test
   * - m006
     - Waived
     - 7c954dc
     - No test shows a difference, and eqy does not prove it
   * - m016
     - ``ci`` set to no
     - d148187
     - It survived the lookup tests
   * - m007
     - Moved from ``cro_tcpst.sv`` to ``cro_tcpst_seq.sv``
     - e640daf
     - The sequence and window stages were moved with the line
   * - m025, m026
     - Drawn for cro_age as m022 and m023
     - fc7fba9, 56457d7
     - The cro_buf rows held m022 to m024 on the integration branch
   * - m016
     - Moved from ``cro_flow_table.sv`` to ``cro_flow_slots.sv``
     - 55d8042
     - The lookup read issue was moved with the line
   * - m027 to m029
     - ``ci`` set to yes
     - 8738af7
     - The cro_frag tests passed in CI
   * - m012
     - Moved from ``cro_emit_lane.sv`` to ``cro_emit_return.sv``
     - 2ffb16e
     - The replay write-back was moved with the line in eda3509
   * - m013
     - Removed
     - 2ffb16e
     - Its line, the default write enable ``ram_we = 1'b0;`` of ``cro_emit_cache.sv``, was gone after eda3509 split the data
       RAM in two banks, each with its own write enable
   * - m030, m031
     - Drawn for cro_emit as m025 and m026
     - 2ffb16e, 6b3afc2
     - The cro_age rows held m025 and m026
   * - m019
     - Removed
     - 6b3afc2
     - Its line ``head <= '0;`` of ``cro_fcache_inflight.sv`` was gone after 2ffb16e, where
       write-backs leave the in-flight list in any order and name their line, so the list has no
       head pointer
   * - m032
     - ``ci`` set to yes
     - cd38fef
     - It had survived ``test_seg_store``, and the reset assertion of the store checker then
       killed it
   * - m037, m038
     - Drawn for cro_frag as m033 and m034, and ``ci`` set to yes before the merge
     - 5348c3a, b8176d6, 1959b3a
     - The cro_age rows held m033 to m036
   * - m030
     - Test ``test_emit`` replaced by ``test_emit_modes``
     - 7f70ea4
     - A short run of the mode cases kills it within the mutant time limit
   * - m027, m037
     - Moved from ``cro_frag.sv`` to ``cro_frag_requests.sv``
     - 7db5654
     - The request decode was moved with the lines
   * - m016
     - Proved equivalent by eqy in a harness, ``ci`` set to yes
     - 4c41705
     - The proof finished
   * - m015
     - Removed
     - 2717d14
     - Its line was rewritten after m015 survived, so that every slot request passes the fragment
       slot. The line still built the control requests, so the row had to stay
   * - m015
     - Returned with its first fault (control requests carry an all-ones slot) on line 109 of
       ``cro_flow_arb.sv``
     - 9fd0ff1
     - Line 109 now builds every slot request
   * - m013
     - Returned with its first fault (the data RAM is written in every cycle) on line 449 of
       ``cro_emit_cache.sv``, ``ram_we[b] = 1'b1;``
     - 6801297
     - Line 449 sets the default write enable of each bank. ``test_emit`` kills it
   * - m008
     - Argued waiver replaced by an eqy proof
     - 2da1c2f
     - eqy proved the row equivalent once ``write_word`` was left unmatched
   * - m015
     - Proved equivalent by eqy in a harness
     - 8147f9d
     - It survived ``test_lookup``, and no reader of a control request's slot was found
   * - m004
     - Proof command given ``MERGE`` nets
     - b07b7ec
     - The proof runs in CI, and 7,125 bit partitions took 12 minutes
   * - m006
     - Simulation waiver replaced by an eqy proof
     - e75a113
     - eqy proved the row equivalent with the stage-3 nets left unmatched
   * - m006
     - Proof command given ``MERGE`` nets
     - 61f14fb
     - 3,661 partitions took 8 minutes, 459 take 4
   * - m016
     - Proof command given ``MERGE`` nets
     - 616e523
     - 4,979 partitions took 6 to 9 minutes in ``make mutants``, 428 take 2

Gate-level checks
-----------------

``dv/gls/run.sh`` simulates a netlist of ``make synth`` or ``make pnr`` with the ASAP7 RVT cell
models and ``empty.v`` of ``$FLOW_HOME/platforms/asap7/verilog/stdcell`` and the macro models of
``dv/tb/macros``. Icarus compiles it with ``-g2012 -gno-specify``, so the cells have zero delay
and their timing checks are left out. The netlist's top is ``cro_tre`` unless ``--top`` names a
unit, whose interface ports Yosys has flattened into ports such as ``rd.req_valid``.

.. code-block:: console

   bash dv/gls/run.sh <netlist.v> --check x|test|all [--top <module>]

``make pnr`` runs both checks on the routed netlist of every unit it lays out, and on the
netlist of ``make synth``. The work files go to ``$CRO_BUILD/gls/<top>`` (``build/gls`` by
default), and the log of a run to ``<check>.log`` there. The last line of the output is the
summary, ``gls: <check> PASS|FAIL <reason>``. The exit status is 0 only if every requested check
ran and passed. A check that cannot run, because a tool, file or model is missing, the memory
estimate is too high or the time limit is reached, fails.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Check
     - What it does
   * - ``x``
     - Starts the netlist from X, holds reset and then checks that the control outputs are known
       (see below)
   * - ``test``
     - Runs ``one_connection`` of ``dv/gls/gls_tb.py`` on the netlist
   * - ``all``
     - Both, in that order

X check
~~~~~~~

A testbench generated for the netlist's ports (``x/gls_x.sv``) runs the clock at 2,604 ps from
time 0. Every input, reset included, is X for the first two cycles, and every flop starts at X,
because the flops of the cell library are UDPs without an initial value. Reset is then asserted for
16 cycles with every other input at 0 and released on a falling edge. The reset input is the
one-bit input named ``rst_n``, ``rst`` or ``reset`` (or ending in one of them after a ``.`` or
``_``), active low when its name ends in ``n``. A top with no such input, or with more than one,
fails. For the 100 cycles after the release the inputs stay at 0 and the signals below are
sampled in the middle of the high and of the low half of every cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Signal
     - Must be known
   * - One-bit output
     - In every sample
   * - Multi-bit output with a valid
     - In every sample in which its valid is 1
   * - Multi-bit output without a valid
     - In every sample
   * - ``ce_in`` and ``we_in`` of a ``fakeram`` macro, ``ren_in`` and ``wen_in`` of a
       ``fakeregfile`` macro
     - In every sample

The valid of a multi-bit output is the one-bit output whose name ends in ``valid`` and whose name
without ``valid`` is the longest non-empty prefix of the output's name, or is the output's name
followed by ``_`` or ``.``. For example, ``m0_axi_awaddr`` goes with ``m0_axi_awvalid``,
``rd.req_addr`` with ``rd.req_valid``, ``probe.req`` with ``probe.valid`` and ``seg.res`` with
``seg.res_valid``. Three outputs are read under a signal of another name, listed in
``OTHER_VALIDS`` of ``dv/gls/gls.py``.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Output
     - Valid
     - Unit
   * - ``req_desc``
     - ``req.valid``
     - cro_frag
   * - ``seg.key_tag``
     - ``track.keyed``
     - cro_seg
   * - ``stat.amount``
     - ``stat.inc``
     - Every unit with a ``cro_stat_if`` port, each 16-bit amount under its own bit of ``inc``

A multi-bit output without a valid is read by its receiver in every cycle (``now``, ``cfg.cfg``,
the statistics outputs of cro_mem). The macro enables are checked because the macro models treat an
X enable as low, so they would neither write nor read where the silicon can do either.

Any sample that holds an X or Z bit fails the check, and the log lists the first sample of each
signal. With the reset term of the D input of ``now[0]`` tied away in a copy of the ``cro_age``
netlist, the check fails on ``now`` in every sample, and with the reset term of one probe-buffer
counter flop removed in a copy of the ``cro_age_sweep`` netlist, it fails on ``probe.valid``.

Test check
~~~~~~~~~~

``one_connection`` uses the top-level bench (``top_bench.py``). After bring-up it sends one TCP
connection whose client and server are both on port 0: the handshake, client segments of 300,
1,400, 64 and 900 bytes, an ACK, and a FIN each way. It passes when ``Bench.finish`` finds no
error and the scanner lane has received the client's 2,664 bytes in order. A watchdog fails the
test after ``GLS_CYCLES`` cycles (60,000 unless set). On the RTL under Verilator
(``python -m pytest dv/gls/test_gls.py``) it takes 6,003 cycles, and ``STATUS.READY`` is set 4,104
cycles after enable.

With ``--top cro_tre`` the test runs on the netlist in Icarus through cocotb. With a unit as top,
the RTL of ``cro_tre`` is built with that unit's module replaced by a wrapper, generated under the
work folder, that has the unit's RTL header and connects each netlist port to the interface member
of the same name. Because Icarus cannot read the RTL, this build runs under Verilator, which
evaluates the cells' UDP tables in two states. It therefore checks the function of the netlist but
not the propagation of X. The bound checkers of ``dv/tests/top/tb.f`` are left out, because they
refer to signals inside the replaced unit. ``cro_parse`` is instantiated once per port with
different parameters, so the unit test is not implemented for it and fails. With ``now[20]`` driven
by a counter modulo three in a copy of the ``cro_age`` netlist, the unit test fails, because the
connection's packets find their flow expired and leave on pass-through with ``REASON_NO_FLOW``.

Memory and time
~~~~~~~~~~~~~~~

Before Icarus starts, its peak memory is estimated as 64 MB plus 12 KB per cell of the flattened
netlist, macros and physical-only cells included. A netlist whose estimate exceeds ``MemTotal`` in
``/proc/meminfo`` is refused, and the check fails. The figure covers the compile, which always
needed more memory than the run. The guard also applies to the unit test, whose Verilator build
peaked at 2.0 GB with the cro_age_track netlist.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Netlist
     - Cells
     - Compile
     - Run, X check
     - KB per cell
   * - cro_age, synthesized
     - 874
     - 30 MB
     - 12 MB
     - 35
   * - cro_age_sweep, synthesized
     - 4,762
     - 70 MB
     - 24 MB
     - 15
   * - cro_tcpst, synthesized
     - 16,993
     - 221 MB
     - 77 MB
     - 13.3
   * - cro_age_track, synthesized
     - 26,852
     - 298 MB
     - 108 MB
     - 11.4
   * - 20 copies of cro_age_sweep
     - 95,240
     - 866 MB
     - 351 MB
     - 9.3
   * - 80 copies of cro_age_sweep
     - 380,960
     - 3,382 MB
     - 1,381 MB
     - 9.1

The whole design has about 3.7 million cells, an estimate of about 43 GB, so on a machine of
24 GB the netlist of ``cro_tre`` is refused for both checks, and the top-level test has not been
run on a netlist.

``GLS_TIMEOUT`` (14,400 s unless set) limits the wall-clock time of the whole run. A tool still
running at the limit is stopped, and its check fails.

Results
~~~~~~~

The table gives the runs of both checks so far, on the netlists of the first layouts. The X check
took under 10 s on each of them. The unit test times were taken while layout runs loaded the
machine, and nearly all of each is the Verilator build.

.. list-table::
   :header-rows: 1
   :widths: 30 12 18 40

   * - Netlist
     - Cells
     - X check
     - Test check
   * - cro_age, synthesized
     - 874
     - PASS
     - PASS, 6,003 cycles, 154 s
   * - cro_age, routed
     - 915
     - PASS
     - Not run
   * - cro_age_sweep, synthesized
     - 4,762
     - PASS
     - PASS, 6,003 cycles, 331 s
   * - cro_tcpst, synthesized
     - 16,993
     - PASS
     - PASS, 6,003 cycles, 1,829 s
   * - cro_age_track, synthesized
     - 26,852
     - PASS
     - PASS, 6,003 cycles, 1,979 s

The layouts of cro_age_sweep and cro_tcpst stopped in clock tree synthesis, and the layout of
cro_age_track had not finished, so cro_age is the only routed netlist checked. Neither check has
been run on the other units or on a netlist of ``cro_tre``, none of which was available.

CI targets
----------

``make ci`` runs lint, test, elab, coverage, formal and mutants in that order and stops at the
first failure.
``.ci/run`` installs the Debian packages and a Python environment from ``requirements-dv.txt``
and then calls ``make ci``.

.. list-table::
   :header-rows: 1
   :widths: 14 70 16

   * - Target
     - Check
     - In ``make ci``
   * - lint
     - For each build in ``rtl/builds.txt``, ``verilator --lint-only -Wall`` with
       ``dv/lint/waivers.vlt`` and ``slang -Weverything -Werror``. Each Verilator waiver carries
       its reason in the waiver file. slang waives only unused definitions and unused package
       items, because a build reads whole file lists. Every row of ``dv/mutants/mutants.tsv``
       must still find its original text at its line, and every proof command written in a
       waiver must parse (``run.py --check``).
     - yes
   * - test
     - ``pytest -n $(JOBS)`` over ``dv/tests``, log in ``build/test.log``. It fails when a test
       fails or when none is collected. Every simulation is built for coverage (see `Coverage`_).
       The nodes start longest first, by the seconds each took in the last parallel run of the
       same build folder (``build/durations.json``), and the top-level model is built in the
       background while the first unit benches run.
     - yes
   * - elab
     - For each build, Yosys ``read_slang``, ``hierarchy -check``, ``proc``, no latch cells,
       ``flatten`` and ``check -assert`` (no combinational loop, no undriven or multiply driven
       net). Variables that are never assigned, which ``read_slang`` ties to x through a buffer,
       are searched for in the netlist and fail the build. The builds of
       ``rtl/proof_builds.txt`` are elaborated as well, with the top parameters their lines set
       (``cro_seg`` and ``tb_cro_seg``, which holds ``cro_buf``, with four segments and 8-bit
       sequence numbers).
     - yes
   * - coverage
     - See `Coverage`_
     - yes
   * - mutants
     - See `Mutants`_
     - yes
   * - model
     - See `Murphi models`_
     - no
   * - formal
     - See `Formal proofs`_
     - yes
   * - measure
     - The measured targets at full length, see `Top-level testbench`_
     - no
   * - synth
     - See :doc:`synthesis`
     - no
   * - pnr
     - Lays out every unit and runs the gate-level checks, see :doc:`synthesis`, Layout
     - no

Coverage
~~~~~~~~

``make test`` sets ``CRO_COVERAGE=1``, and ``dv/cro_sim.py`` then builds every simulation, unit
and top level, with Verilator's ``--coverage-line`` and ``--coverage-user``. Line coverage places
a point on each statement block and on each arm of an ``if``, ``case`` or ``?:``, and user
coverage counts every ``cover property`` of the bound checkers. Toggle coverage is not collected, because it
slows the simulations too much. Each simulation writes its own data file,
``build/coverage/<pytest node>__<simulation>.dat``. Before pytest starts, ``make test`` clears
``build/coverage`` and writes ``run.json`` there with a SHA-256 fingerprint of every file under
``rtl/`` and ``dv/`` (``dv/coverage`` and Python caches left out), and it adds pytest's exit status
when pytest ends. The mutant runner removes ``CRO_COVERAGE`` from the environment of its runs, so
mutants are never instrumented.

``make coverage`` (``dv/coverage/report.py``) merges the data with ``verilator_coverage --write``,
converts it with ``verilator_coverage --write-info``, keeps the files under ``rtl/`` with
``lcov --extract`` and drops the exclusions with ``lcov --remove`` (whole files) or
``lcov --omit-lines`` (source lines matching a pattern). ``lcov --summary`` gives the totals, the
same extract per folder of ``rtl/`` gives the per-unit figures, and ``genhtml`` writes annotated
sources to ``build/coverage/report/html``. The testbenches, the checkers and the RAM macro models
in ``dv/`` are never counted. The report, ``build/results/coverage.txt``, holds the totals, the
per-unit table, the exclusions with their reasons, the hit count of every cover property and the
count of every bin of the top-level bench.

The checks of ``make coverage`` are the following:

* At least 90% of the lines and 90% of the branches of the RTL under ``rtl/``, less the
  exclusions.
* Every cover property written in ``dv/chk`` has data and is hit at least once.
* When the top-level bench counts its cover points (``dv/tests/top/top_cover.py``), every
  top-level cocotb test named in the ``results.xml`` of its simulation has written
  ``build/coverage/bench/<test>.json``, and every bin summed over these files is reached. Without
  that module in the tree no bench counts are read, and the report says so.

Verilator's lcov export lists every coverage point of a line that holds more than one as a
branch, and it keeps the points of each module specialization (one parameter set) in each build (a
unit testbench or the top level) apart. A line counts as hit when any simulation reaches it, but a
branch of a module that is compiled into several builds or parameter sets counts once for each, and
each of them must be reached in its own build. A cover property's hit count is the number of
cycles in which it held, summed over its instances and simulations.

A figure that is not met fails unless ``dv/coverage/expected_shortfall.txt`` declares it, one line
per item with the item (``lines``, ``branches``, ``cover <checker>.<label>`` or
``bench <point>: <bin>``), the measured value and the reason, separated by tabs. A declared item is
reported as "not met, known issue" and does not fail. A declared item that is met, or that the
report does not measure, fails, in the manner of a strict expected failure. The 90% targets are
never changed in that file. ``make coverage`` also fails when ``run.json`` is missing, when the
``make test`` that wrote it failed or did not finish, when ``rtl/`` or ``dv/`` changed after it,
when a data file is missing or older than it, when a tool is missing or fails, when a line of the
data, of a table or of an lcov summary cannot be parsed, and when an exclusion has no reason or
names no file.

Each line of ``dv/coverage/exclusions.tsv`` gives the kind (``file`` or ``lines``), the pattern
and the reason, separated by tabs. Every ``.sv`` file under ``rtl/`` must have data or be excluded,
so a module that no simulation builds fails the report rather than dropping out of it. Packages,
interfaces and modules of continuous assignments only carry no coverage point and are excluded for
that reason.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Excluded
     - Reason
   * - ``rtl/common/cro_ram_1rw_macro.sv``, ``rtl/common/cro_ram_1r1w_macro.sv``
     - Built only with ``CRO_RAM_MACROS``, for synthesis and for the wrapper cases of
       ``unit/common``. Every other build keeps its arrays in the flop model of the wrapper, and
       the macro shape is chosen by a constant function that runs at elaboration, not in
       simulation.
   * - ``rtl/pkg/cro_pkg.sv``, ``rtl/pkg/cro_csr_pkg.sv``, ``rtl/buf/cro_buf_pkg.sv``
     - Types, parameters and functions only. Verilator places no coverage point in a package, and
       the functions are counted where they are called.
   * - ``rtl/pkg/cro_if.sv``
     - Interfaces with signals and modports only.
   * - ``rtl/pkg/cro_pkg_check.sv``
     - Elaboration-time width checks, built by ``make lint`` and ``make elab`` and never
       simulated.
   * - ``rtl/top/cro_axi_flat.sv``
     - Continuous assignments between the flat AXI ports and the interfaces only, which line
       coverage does not instrument.

``make coverage`` over the 208 simulations of the ``make test`` that ``.ci/run`` ran on this
release reached 98.5% of the lines (9,300 of 9,446) and 95.3% of the branches (32,242 of
33,846). By unit, lines range from 95.4% (cro_fcache) to 100%, and branches from 93.3% (cro_fcache)
to 100%; the per-unit table is part of the report. 69 of the 72 cover properties were
hit, and every bench bin was reached. The three properties that were not,
``cro_fcache_chk.c_miss_entries_busy``, ``cro_fcache_chk.c_miss_in_write_back`` and
``cro_flow_hazard_chk.c_park_slots_full``, are declared in ``expected_shortfall.txt``, because no
test aims at them. The bench bin of event kind 3 (``EVENT_TABLE_FULL``) is raised by
``top/test_top.py::test_stash_slot_of_deleted_flow``. Building with
coverage did not slow the simulations measurably: ``unit/emit`` and five top-level tests (``-n 2``)
took 544 s without coverage and 525 s with it, both under the same load from other runs on the
machine.

Not yet in place
~~~~~~~~~~~~~~~~

The following parts of the verification flow do not exist yet:

* Part of the functional coverage. The bins marked planned in `Cover points`_ have no cover
  property or bench count, among them overlaps of equal bytes, the two causes of a stale lookup
  told apart and a displacement victim in the write-back buffer. Toggle coverage is not
  collected.
* Complete proofs of cro_seg's plan builder. Its result is checked for every build on an array of
  one segment, and its ownership to 20 steps on two segments. Larger arrays were not decided (see
  `Formal proofs`_). Block ownership in cro_buf is bounded, not proved by induction.
* A top-level test on a netlist of the whole design. Icarus would need about 43 GB for it (see
  `Gate-level checks`_), so it has only been run with one unit at a time in gates.
* Layout of every unit. ``make pnr`` lays out one unit at a time (:doc:`synthesis`, Layout), and
  only the units listed there have been laid out. The other units have been synthesized and timed
  before placement only.
* Linking of reassembled datagrams. cro_seg copies a stored datagram's bytes rather than
  linking its chain (:doc:`seg`, Limitations), so no test checks that a chain's blocks end up in
  a segment.

Test plan
---------

The table maps each item that the requirements and the design review ask to be tested to its
tests. "test" names a test that is in the tree. "planned" describes a test still to be written.
An entry states what the test exercises, not whether it passes. Results are recorded in the
README and its known-issues list. Item IDs are grouped as follows: F features, I invariants, C corner cases,
T targets, R design-review findings, M Murphi counterexamples and X reset requirements.

.. list-table::
   :header-rows: 1
   :widths: 6 30 64

   * - ID
     - Item
     - Tests and status
   * - F1
     - cro_parse: 512-bit ingress with tkeep, one beat per cycle per port
     - test: ``unit/parse/test_parse.py::test_parse`` (line_rate_test, ring_full_test,
       send_fairness_test)
   * - F2
     - cro_parse: Ethernet with up to two VLAN tags, IPv4 with options, IPv6 with hop-by-hop,
       routing, destination and fragment headers
     - test: ``unit/parse/test_parse.py::test_parse`` (header_variants_test, spec_cases_test),
       ``::test_parse_port1``, ``::test_model_spec_cases``;
       ``top/test_top.py::test_bypass_reasons``
   * - F3
     - cro_parse: window-scale and timestamp options
     - test: ``unit/parse/test_parse.py::test_parse`` (header_variants_test);
       ``top/test_top.py::test_flows_context_mode`` (random scale pairs and timestamps)
   * - F4
     - cro_parse: IPv4 header and TCP pseudo-header checksums folded over several stages
     - test: ``unit/parse/test_parse.py::test_parse`` (spec_cases_test, random_readout_test)
   * - F5
     - cro_parse: non-TCP and bad-checksum packets bypass with a reason code
     - test: ``unit/parse/test_parse.py::test_model_bypass_reasons``, ``::test_parse``;
       ``top/test_top.py::test_bypass_reasons``
   * - F6
     - Pass-through: every frame unchanged on its port with flow ID, direction and reason, in the
       specified order
     - test: ``unit/parse/test_parse.py::test_parse`` (order_test); all top-level tests check
       pass-through frame by frame
   * - F7
     - cro_flow: symmetric keyed hash, both directions meet one record, IPv6 digest
     - test: ``model/test_model_toeplitz.py``; ``unit/lookup/test_lookup.py::test_lookup``
       (handshakes_both_ports); ``top/test_top.py::test_flows_context_mode``
   * - F8
     - cro_flow: 4-way cuckoo buckets under two hashes, displacement bounded at eight
     - test: ``unit/lookup/test_lookup.py::test_lookup`` (displacement_chain, one-step chains).
       planned: chains of two to eight steps and an abandoned insertion at the bound
   * - F9
     - cro_flow: 64-entry stash, refusal when full
     - test: ``unit/lookup/test_lookup.py::test_lookup`` (stash_fill_refused),
       ``::test_model_stash_refusal``
   * - F10
     - cro_flow: same-flow hazard table, one flow in order while others pass
     - test: ``unit/lookup/test_lookup.py::test_lookup`` (hit_passes_miss, miss_merging,
       sustained_hits)
   * - F11
     - cro_flow: flow handles with generations, clear sweep at enable
     - test: ``unit/lookup/test_lookup.py::test_lookup`` (bring_up, recreate_after_reset),
       ``::test_model_handles``; ``unit/common/test_common.py::test_free_stack``
       (generation_wraps)
   * - F12
     - cro_fcache: 8K-entry 4-way write-back cache
     - test: ``unit/lookup/test_lookup.py::test_lookup`` (sustained_hits, shared_bucket_syns and
       displacement_chain evict the sets they use and check the DRAM records)
   * - F13
     - cro_fcache: 64 merging miss entries, a miss never stalls hits
     - test: ``unit/lookup/test_lookup.py::test_lookup`` (miss_merging, hit_passes_miss).
       planned: all 64 miss entries busy with hits still served
   * - F14
     - cro_tcpst: handshake, FIN and RST states per direction, ISN and window-scale capture
     - test: ``unit/tcpst/test_tcpst.py::test_tcpst`` (directed_scenarios: handshake_variants,
       fin_handling, rst_handling), ``::test_model_scenario``;
       ``top/test_top.py::test_fin_without_payload``
   * - F15
     - cro_tcpst: 32-bit wrap-around sequence checks against scaled windows up to 1 GB, PAWS
     - test: ``unit/tcpst/test_tcpst.py::test_tcpst`` (directed_scenarios: data_classes,
       wrap_at_scale_14, paws, paws_precedence), ``::test_tcpst_random`` (random_stream,
       the rule-5 datagrams set apart), ``::test_tcpst_random_strict`` (random_stream_strict)
   * - F16
     - cro_tcpst: RST validation
     - test: ``unit/tcpst/test_tcpst.py::test_tcpst`` (directed_scenarios: rst_handling);
       ``top/test_top.py::test_bypass_reasons``, ``::test_registers_and_bring_up``
   * - F17
     - cro_tcpst: optional midstream pickup
     - test: ``unit/tcpst/test_tcpst.py::test_tcpst`` (directed_scenarios: midstream_pickup);
       ``top/test_top.py::test_midstream_pickup``
   * - F18
     - cro_mem: two AXI4 managers, 8-bit IDs, 128 reads in flight per port
     - test: ``unit/mem/test_mem.py::test_mem`` (throughput, priority_order,
       starvation_guard_writes, starvation_guard_reads), ``::test_model_mapping``
   * - F19
     - cro_mem: read-after-write order per block
     - test: ``unit/mem/test_mem.py::test_mem`` (read_after_write), ``::test_mem_random``
       (random_traffic_with_reset), ``::test_mem_stalled_ar`` (granted_read_behind_stalled_ar)
   * - F20
     - cro_mem: coalesced block writes
     - test: ``unit/mem/test_mem.py::test_mem_random`` (random_traffic_with_reset checks the memory
       contents). planned: a directed sequence of partial writes to one block that counts the AW
       bursts issued
   * - F21
     - cro_emit: scanner stream with flow ID, direction, offset and gap in tuser
     - test: ``unit/emit/test_emit.py::test_emit`` (context_mode, replay_mode); all top-level
       tests through the scanner model. planned: gap beats, which need the flush paths
   * - F22
     - cro_emit: context mode with the context saved in DRAM and restored with the next burst
     - test: ``unit/emit/test_emit.py::test_emit`` (context_mode, open_burst_continuation,
       directions_1024); ``top/test_top.py::test_flows_context_mode``
   * - F23
     - cro_emit: replay of the last 1 to 64 bytes, mode selected by a register
     - test: ``unit/emit/test_emit.py::test_emit`` (replay_mode, mode_change);
       ``top/test_top.py::test_replay_mode_and_mode_change``
   * - F24
     - cro_emit: rotation among ready flows (``EMIT_QUANTUM``)
     - test: ``unit/emit/test_emit.py::test_emit`` (drain_rotation: a 1 MiB drain and 16 short
       in-order directions on one lane, no in-order packet waits for the end of the drain, the
       worst latency is logged; the checker asserts the quantum rule on every burst);
       ``top/test_top.py::test_latency_during_drains`` (five drains of 210,100 bytes, about
       1 MiB, on lane 0 and in-order packets of 32 other directions every 120 cycles, the worst
       latency during the drains written to ``latency_during_drains.txt``, reported only)
   * - F25
     - cro_emit: lane binding, payload on the other port
     - test: ``top/test_top.py::test_lanes_and_other_port``, ``::test_other_port_delivery``,
       ``::test_reorder`` (5% of frames on the other port)
   * - F26
     - cro_seg: segment array fetched only for flows with holes, up to eight segments, ninth hole
       refused
     - test: ``top/test_top_model.py::test_ninth_hole_and_rst_flush``,
       ``model/test_model_segments.py`` (model only); ``top/test_top.py::test_out_of_order_delivery``,
       ``::test_reorder``, ``::test_rst_with_eight_segments`` (ninth hole refused);
       ``unit/seg/test_seg.py::test_seg`` (ninth_hole, nine_closed_segments)
   * - F27
     - cro_seg: the five fill cases, including a merge while the head segment drains
     - test: ``top/test_top.py::test_fill_cases`` (each case on its own flow),
       ``::test_reorder`` (5% and 10% late, up to eight holes per flow, overlaps and
       retransmissions); ``top/test_top_mixed.py::test_mixed_plain``, ``::test_mixed_fragments``;
       ``top/test_top_frag.py::test_frag_fills_hole`` (datagrams in each fill case);
       ``model/test_model_segments.py``; ``unit/seg/test_seg.py::test_seg``
       (five_cases, merge_racing_drain, directed, with the store engine replaced by a stand-in
       that reads each plan and reports it); see C2
   * - F28
     - cro_seg: first-wins or last-wins from the 16-entry prefix table, event on differing bytes
     - test: ``top/test_top.py::test_retransmission_differs``;
       ``top/test_top_mixed.py::test_mixed_plain`` (both policies in random traffic); see C3
   * - F29
     - cro_buf: 256-byte blocks, 23-bit pointers, free stack in DRAM, 512-pointer cache with
       hysteresis
     - test: ``unit/common/test_common.py::test_free_stack`` (all cocotb tests, 512-entry cache
       with thresholds 192 and 384); ``top/test_top.py::test_free_gauges``
   * - F30
     - cro_buf: per-flow and global quotas
     - test: ``model/test_model_segments.py`` (test_quota_flush, test_pool_empty_refusal,
       test_seg_arrays_empty, model only); ``top/test_top.py::test_quota_and_pool``;
       ``top/test_top_cover.py::test_root_node_full`` (chunks of 16 blocks one block apart,
       each merged by a one-block filler that keeps the next chunk's leaf from packing, so the
       31st merge needs a 32nd leaf and flushes the direction, holding 542 blocks, with cause 1
       in ``EVENT_QUOTA_FLUSH``); ``model/test_model_segments.py``
       (test_leaves_of_appends_prepends_and_merges, and test_root_full_flushes_with_cause_1,
       where 961 descending one-block packets fill every leaf and the 962nd is flushed with
       cause 1 although it also crosses the quota)
   * - F31
     - cro_frag: IPv4 and IPv6 reassembly of 4,096 datagrams up to 9,216 bytes in the block pool
     - test: ``unit/frag/test_frag.py::test_frag`` (orders_ipv4_ipv6,
       datagram_9216_in_8_byte_fragments, timeout, full_pool, reset_mid_traffic),
       ``::test_frag_open_4096``, reassembled bytes read back through the leaf chain and compared
       with scapy's ``defragment``; ``top/test_top_model.py::test_fragments_in_full_design``
       (model only), ``top/test_top.py::test_fragment_delivery``, ``top/test_top_frag.py``
       (orders, drops, limits, timeout, placement against buffered bytes, recreates, atomic
       IPv6 fragments, checksums from fragment sums),
       ``top/test_top_mixed.py::test_mixed_fragments``
   * - F32
     - cro_frag: overlapping and tiny first fragments dropped with an event
     - test: ``unit/frag/test_frag.py::test_frag`` (drops_and_events: exact duplicate,
       partial overlap, tiny first fragments, oversize datagram, second last fragment and a
       malformed length, each with its event or counter and the rest of the datagram kept);
       ``top/test_top_frag.py::test_frag_drops`` (the same cases and a duplicate last fragment
       at the top level, with the free blocks checked)
   * - F33
     - cro_age: idle, half-open and close timeouts checked on access
     - test: ``unit/tcpst/test_tcpst.py::test_tcpst`` (directed_scenarios: expiry_classes);
       ``unit/lookup/test_lookup.py::test_lookup`` (expiry_and_age_probe);
       ``top/test_top.py::test_lazy_expiry``, ``::test_expiry_aborts_open_streams``
   * - F34
     - cro_age: rate-limited background sweep
     - test: ``unit/age/test_age.py::test_age`` (sweep_rate_and_coverage,
       expiry_classes_across_wrap, probe_backpressure); ``top/test_top.py::test_aging_sweep``
       (expected to fail until the sweep is wired in at the top)
   * - F35
     - cro_age: pressure flush of the largest flows as gap-marked streams
     - test: ``unit/age/test_age.py::test_age`` (tracker_choice, tracker_random);
       ``top/test_top.py::test_pressure_flush`` (expected to fail until the flush is wired in
       and cro_seg exists); ``top/test_top_pool.py`` (``test_pool_race``,
       ``test_pool_arrays``, ``test_pool_nodes``, ``test_pool_stale_key``)
   * - F36
     - cro_csr: AXI4-Lite registers, access types, locking and range checks
     - test: ``unit/csr/test_csr.py::test_csr`` (reset_values_and_access_types,
       field_readback_and_cfg, locking, range_checks_with_strobes,
       reserved_bits_on_ranged_registers, unmapped_addresses, bus_corner_cases,
       random_register_traffic, random_raw_traffic), ``::test_model_registers``;
       ``top/test_top.py::test_registers_and_bring_up``
   * - F37
     - cro_csr: 64-bit statistics counters
     - test: ``unit/csr/test_csr.py::test_csr`` (counters_cross_high_word, gauges_and_status);
       all top-level tests compare the counters with the model
   * - F38
     - cro_csr: event queue with interrupt
     - test: ``unit/csr/test_csr.py::test_csr`` (event_queue, event_threshold_interrupt,
       interrupt_clear_races); ``top/test_top.py::test_registers_and_bring_up``
   * - F39
     - Bring-up and pause: clear sweep, ``CTRL.ENABLE``, lock of the static registers, pause at a
       frame boundary
     - test: ``top/test_top.py::test_registers_and_bring_up``;
       ``unit/parse/test_parse.py::test_parse`` (enable_test). planned: pause and resume of
       ingress in mid-traffic at the top level
   * - I1
     - Every accepted byte is delivered once, in order, or covered by a gap marker
     - test: all top-level tests (``Bench.finish()``), out-of-order traffic in the tests of
       F26 to F28 and C1 to C4, ``top/test_top_mixed.py``;
       ``top/test_top_model.py::test_ninth_hole_and_rst_flush`` (model only). planned: an SVA on
       each lane
   * - I2
     - Every block is free or owned by one segment, never both
     - test: ``unit/common/test_common.py::test_free_stack`` (no number handed out twice, none
       lost); ``cro_buf_own_chk`` in every simulation that contains cro_buf, the top level
       included; every top-level test of the full design (ownership shadow, segment walk of the
       arrays in DRAM at quiescence, free gauges against the model at quiescence). Arrays held
       in the segment-array cache are not walked. ``top/test_top_frag.py`` (lands_late,
       fills_hole, surrounds) fails when the walk reaches no array of its datagram flows.
       ``a_commit_owned``, ``a_line_owned`` and ``a_finish_unnamed`` of ``cro_seg_order_chk`` in
       every simulation that contains cro_seg. formal: ``update_order`` (proved),
       ``build_owned`` (every build on one segment), ``build_owned_two`` (bounded, two
       segments), see `Formal proofs`_
   * - I3
     - Each segment array stays sorted, disjoint and non-adjacent, except that a segment may
       start where a closed one ends when it starts at or before the in-order point
     - test: asserted by the model at every store, checked in every top-level test of the full
       design on each segment array written back and through the delivered streams;
       ``a_array_ordered`` of ``cro_seg_front_chk`` on every segment-array write in the
       cro_seg unit simulations, and ``a_commit_ordered`` and ``a_line_ordered`` of
       ``cro_seg_order_chk`` in every simulation that contains cro_seg.
       ``top/test_top_mixed.py`` fails when no array was written back. formal: ``update_order``
       (proved), ``build_order`` (every build on one segment), see `Formal proofs`_
   * - C1
     - A hole straddling the 2^32 wrap at window scale 14
     - test: ``unit/tcpst/test_tcpst.py::test_tcpst`` (directed_scenarios: wrap_at_scale_14,
       classes and offsets only); ``top/test_top.py::test_wrap_hole_scale_14`` (holes across
       the wrap in both directions, buffered and filled);
       ``top/test_top_mixed.py::test_wrap_edge_scale_14`` (a hole across the wrap, a segment that
       ends exactly at the right edge of the scaled window and one byte beyond it refused, the
       segment flushed by a valid RST behind a gap of about 1 GiB, ``STAT_GAP_BYTES`` read once
       the gap is paid out); ``top/test_top_cover.py::test_wrap_each_scale`` (in-order, stored
       and filling packets across the wrap under scale 0, 1 to 13 and unknown)
   * - C2
     - A merge racing the head segment's drain
     - test: ``top/test_top.py::test_merge_racing_drain`` (a 28,000-byte head segment made
       deliverable, the merge sent 0 to 700 cycles later)
   * - C3
     - A differing retransmission under each overlap policy
     - test: ``top/test_top.py::test_retransmission_differs`` (a /32 last-wins entry and a /8
       first-wins entry, overlaps at the start, middle and end of an 82-block segment, 72 blocks
       deep and past its end, events and delivered bytes checked),
       ``::test_retransmission_differs_deep`` (last-wins, a 900-block segment, overlaps 72
       blocks deep, across leaf boundaries at blocks 93 and 620, in the last leaf, equal at
       block 80 and past the end); ``top/test_top_frag.py::test_frag_surrounds_first_wins``,
       ``::test_frag_surrounds_last_wins`` (reassembled datagrams);
       ``top/test_top_mixed.py::test_mixed_plain``
   * - C4
     - A valid RST with eight segments buffered
     - test: ``top/test_top_model.py::test_ninth_hole_and_rst_flush`` (model only);
       ``unit/tcpst/test_tcpst.py::test_tcpst`` (directed_scenarios: rst_handling, flush
       request); ``top/test_top.py::test_rst_with_eight_segments`` (both directions buffered,
       then a reconnect on the same 5-tuple)
   * - C5
     - Pool exhaustion while an eviction races the flow's own in-order packet
     - test: ``top/test_top_pool.py::test_pool_race`` (both orders, the packet cut through or
       refused, outcome counts logged); ``top/test_top_age.py::test_age_eviction_race``; index
       nodes and segment arrays running out under pressure in ``::test_pool_nodes`` and
       ``::test_pool_arrays``
   * - C6
     - A new flow whose two buckets are full while the displacement engine retries a stash
       record over the same buckets
     - test: ``top/test_top.py::test_new_flow_beside_full_buckets`` (keys solved from the model's
       hash so that every key's two buckets are two of three, twelve flows filling them, SYNs one
       at a time, the 13th and 14th flow created in the stash and ``STAT_STASH_OCCUPANCY`` 2);
       ``unit/lookup/test_lookup.py::test_lookup_full_buckets`` (the same keys from the unit's
       key solver, each verdict within 10,000 cycles, ``stash_used`` against the model);
       ``::test_lookup`` (lookup_beside_stuck_mover: single SYNs beside a stash record that the
       displacement engine retries over their buckets)
   * - C7
     - Ingress held during a pause (``CTRL.ENABLE`` 0) is not counted as backpressure
     - test: ``top/test_top.py::test_backpressure_while_paused`` (a frame held valid at
       ``s0_rx`` for 200 cycles of a pause, ``STAT_BACKPRESSURE0`` and ``1`` against the cycles
       the bench counts while ``STATUS.READY`` is 1)
   * - C8
     - A deleted flow whose home is a stash slot frees the slot
     - test: ``top/test_top.py::test_stash_slot_of_deleted_flow`` (zero hash keys, 72 flows in
       buckets 0 and 1 and the stash, four refused, the last four deleted on access after they
       expired, ``STAT_STASH_OCCUPANCY`` 60, then four new flows created);
       ``unit/lookup/test_lookup.py::test_lookup`` (deleted_stash_slot_freed: ``stash_used`` 64,
       then 60 after four deletions, then four flows created)
   * - C9
     - The largest pool (``POOL_BLOCKS`` 8,388,608) and the largest sizes
     - test: ``top/test_top.py::test_largest_pool`` (four flows, one segment stored behind a hole
       and drained, gauges at quiescence, bound checkers on), ``::test_largest_sizes`` (the same
       with ``NODE_COUNT`` 2,097,152, ``HANDLE_COUNT`` 4,194,304 and ``SEG_ARRAYS`` 18 as well)
   * - C10
     - An in-order FIN after a drain has returned the direction's segment array
     - test: ``top/test_top.py::test_fin_after_drain_closes`` (the other direction's FIN closes
       the flow and an ACK gets ``REASON_FLOW_RESET``), ``::test_fin_after_drain_expires``
       (nothing of the direction follows its end_of_stream when the flow expires)
   * - C11
     - Streams that only a pressure flush delivered, ended by a valid RST or by expiry
     - test: ``top/test_top_pool.py::test_pool_flushed_streams_end`` (eight directions of 24 to
       28 blocks behind a hole with POOL_BLOCKS 256, flushed directions aborted on an empty data
       beat at the end of their delivered bytes)
   * - C12
     - Payload beyond a FIN that was reached or is held
     - test: ``top/test_top.py::test_payload_beyond_reached_fin``,
       ``::test_payload_beyond_held_fin`` (``REASON_OUT_OF_WINDOW`` and ``EVENT_OUT_OF_WINDOW``,
       nothing stored or delivered after end_of_stream)
   * - C13
     - The window of a SYN+ACK is not scaled
     - test: ``top/test_top.py::test_syn_window_unscaled`` (scale 7 both ways, window 1,000,
       a segment 3,000 bytes ahead refused before the responder's next ACK and stored after it)
   * - C14
     - A simultaneous open in which one SYN carries window scale and timestamps
     - test: ``top/test_top.py::test_simultaneous_open_options`` (the peer's payload checked
       against an unscaled window, an older TSval passed)
   * - C15
     - Data on the SYN and SYN+ACK, acknowledged past ISN + 1
     - test: ``top/test_top.py::test_syn_data_established`` (both directions established, so
       the flow outlives the half-open timeout)
   * - C16
     - A reassembled datagram and the packets of its direction that arrive after its completing
       fragment, in either processing order
     - test: ``top/test_top_frag.py::test_frag_next_segment_close`` (an in-order datagram of
       1,779 bytes in two fragments, then 400 bytes on the same port 0 to 200 cycles after the
       last fragment's pass-through frame, the flows then deleted by expiry, abort at 2,179 and
       every block, node and array free), ``::test_frag_extended_behind_hole`` (a datagram of
       40 to 1,460 bytes behind a hole in 2 to 4 fragments on either port, two segments that
       continue it sent once ``STAT_FRAG_DATAGRAMS`` shows it offered, then the fill)
   * - C17
     - Datagrams of one direction completed in a random order on both ports
     - test: ``top/test_top_frag.py::test_frag_sixteen_last_shuffled`` (16 datagrams of
       consecutive ranges, first fragments on random ports with three of 8 or 16 bytes dropped
       as tiny, then the last fragments and four ACKs in a random order on random ports 0 to 40
       cycles apart, then four segments on the lane that continue the ranges while the
       datagrams are copied, and the open datagrams' ranges sent whole, up to six flows one
       after another), ``::test_frag_random_split`` (pieces of two connections sent in stream
       order 1 to 120 cycles apart, half of them as datagrams of 2 to 4 fragments over both
       ports, at most eight datagrams per direction and phase, three phases)
   * - C18
     - A draining head segment extended by in-order bytes past the 961 blocks of one root
     - test: ``top/test_top.py::test_drain_root_other_port`` (186 in-order segments of 1,460
       bytes, 360 under ``CRO_MEASURE=1``, on the port that is not the lane's, scanner always
       ready), ``::test_drain_root_own_port`` (the same on the lane's port behind a drain that a
       scanner ready 40% of cycles keeps running)
   * - C19
     - In-order bytes behind a drain that is queued, waiting or flushed, past the 1,023 blocks
       and 262,143 bytes of a segment entry
     - test: ``top/test_top_pool.py::test_pool_queued_extend`` (``POOL_BLOCKS`` 8,192, lane 0's
       scanner held after 100 bytes of 22 directions were cut through, 21 directions taking its
       16 drain slots and the four drains offered ahead of them with seven segments of 1,460
       bytes on port 1, then 211 in-order segments of the 22nd direction on port 1, four frames
       queued, every one ``REASON_OTHER_LANE``, every stream whole at its offsets after the
       scanner is released, pool, nodes and arrays free at the end),
       ``::test_pool_queued_merge`` (the same with 120 in-order segments, three runs of 40
       held behind one-segment holes and then the three fills, ``DIR_QUOTA`` 961),
       ``::test_pool_flushed_extend`` (one direction, ``DIR_QUOTA`` 64, a quota flush of two
       held segments, then 197 in-order segments that extend the last flushed one while the
       scanner is held), ``::test_pool_waiting_extend`` (211 in-order segments back to back
       behind 30 of another direction, DRAM ready one cycle in five)
   * - C20
     - A FIN at f while its direction holds a byte at f or later, or a FIN after f
     - test: ``top/test_top.py::test_fin_below_held`` on an IPv6 flow with both directions on
       one port and 100 bytes cut through first. Each case sends a FIN that must get
       ``REASON_OUT_OF_WINDOW`` and ``EVENT_OUT_OF_WINDOW`` with nothing stored, then the fill,
       the end of the stream and the deletion of the closed flow by a SYN:

       * ``payload``: 420 to 449 held, a FIN after 350 to 399, fill from 100
       * ``fin_only``: 420 to 449 held, a FIN without payload at 400
       * ``across``: 400 to 429 held, a FIN without payload at 400
       * ``cut``: 420 to 449 held, an in-order FIN after 100 to 199 on the lane's port
       * ``inside``: 400 to 449 held, a FIN after 380 to 419 and a FIN without payload at 420
       * ``between``: 300 to 349 and 420 to 449 held, a FIN after 300 to 349 and a FIN without
         payload at 350, both at the end of the first segment
       * ``fin``: a FIN without payload held at 500, a FIN at 400, then the FIN at 500 again,
         which gets code 0

       ``dv/tests/model/test_model_segments.py`` checks the same rule in the model.
   * - C21
     - The in-order point reaching a FIN held without payload
     - test: ``top/test_top.py::test_held_fin_reached`` on an IPv6 flow with both directions on
       one port. Direction 0 has a FIN held at f, the in-order point reaches it, and the stream
       must end with end_of_stream exactly once, with no abort at the deletion:

       * ``cut``: f = 1,081, the bytes 100 to 1,080 on the lane's port
       * ``other_lane``: the same bytes on the other port (``REASON_OTHER_LANE``)
       * ``refused``: f = 600, the bytes 100 to 599 on the other port with every block of a
         256-block pool held by another flow (``REASON_NO_BUFFER``, end at 100)
       * ``quota``: f = 4,024 behind 1,000 to 2,023 and 3,000 to 4,023, then a store that
         crosses a ``DIR_QUOTA`` of 8 and flushes the direction onto the FIN
       * ``datagram``: f = 1,081, the bytes 100 to 1,080 as a datagram of three fragments on
         the lane's port

       ``dv/tests/model/test_model_segments.py`` checks each way in the model.
   * - C22
     - The way or stash slot of a deleted flow is free for new flows and for displacement once
       the deletion is done
     - test: ``top/test_top_age.py::test_age_deleted_ways`` (zero hash keys, 72 flows in groups
       of eight, 8 in the ways of buckets 0 and 1 and 64 in the stash, four flows in ways reset
       and deleted on access after the close timeout, then four new flows created and found
       again, the ways in DRAM holding live flows only and ``STAT_STASH_OCCUPANCY`` 64),
       ``::test_age_deleted_ways_three_buckets`` (keys solved so that every key has two of three
       buckets, 28 flows, six flows in ways and eight in the stash deleted, then 12 new flows.
       The 26 live flows fill the 12 ways and leave 14 in the stash, whether the new flows or
       the displacement engine took the freed ways, so ``STAT_STASH_OCCUPANCY`` must read 14)
   * - C23
     - A packet refused for bytes beyond a held FIN leaves its flow's last-seen time and its
       direction's lane unchanged
     - test: ``top/test_top_age.py::test_age_refused_after_fin`` (timeouts of 40 ticks of 64
       cycles, 100 bytes in order, a FIN held at offset 400, then 30 bytes at offset 420 every
       640 cycles from 320 cycles after the FIN. The fifth comes 45 ticks after the FIN and must
       get ``REASON_NO_FLOW``), ``::test_age_refused_after_fin_lane`` (no payload before the FIN,
       the refused packets on the other port, then 100 bytes in order on the client's port that
       must bind lane 0 and be cut through)
   * - C24
     - A held FIN reached by in-order bytes, with payload and without, on the lane's port and
       the other port
     - test: ``top/test_top_fin.py::test_fin_reached`` on an IPv6 flow with both directions on
       one port, 10 bytes from the responder and 100 in order from the initiator. The FIN is at
       1,081 and the bytes from 100 arrive last. The stream must be delivered from 0 to 1,081
       without a gap and end with end_of_stream at 1,081 exactly once, with no abort at the
       deletion by a SYN:

       * ``payload_lane``: the FIN on bytes 1,031 to 1,080, the fill on the lane's port (code 0)
       * ``payload_other``: the same with the fill on the other port (``REASON_OTHER_LANE``)
       * ``bare_other``: a FIN without payload, the fill on the other port
   * - C25
     - A valid RST on a direction that holds a FIN
     - test: ``top/test_top_fin.py::test_fin_rst`` on the flow of C24 with 500 to 799 held. The
       RST must raise ``EVENT_RST_VALID`` and flush direction 0 with a gap marker at each hole.
       A direction whose flush reaches the FIN ends there with end_of_stream, and every other
       open stream ends with abort (direction 1 at 10). A packet after the RST gets
       ``REASON_FLOW_RESET`` and delivers nothing:

       * ``end``: the FIN on bytes 900 to 1,080, RST from direction 0 (end_of_stream at 1,081)
       * ``bare``: 900 to 1,080 held and a FIN without payload at 1,081, RST from direction 1
         (end_of_stream at 1,081)
       * ``hole``: a FIN without payload at 1,081 behind the hole after 799 (abort at 800)
   * - C26
     - The deletion of an expired flow that holds a FIN
     - test: ``top/test_top_fin.py::test_fin_expiry`` with the held bytes of C25, an idle
       timeout of 20 ticks of 64 cycles and a wait of 26 ticks. The deletion must flush with gap
       markers and end direction 0 as in C25 and direction 1 with abort at 10:

       * ``lazy_end``: the FIN on bytes 900 to 1,080, deleted by an ACK that gets
         ``REASON_NO_FLOW`` (end_of_stream at 1,081)
       * ``lazy_hole``: a FIN without payload at 1,081 behind a hole (abort at 800)
       * ``sweep_end``: 900 to 1,080 held and a FIN without payload at 1,081, deleted by one
         pass of the sweep at ``SWEEP_INTERVAL`` 20 (end_of_stream at 1,081)
       * ``sweep_hole``: as ``lazy_hole``, deleted by the sweep
   * - C27
     - A pressure flush of a direction that holds a FIN
     - test: ``top/test_top_fin.py::test_fin_pressure`` (``POOL_BLOCKS`` 256, low and high
       marks 126 and 200, replay mode). Direction 0 of one flow holds 64 blocks from offset 100,
       two other directions hold 48 and 16, and the first store of a fourth crosses the low
       mark. The flushes are read from the events and applied to the model in their order, the
       64-block direction must be among them, and its stream must carry a gap marker at 100:

       * ``end``: the FIN is on the last held segment, so the flush ends the stream with
         end_of_stream at 16,484
       * ``hole``: a FIN without payload at 17,184. The flush leaves it held, and the bytes
         16,484 to 17,183, cut through without a FIN, must end the stream there
   * - C28
     - Refusal events carry the packet's own sequence number and payload length
     - test: ``top/test_top_fin.py::test_fin_event_fields`` (four flows, events popped and
       compared with values computed from the frames, then with the model):
       ``EVENT_NINTH_HOLE`` for 77 bytes at offset 18,000 behind eight held segments,
       ``EVENT_OUT_OF_WINDOW`` for a FIN on bytes 350 to 399 and a FIN without payload at 400
       while 420 to 449 are held, for 30 bytes at 420 beyond a FIN held at 400, and for 10
       bytes at 120 beyond a FIN reached at 120. A ninth-hole packet whose fields change when it
       is trimmed is not reached by this test, because a trimmed packet is in order and needs
       nine entries at or before the in-order point (C19, and the nine-segment limit under
       known issues)
   * - C29
     - Random FINs, holes, overlaps, resets and expiries against the model
     - test: ``top/test_top_fin.py::test_fin_sweep`` (seeds 1 and 2, 128 flows each, about
       65 s a seed). Each direction sends 1 to 4,000 bytes (2,500 for the responder) in
       pieces of 1 to 1,460 bytes, moved by up to eight places in the arrival order, with up to
       four resends of equal bytes across pieces, a tenth of them on the other port, and a FIN
       with or without payload at a random place of the order, sometimes sent twice. A quarter
       of the FINs without payload come ahead of every piece, and the RST or the end of the
       traffic of an expiring flow then falls right behind the FIN in half the cases, so that
       some directions end holding a FIN without having carried payload (the log gives their
       count). Flows end at both FINs, with a valid RST at the in-order point of a random
       moment, open, or by expiry. The flows that expire are sent first, and after the run the
       idle timeout is set to 8 ticks of 256 cycles and each of them is touched by an ACK once
       expired. The scanner is ready 80% of the time and pauses for 50 to 400 cycles. Every
       beat, reason, event, counter and gauge must match the model. A longer run takes its
       seeds from ``CRO_FIN_SEEDS`` (``CRO_FIN_SEEDS=1-20 python -m pytest
       dv/tests/top/test_top_fin.py::test_fin_sweep``), and ``CRO_FIN_FLOWS`` sets the flows
       of each seed
   * - C30
     - In-order bytes of many directions behind a scanner that is held for long random
       stretches, with closes at the in-order point and merges with the segments they reach
     - test: ``top/test_top_stall.py::test_stall_random_1``, ``::test_stall_random_2`` on
       fixed seeds (``POOL_BLOCKS`` 16,384, ``NODE_COUNT`` 8,192, ``DIR_QUOTA`` 128, 512 or
       961 and DRAM ready in 85% or 40% of cycles, drawn from the seed). 34 to 40 directions are
       bound to lane 0 and three to lane 1 by 100 bytes cut through on the lane's port. Each
       round holds lane 0's scanner for 6,000 to 30,000 cycles at a time and lets it take
       beats for 200 to 3,000 in between. In a round, 8 to 24 directions of lane 0 first store
       one piece on port 1, so that their drains take the lane's slots. One or two directions
       then send 270,000 to 420,000 bytes and most others up to eight pieces, on both ports,
       in pieces of 1,460 or 8,960 bytes or of 1 to 1,460 bytes, each direction with up to two
       holes of one or two pieces that are filled after up to 40 further pieces. Half of the
       directions end with a FIN in the last round. A run has two rounds, and eight under
       ``CRO_MEASURE=1``, which is the longer run outside ``make test``. Every pass-through
       reason must be the model's, and every segment array written back must keep its entries
       sorted, within their ranges and listing blocks that are not free. After each round the
       arrays whose DRAM copy is current are walked to their blocks and compared with the
       model. At the end every delivered byte must match the model at its offset, with the
       model's gap markers and stream ends, and counters, events and gauges must match too.
       A quota flush whose block count exceeds the model's, with the same cause, is kept apart
       as the check ``queued_blocks`` (``test_stall_random_1_queued`` and
       ``test_stall_random_2_queued``), because the model leaves out the tail leaf of a drain
       still running at the flush. ``test_stall_random_1_queued`` is an expected failure,
       listed under known issues in the README.
   * - C31
     - Nine segments at or before the in-order point of a direction whose drains cannot start
     - test: ``top/test_top_stall.py::test_stall_nine_segments`` (``POOL_BLOCKS`` 16,384, the
       set-up of C19, then 261 in-order pieces of 8,960 bytes of the 22nd direction on port 1,
       29 to each entry of 1,015 blocks). Every piece must get ``REASON_OTHER_LANE``. The
       262nd must get ``REASON_NO_BUFFER`` and ``EVENT_NINTH_HOLE`` with its payload length
       as detail. Once the scanner is released the direction must deliver one run from offset
       0 to 2,338,660, and a further piece must follow with a gap marker at 2,347,620 and
       8,960 bytes in ``STAT_GAP_BYTES0``.
   * - C32
     - A packet that cro_seg answers as old after its own quota flush, or refuses for a FIN
       below a held FIN, leaves its flow's last-seen time unchanged
     - test: ``top/test_top_age.py::test_age_old_after_quota_flush`` (timeouts of 40 ticks of 64
       cycles, ``DIR_QUOTA`` 8, segments at 1,000 and 3,000 of four blocks each, 20 ticks later
       100 bytes at 2,200 that get ``REASON_OLD_DATA``, and 50 ticks after the segments an ACK
       that must get ``REASON_NO_FLOW``), ``::test_age_fin_below_held_fin`` (100 bytes in order, a
       FIN held at 400, 20 ticks later 30 bytes at 200 with a FIN, which get
       ``REASON_OUT_OF_WINDOW``, and the ACK 50 ticks after the held FIN)
   * - C33
     - A direction that never carried payload holds a FIN out of order when its flow is deleted
       or reset
     - test: ``top/test_top_fin.py::test_fin_bare`` with timeouts of 40 ticks of 64 cycles.
       Each case runs four flows, one for each initiator port P and address family: SYN on P,
       SYN+ACK on the other port, both ACKs, 100 bytes in order from the initiator on P, then
       the responder's FIN without payload at offset 300, which gets code 0 and is held. The
       initiator's stream must end with abort at 100 on lane P, and the responder must have no
       beat on either lane:

       * ``expiry_lazy``: an ACK of the initiator 45 ticks after the FIN gets
         ``REASON_NO_FLOW``
       * ``expiry_sweep``: the flow is deleted by one pass of the sweep at ``SWEEP_INTERVAL`` 20
       * ``rst_initiator``, ``rst_responder``: a valid RST of either direction at its in-order
         point, then the deletion of the reset flow by a SYN
       * ``refused_below``: 50 bytes at 200 with a FIN, refused with ``REASON_OUT_OF_WINDOW``
         on the initiator's port, then the expiry of ``expiry_lazy``
       * ``refused_beyond``: 30 bytes at 320, refused in the same way, then the same expiry
   * - C34
     - In-order bytes of a direction that holds a FIN and has carried no payload before
     - test: ``top/test_top_fin.py::test_fin_bare_reached`` on the flows of C33. The responder's
       bytes 0 to 299 come in one packet, on its own port in two flows and on the initiator's
       port in the other two, and get code 0. Its stream must start on the lane of that port
       and end there with end_of_stream at 300, and both streams must see no abort when the
       flow is closed and deleted by a SYN. ``::test_fin_bare_partial`` sends bytes 0 to 199
       in the same way and then ends the flow by an ACK after the expiry (``lazy``), by the
       sweep (``sweep``) or by a valid RST of either direction (``rst_initiator``,
       ``rst_responder``). The responder's stream must end with abort at 200 on the lane of its
       bytes.
   * - T1
     - Line rate on both ports at 0% out of order (1,024 flows, 65 to 1,518 bytes, 120-cycle DRAM)
     - test: ``top/test_top.py::test_line_rate``; ``unit/parse/test_parse.py::test_parse``
       (line_rate_test); ``unit/lookup/test_lookup.py::test_lookup`` (sustained_hits)
   * - T2
     - Line rate at 5% and 10% out of order
     - test: ``top/test_top.py::test_line_rate_out_of_order`` (short run);
       ``make measure`` (full run)
   * - T3
     - At least 80% of allocated block bytes hold payload
     - test: ``top/test_top.py::test_block_fill`` (short run); ``make measure`` (full run)
   * - T4
     - At most 6 Mbit of on-chip SRAM
     - planned: the memory report of ``make synth``
   * - T5
     - First payload byte at the scanner within 48 cycles on a cached flow
     - test: ``top/test_top.py::test_latency`` (context mode, payloads of 1 to 1,460 bytes with
       those around every ingress and scanner beat boundary, each packet after the block went
       quiet, the worst per length written to ``latency.txt``; also reports the figure with a
       context-slot miss)
   * - T6
     - One direction drains at the lane rate (design figure)
     - test: ``top/test_top.py::test_scattered_pool_single_connection`` (reported only)
   * - R1
     - Two new flows given the same free way
     - test: ``unit/lookup/test_lookup.py::test_lookup`` (shared_bucket_syns, 2^10 buckets);
       ``make model`` (flow_msg_noclaim)
   * - R2
     - Displacement writes a stale copy of a dirty victim
     - test: ``unit/lookup/test_lookup.py::test_lookup`` (dirty_victim_rehome); ``make model``
       (flow_msg_norehome)
   * - R3
     - A context round trip per burst stalls a lane
     - test: ``unit/emit/test_emit.py::test_emit`` (single_direction_trains at return latencies
       of 20 and 100 cycles, side_queue, open_burst_continuation)
   * - R4
     - A reassembled datagram's drain overtaken by later cut-through data
     - test: ``top/test_top.py::test_fragment_delivery`` (IPv4 and IPv6),
       ``unit/seg/test_seg_random.py::test_seg_datagram`` (an in-order datagram stored and
       drained, never cut through)
   * - R5
     - A cached-flow packet waits behind another flow's miss
     - test: ``unit/lookup/test_lookup.py::test_lookup`` (hit_passes_miss);
       ``unit/parse/test_parse.py::test_parse`` (order_test). planned: top-level latency behind a
       record miss and behind a 9,600-byte frame
   * - R6
     - TCP checks use a stale in-order point while a segment array exists
     - planned: valid RST with eight segments after a fill, RST at the stale point rejected,
       window checks after a large fill at scale 14
   * - R7
     - Deleting a flow frees a segment array still queued for draining
     - planned: RST flush with every drain slot busy and a close timeout shorter than the drain,
       then a new flow on the same 5-tuple
   * - R8
     - One direction drains at about 6.5 Gb/s
     - planned: see R17, which supersedes the fix
   * - R9
     - Midstream pickup checks scaled connections against an unscaled window
     - test: ``unit/tcpst/test_tcpst.py::test_tcpst`` (directed_scenarios: midstream_pickup,
       scale-7 connection with a lost packet); ``top/test_top.py::test_midstream_pickup``
   * - R10
     - The fragment table cannot hold what the requirements ask
     - planned: 4,096 concurrent datagrams, and a 9,216-byte datagram in 8-byte fragments in
       random order
   * - R11
     - Buffer utilization fails at one to four holes
     - planned: see T3
   * - R12
     - In-order packets of a direction with a segment array go through DRAM
     - planned: latency of hole-closing in-order packets at 5% and 10% out of order
   * - R13
     - Ready-list pops chase pointers through DRAM
     - planned: see T2, with 65-byte frames at 10% out of order
   * - R14
     - Slot tables left out of the SRAM total
     - planned: see T4
   * - R15
     - The context cache cannot hold every cached flow's context
     - test: ``top/test_top.py::test_latency`` (context slot cached and missing);
       ``unit/emit/test_emit.py::test_emit`` (directions_1024)
   * - R16
     - A drain overtakes the fill packet that stepped aside for a context
     - test: ``top/test_top.py::test_fill_steps_aside``
   * - R17
     - A scattered drain reads one block per round trip
     - test: ``unit/emit/test_emit.py::test_emit`` (drain_single, consecutive and scattered blocks
       at the lane rate within 5% plus 300 cycles);
       ``top/test_top.py::test_scattered_pool_single_connection`` (a 10 Gb/s connection
       with a tenth of its frames late, then a 300-block drain on a pool shuffled by earlier
       flows)
   * - R18
     - A deep last-wins overlap is resolved first-wins without a compare
     - test: ``top/test_top.py::test_retransmission_differs`` (82-block segment),
       ``::test_retransmission_differs_deep`` (900-block segment, 230,400 bytes)
   * - R19
     - An overlap compare reads bytes before an earlier store plan has written them
     - test: ``top/test_top.py::test_overlap_waits_for_store`` (AXI ready 30% of cycles)
   * - R20
     - A reconnect after a RST is passed as reset until the close timeout
     - test: ``unit/lookup/test_lookup.py::test_lookup`` (recreate_after_reset),
       ``::test_model_recreate_after_rst``; ``unit/tcpst/test_tcpst.py::test_tcpst``
       (directed_scenarios: rst_handling). planned: top-level reconnect with the old flow's drain
       still running
   * - R21
     - A reassembled datagram overlapping buffered bytes is linked without a copy
     - test: ``top/test_top_frag.py::test_frag_surrounds_first_wins``,
       ``::test_frag_surrounds_last_wins``, ``::test_frag_bridges_first_wins``,
       ``::test_frag_bridges_last_wins`` (bytes, events and blocks at the ports, which a copy
       gives as well). planned: the blocks held while a linked datagram is buffered
   * - M1
     - ``r1_shared_free_way``
     - test: ``unit/lookup/test_lookup.py::test_lookup`` (shared_bucket_syns, concurrent and
       back-to-back SYNs on shared buckets)
   * - M2
     - ``r2_stale_victim_copy``
     - test: ``unit/lookup/test_lookup.py::test_lookup`` (dirty_victim_rehome)
   * - M3
     - ``write_through_order``
     - planned: a SYN that creates a record, an update and an eviction of its set before the
       write-through completes, DRAM record checked
   * - M4
     - ``rehome_waiting_fill``
     - planned: a record created into the stash while its set is pinned, so its fill waits, and
       re-inserted before the fill is installed, home and pin checked
   * - M5
     - ``hazard_window_tag``
     - test: ``unit/lookup/test_lookup.py::test_lookup`` (miss_merging, requests of one flow
       back to back behind its miss). planned: the exact alignment of the counterexample, a
       replayed request with the next one a cycle behind
   * - X1
     - Block reset in mid-traffic
     - test: ``top/test_top.py::test_reset_in_traffic`` (frames and AXI transactions cut off,
       earlier streams checked as far as they got); ``top/test_top_pool.py::test_pool_reset``
       (one-cycle reset while pressure flushes drain, eight-cycle reset while the sweep deletes
       flows, no stale DRAM read afterwards)
   * - X2
     - A register access and a frame in the first cycle after the block reset
     - test: ``top/test_top.py::test_reset_in_traffic``, ``::test_registers_and_bring_up``;
       ``top/test_top_cover.py::test_reset_idle`` (a reset of a running block with nothing in
       flight, register reset values, counters and event queue cleared);
       ``top/test_top_pool.py::test_pool_reset`` (the cycle of acceptance checked)
   * - X3
     - No port accepts a transfer while in reset
     - test: the ``*_in_reset`` and ``*_reset`` properties of the checkers in the unit
       simulations; ``top/test_top_pool.py::test_pool_reset_gate`` (every ready and valid output
       of ``cro_tre``, cycle by cycle, in reset and the two cycles after)
   * - X4
     - Reset of each unit alone in mid-traffic, and a transfer in the first cycle after it
     - test: ``unit/common/test_common.py`` (fifo, skid and free-stack reset_mid_traffic,
       free-stack init_with_spill_pending and init_with_reads_in_flight, rst_sync release_timing
       and short_pulse); ``unit/parse/test_parse.py::test_parse`` (reset_test);
       ``unit/tcpst/test_tcpst.py::test_tcpst`` (reset_in_traffic);
       ``unit/lookup/test_lookup.py::test_lookup`` (reset_in_traffic);
       ``unit/mem/test_mem.py::test_mem`` (first_cycle_after_reset), ``::test_mem_random``
       (random_traffic_with_reset);
       ``unit/emit/test_emit.py::test_emit`` (reset_mid_traffic);
       ``unit/csr/test_csr.py::test_csr`` (reset_in_mid_traffic);
       ``unit/age/test_age.py::test_age`` (reset_mid_sweep). planned: cro_seg, cro_buf and
       cro_frag
   * - X5
     - Reset during the clear sweep and during a drain
     - test: ``unit/emit/test_emit.py::test_emit`` (drain_reset);
       ``top/test_top_pool.py::test_pool_reset`` (during the clear sweep and while flush
       drains run)

The specification defines one clock domain and one reset, so "each reset" of the requirements is
the block reset at the top level and the reset of each unit in its unit test.

Cover points
------------

The cover points below show that the tests reach the situations the plan depends on. Where a
point is marked measured, a test or ``make coverage`` fails when the point is not reached, unless
``dv/coverage/expected_shortfall.txt`` declares it (see `Coverage`_). Cover properties are named
as in the report, ``<checker>.<label>``, and count over every simulation of ``make test``. Where a
point is marked counted, the top-level bench counts it from the model in every test (see `Bench
counts`_), and ``make coverage`` sums the counts over the suite under the same rule. The points
marked planned are not counted yet.

.. list-table::
   :header-rows: 1
   :widths: 22 34 44

   * - Cover point
     - Bins
     - Where measured
   * - Reason code
     - 0 to 18, per received frame (12 is the dropped oversize frame, every other code is seen
       at pass-through)
     - measured: ``top/test_top.py::test_bypass_reasons`` fails unless its stimulus yields every
       code, each compared with the design frame by frame. Per-code counters are compared with
       the model in all top-level tests. counted: the model's reason of each frame.
   * - Event kind
     - 0 to 17
     - counted: the model's events. The events of each test are compared with the design, but
       no test requires every kind.
   * - TCP packet class
     - control, in order, partly old, old, out of order, outside the window, PAWS failure
     - counted: the model's class of each packet that reaches the sequence class. The unit
       scenarios assert each class on directed packets.
   * - Sequence wrap and window scale
     - scale 0, 1 to 13, 14 and unknown, each with and without a packet crossing 2^32
     - counted: each classed packet with payload or FIN, by the scale of the window it is
       checked against
   * - Hole-filling case
     - narrow, fill, prepend, append, merge, merge during the head segment's drain, new segment
     - measured: ``cro_seg_cover_chk`` (bound to cro_seg_front) ``c_narrow``, ``c_fill``,
       ``c_prepend``, ``c_append``, ``c_merge``, ``c_merge_draining_head`` and
       ``c_new_segment``, classified from the decision of each payload-carrying request. planned:
       the same classification in the model
   * - Segments per direction
     - 0 to 8, ninth refused
     - measured: ``cro_seg_cover_chk`` ``c_holes_0`` to ``c_holes_8`` on every write of a live
       array (the draining head not counted) and ``c_ninth_refused``
   * - Overlap
     - first-wins or last-wins, equal or differing, at the start, middle or end of a segment
     - measured: ``cro_seg_cover_chk`` ``c_first_wins_start``, ``c_first_wins_middle``,
       ``c_first_wins_end`` and the three ``c_last_wins_*`` points for the first segment a
       packet overlaps, and ``cro_seg_store_cover_chk`` (bound to cro_seg_store_port)
       ``c_compare_read``, ``c_overwrite_read``, ``c_differ_kept`` and ``c_differ_replaced``.
       planned: equal bytes, which the store engine does not flag
   * - Flush cause
     - valid RST, deletion, quota, root node full, pool pressure
     - counted: each direction whose buffered segments the model flushes, by cause
   * - Scanner beat kind
     - context, fresh context, replay of fewer than r bytes, replay of r bytes, data, data with
       gap, empty end beat, end_of_stream, abort
     - counted: the scanner model's beats
   * - Side-queue use
     - a packet of another direction passes a direction waiting for its context
     - measured: ``unit/emit/test_emit.py::test_emit`` (side_queue) fails when no packet passes.
       planned: the same count at the top level
   * - Open-burst continuation
     - a queued train of one direction in one burst
     - measured: ``unit/emit/test_emit.py::test_emit`` (open_burst_continuation)
   * - Context cache
     - hit, miss, write-through, notice parked for a held set
     - measured: ``cro_emit_cache_chk`` ``c_hit``, ``c_miss``, ``c_miss_evicts``,
       ``c_write_through`` and ``c_notice_parked``
   * - Record cache
     - hit, miss, miss merged, miss on a record in the write-back buffer, all 64 miss entries
       busy
     - measured: hits plus misses equal lookups in all top-level tests, and
       ``unit/lookup/test_lookup.py::test_lookup`` (miss_merging) fails unless the requests of a
       new flow merge into one bucket read each. ``cro_fcache_chk`` ``c_hit``, ``c_miss``,
       ``c_miss_merged``, ``c_miss_in_write_back`` and ``c_miss_entries_busy``, the last two not
       reached and declared short
   * - Stash use
     - empty, in use, full with a refusal
     - measured: ``unit/lookup/test_lookup.py::test_lookup`` (stash_fill_refused) requires 64
       entries and refusals. ``cro_flow_table_chk`` ``c_stash_empty``, ``c_stash_in_use`` and
       ``c_stash_full_refused``
   * - Displacement
     - chain of 1 to 8 steps, dirty victim, victim in the write-back buffer, abandoned attempt
     - measured: displacement_chain requires the stash to empty by displacement.
       ``cro_flow_table_chk`` ``c_chain_1`` to ``c_chain_8`` (moves of a started chain),
       ``c_victim_cached`` (the record cache held a victim and answered the rehome),
       ``c_chain_cut_short`` and ``c_attempt_abandoned`` (a search or chain given up). planned:
       a victim in the write-back buffer
   * - Claim conflict
     - lookup made stale by a claim, by a lock
     - measured: ``cro_flow_table_chk`` ``c_lookup_stale`` counts lookups sent back by either
       cause. planned: the two causes apart. The Murphi models reach both.
   * - Hazard parking
     - request parked, re-presented, merged request replayed with more behind
     - measured: ``cro_flow_hazard_chk`` ``c_parked``, ``c_represented``,
       ``c_park_slots_full`` (not reached, declared short), ``c_replay_released`` and
       ``c_replay_with_more_behind``
   * - AXI reads in flight
     - 128 on each port
     - measured: ``unit/mem/test_mem.py::test_mem`` (throughput) requires 128 on both ports
   * - AXI return order
     - read returned ahead of an older read, B ahead of an older write
     - planned: counted in the DRAM model
   * - Write coalescing
     - beats merged into an open burst, burst closed by the wait limit
     - measured: ``cro_mem_coalesce_chk`` ``c_beat_merged``, ``c_beat_appended``,
       ``c_closed_by_wait``, ``c_closed_full`` and ``c_closed_by_read``
   * - Free-stack cache
     - spill, refill, empty
     - measured: ``unit/common/test_common.py::test_free_stack`` fails when spill and refill are
       not exercised, and bump_then_exhaust empties the stack
   * - Resource exhaustion
     - no block, no index node, no segment array, no handle, fragment table full
     - planned: counted from the model's events. Handle exhaustion is reached by
       ``test_bypass_reasons``.
   * - Event queue
     - full, event lost, interrupt by threshold
     - measured: ``cro_csr_chk`` ``c_event_queue_full``, ``c_event_lost`` and
       ``c_event_interrupt``. The csr tests reach each bin in directed steps.
   * - Ready signals
     - scanner, pass-through, context return and DRAM ready held low
     - planned: counted in the bench components, which drive random ready today
   * - Lane
     - lane 0, lane 1, payload on the other port
     - planned: counted in the top-level bench. ``test_lanes_and_other_port`` reaches each bin.

Bench counts
~~~~~~~~~~~~

Every top-level cocotb test writes ``$CRO_BUILD/coverage/bench/<test>.json`` when cocotb scores it,
so a failed test writes one too. The file maps each counted point to its bins, and every bin is
present with its count, zero included (``{"Flush cause": {"valid RST": 1, "deletion": 0, ...},
...}``). Points and bins are named as in the table above. Reason and event codes are written as
decimal numbers, and the wrap bins are ``scale 0``, ``scale 1 to 13``, ``scale 14`` and
``unknown``, each also with ``, crossing 2^32`` appended. ``make coverage`` adds the files of a
run.

The counts are taken from the models of every bench the test builds, including the models that a
block reset set aside, and from the scanner model of each lane. No design signal is read for them.
The bins are decided as follows:

* A packet crosses 2^32 when the sequence number of its first payload byte plus its payload
  length and FIN exceeds 2^32. Its scale is that of the other direction, whose window bounds it,
  and it is unknown while that direction has no state or was picked up in mid-stream.
* Deletion covers deletion on access, expiry and the aging sweep. A flush is counted only when the
  direction held segments.
* A replay header is of r bytes when it holds at least r = min(``SCAN.REPLAY_LENGTH``, 64) bytes,
  r taken from the last write of ``SCAN``. A data beat with ``gap`` counts as data with gap, any
  other data beat with bytes as data and one without bytes as an empty end beat.
  ``end_of_stream`` and ``abort`` are counted in addition to the kind of their beat.

In one run of the top-level suite (``python -m pytest -n 3 dv/tests/top``, ``CRO_SEED`` 12345)
every bin of these points was reached except event kind 3 (``EVENT_TABLE_FULL``). That run predates
``test_stash_slot_of_deleted_flow``, the only top-level test that fills the stash. Reason 18, the
crossing bins of scale 0, 1 to 13 and unknown, and a full root node are reached only by the
directed cases of ``top/test_top_cover.py``.

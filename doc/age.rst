Aging and pressure flush
========================

The aging unit keeps the time base, sweeps the flow table in DRAM for records that look expired,
and picks directions to flush when the block pool runs low. It is built as three modules that the
top instantiates side by side: ``cro_age`` (time base), ``cro_age_sweep`` (background sweep) and
``cro_age_track`` (largest-flow tracker and pressure flush). Neither the sweep nor the tracker
deletes or flushes anything itself. Each sends a control request through its own request slot of
the lookup arbiter, and cro_tcpst decides on the record as the pipeline holds it. The lazy
timeout check on access is part of cro_tcpst (see :doc:`tcpst`).

Incomplete IP datagrams are timed out by fragment reassembly (cro_frag), which sweeps its own
table against ``FRAG_TIMEOUT``. cro_age does not read the fragment table.

Ports
-----

.. list-table:: cro_age
   :header-rows: 1
   :widths: 18 24 58

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - logic
     - Clock and synchronous active-low reset
   * - ``cfg``
     - ``cfg_t``
     - ``enable`` and ``tick_cycles``
   * - ``now``
     - ``time_t``, out
     - Current tick, 24 bits, wrapping

.. list-table:: cro_age_sweep
   :header-rows: 1
   :widths: 18 24 58

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - logic
     - Clock and synchronous active-low reset
   * - ``cfg``
     - ``cfg_t``
     - ``enable``, ``sweep_interval``, ``bucket_log2``, ``base_flow_table``,
       ``idle_timeout``, ``half_open_timeout``, ``close_timeout``
   * - ``table_ready``
     - logic, in
     - The clear sweep has finished (``status_t.table_ready``). The sweep reads nothing before.
   * - ``now``
     - ``time_t``, in
     - From ``cro_age``
   * - ``rd``
     - ``cro_mem_rd_if.client``
     - Bucket reads, client ``CLIENT_SWEEP``, four beats per read
   * - ``probe``
     - ``cro_req_if.source``
     - Request slot ``REQUEST_AGE_PROBE``, ``SOURCE_AGE_PROBE`` requests
   * - ``bucket_read``
     - logic, out
     - One-cycle pulse per bucket read issued (``STAT_SWEEP_BUCKETS``)
   * - ``probe_sent``
     - logic, out
     - One-cycle pulse per probe accepted by the slot (``STAT_AGE_PROBES``)

.. list-table:: cro_age_track
   :header-rows: 1
   :widths: 18 24 58

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - logic
     - Clock and synchronous active-low reset
   * - ``track``
     - ``cro_track_if.age``
     - Block counts reported by cro_seg, one report accepted every cycle. The report of a
       store has ``keyed`` set and carries the flow key.
   * - ``pressure``
     - logic, in
     - From cro_buf, high while one of its free counts (pool blocks, index nodes, segment
       arrays) is below its low mark and until it rises above its high mark (see :doc:`buf`)
   * - ``flush``
     - ``cro_req_if.source``
     - Request slot ``REQUEST_AGE_FLUSH``, ``SOURCE_AGE_FLUSH`` requests
   * - ``flush_done``
     - logic, in
     - One-cycle pulse from dispatch (``age_flush_done`` of cro_flow) when a flush request has
       left the lookup pipeline
   * - ``flush_sent``
     - logic, out
     - One-cycle pulse per flush request accepted by the slot (``STAT_PRESSURE_FLUSHES``)

Every valid output is low while ``rst_n`` is low, and every request is held with its payload
stable until its handshake.

Time base
---------

A prescaler counts cycles and raises a tick every ``TICK_CYCLES`` cycles (0 and 1 both give a tick
every cycle). ``now`` counts ticks modulo 2^24 while ``CTRL.ENABLE`` is set. A new prescaler value
takes effect from the next tick. Reset clears ``now`` to zero.

Background sweep
----------------

The sweep reads the flow table one bucket at a time in ascending order, from bucket 0 after reset,
and wraps after bucket 2^TABLE_SIZE - 1. A read is a single four-beat request for the 256-byte
bucket at ``FLOW_TABLE_BASE`` + 256b. The first read goes out as soon as the sweep may run
(``CTRL.ENABLE`` set, ``table_ready`` high and ``SWEEP_INTERVAL`` not zero), and each further read
``SWEEP_INTERVAL`` cycles after the previous one was accepted, or later when it has to wait. A
read waits for the memory handshake, for a free read tag and for probe credit, as described
below. Setting ``SWEEP_INTERVAL`` to zero stops the sweep at the next read, and a new value
applies from the next read. A read already presented to cro_mem stays until its handshake, also
when the sweep is stopped or ``table_ready`` falls.

Each returned beat is one record. The record looks expired when it is valid and (``now`` -
``last_seen``) mod 2^24 is greater than the shortest of ``IDLE_TIMEOUT``, ``HALF_OPEN_TIMEOUT`` and
``CLOSE_TIMEOUT`` that is not zero. With all three at zero nothing looks expired.

The timeout class of the record is not used, because the DRAM copy need not be current. The
record cache writes a record back only when it evicts it, so a flow that stays cached keeps the
copy written when it was created, with both directions ``TCP_NONE`` and ``last_seen`` zero. Judged
by its own class that copy would wait for ``HALF_OPEN_TIMEOUT`` while the cached flow, already
established, expires after ``IDLE_TIMEOUT``, and a flow closed in the cache would wait for the
idle timeout of its open copy. A copy is never seen later than the cached record, so every flow
that is expired in the cache is probed. The price is a probe for each valid record older than the
shortest timeout on every pass, and a record fetch for each such record that is not cached.

For every record that looks expired the sweep queues a probe (``SOURCE_AGE_PROBE``, the record's
``key`` and ``flow_id``, all other fields zero) and presents the probes in the order of the beats.
The probe enters the lookup behind any packet of the flow already in it, and cro_tcpst deletes the
flow only when the record it holds, refreshed by those packets, is expired.

Probes wait in a 32-entry FIFO. A read is issued only when 4 entries of credit are free, so a read
in flight can always queue a probe for each of its records, and a record that does not look
expired returns its entry at once. With the probe slot held, the sweep stops after at most eight
reads and resumes when probes leave. Reads carry tags 0 to 7, the lowest free tag is used, and a
tag is freed by the last beat of its read, so responses may return in any order. At most eight
reads are in flight, which at a DRAM latency of 120 cycles limits the sweep to about one bucket
every 15 cycles whatever ``SWEEP_INTERVAL`` is set to.

Records held in the 64-entry stash are not in the DRAM buckets and are not swept. They expire
only when accessed.

Pressure flush
--------------

The tracker holds up to 16 directions with their block counts and flow keys, taken from the
reports that cro_seg sends after every segment operation that changes a direction's count. Only
the report of a store carries the key (``keyed``). The other reports, which follow drain ends and
only lower a count, can change or free an entry but never start one, because a direction without
its key could not be flushed. A report passes one register stage and is then applied as follows.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Report
     - Effect
   * - Tracked direction, count not zero
     - The count is replaced
   * - Tracked direction, count zero
     - The entry is freed
   * - New direction, count zero or no key
     - Ignored
   * - New direction, a free entry
     - Written into the lowest free entry
   * - New direction, table full
     - Replaces the smallest entry (the lowest index on a tie) when its count is larger than
       that entry's current count, and is dropped otherwise

An entry keeps the key of the report that started it. The keys take 16 x 161 = 2,576 bits of
flip-flops, and the tracker holds no SRAM. cro_seg reads the key of a store's report from the
store's wait slot in dispatch (see :doc:`interface`, Internal rules), so no queue of cro_seg
carries it. Carrying the key in ``seg_op_t`` instead would add about 12 kbit to the queues and
stage registers of cro_seg.

The smallest and the largest entries are found by two compare trees of 16 entries, two compare
levels per cycle, so both are two cycles old when used. A replacement compares the report with
the current count of the entry the minimum names, so a stale minimum can replace an entry that is
not the smallest, but never a larger one than the report.

While ``pressure`` is high, no flush is on its way and the request slot is free or being freed,
the largest tracked entry (the lowest index on a tie) is taken out of the table and presented as a
flush request (``SOURCE_AGE_FLUSH``, ``key``, ``flow_id``, ``dir``, and the tracked count in
``detail[23:0]``). The request enters the lookup by its key, like a packet of the flow, and is on
its way until dispatch reports it on ``flush_done``. The next choice waits for that pulse and at
least two cycles, until the maximum has been recomputed without the removed entry.

A flush waits behind the packets of its flow already in the lookup, so flushes chosen one after
another without this wait would reach cro_seg out of the order chosen, and a smaller direction
could be flushed first. A report for the chosen direction that reaches the table from the cycle of
the choice until ``flush_done`` comes from an operation ahead of the flush, so the flush covers it
and the report is dropped. A direction is thus flushed once per keyed report. A later report
tracks it again, and it can then be chosen again. A request already presented when ``pressure``
falls stays until its handshake. Which directions are chosen is otherwise free.

cro_tcpst turns each flush request into ``SEG_FLUSH`` for the direction when the record's flow ID
is the request's, and raises ``EVENT_PRESSURE_FLUSH`` when the direction holds a segment array,
with the in-order point before the flush in ``seq`` (see :doc:`tcpst`). The event is raised in the
pipeline because only the record holds the in-order point, and dispatch puts into its detail the
blocks that cro_seg found in the array when it flushed it, so stores reported after the choice are
counted. A request whose flow was deleted, and whose key may now belong to a newer flow, changes
nothing.

Statistics
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Counts
   * - ``STAT_SWEEP_BUCKETS`` (61)
     - ``bucket_read`` pulses, one per bucket read issued
   * - ``STAT_AGE_PROBES`` (62)
     - ``probe_sent`` pulses, one per probe accepted by the request slot
   * - ``STAT_PRESSURE_FLUSHES`` (63)
     - ``flush_sent`` pulses, one per flush request accepted by the request slot

Reset
-----

Reset clears the time base, the bucket counter, the read tags, the probe credit and FIFO, the
tracker table and the flush request. Reads in flight at the reset are abandoned with cro_mem. The
first read after reset is bucket 0 in the first cycle that the sweep may run, and a report in the
first cycle after reset is tracked.

Verification
------------

The testbench ``tb_cro_age`` instantiates the three modules and exposes their ports flat. It
pulses ``flush_done`` one to six cycles after the slot takes each flush request. The
tests are in ``dv/tests/unit/age`` and compare with ``dv/model/cro_model/age_model.py``.
``test_model_expiry_rule`` checks on 2,000 random records that every record expired in the cache
by the rule of the tcpst model has a DRAM copy that looks expired, for any copy seen no later.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - cocotb test
     - Checks
   * - sweep_rate_and_coverage
     - No read before ``table_ready``, two passes over 1,024 buckets in order with the wrap,
       reads exactly 5 and then 37 cycles apart, never sooner under read backpressure, a held
       read completed after the sweep is stopped and none after it, and the bucket counter
   * - expiry_classes_across_wrap
     - Records of every timeout class at ages 0, the timeout - 1, the timeout and the timeout +
       1, and up to 2^24 - 1, with ``last_seen`` on both sides of the 2^24 wrap. The probes
       equal the model's probes of the returned beats, in order. With the idle and close
       timeouts at zero, records of the close class are probed under the half-open timeout, and
       with every timeout at zero nothing is probed.
   * - time_base_wrap
     - The time base runs free to 2^24 - 48 ticks (about 16.8 million cycles, the longest test
       at about 70 seconds). Records last seen shortly before the wrap are swept once before it
       and once after ``now`` has wrapped, and the probes equal the model's both times.
   * - probe_backpressure
     - Probe slot ready 0% to 100% of cycles, read backpressure and responses out of order, no
       probe lost or repeated, bucket and probe counters
   * - tracker_choice
     - 300 spaced reports of 40 directions, a quarter of them without key (updates, removals,
       replacement in a full table), then the flush requests under pressure, keys included,
       equal the model's in order. A report without key of a new direction is not tracked, and
       a report made without pressure is flushed once pressure rises.
   * - tracker_random
     - A report nearly every cycle, 30% without key, and pressure toggled. Every flush carries
       the direction's key and the count of its last report that could reach the table, and no
       direction is flushed twice without a keyed report in between.
   * - reset_mid_sweep
     - Reset with reads in flight and probes queued, then bucket 0 read in the first cycle after
       reset, and a report and pressure in that cycle flushed

The bound checkers ``cro_age_sweep_chk`` and ``cro_age_track_chk`` assert that the read, probe and
flush slots are idle in reset and stable until their handshake, that every read covers one
bucket of the table with a free tag and every response has a tag in flight, that the probe credit
stays in range, that a flush is chosen only under pressure from a valid entry that then leaves the
table, that choices are at least two cycles apart, that at most one flush is on its way and
``flush_done`` follows one, that the direction on its way is not tracked, that an entry is started
only by a keyed report, and that no two entries track the same direction and none holds a zero
count.

At the top level, ``dv/tests/top/test_top_age.py`` runs the aging cases against the whole design.
``age_pressure_largest`` and ``age_pressure_arrays`` check that the flush events come largest first
with the block counts of the model, one per flushed direction. ``age_flush_stale`` keeps the entry
of a flow deleted by a SYN on its 5-tuple in the tracker while the newer flow of that key buffers
a little, and checks that the old entry's request flushes nothing and the other directions are
flushed largest first.

The mutants of cro_age are m025, m026 and m033 to m036 in ``dv/mutants/mutants.tsv``, and
``test_age`` kills all six (``make mutants``).
